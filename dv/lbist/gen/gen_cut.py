#!/usr/bin/env python3
import argparse
import bisect
import os
import random
import sys

AND, OR, XOR, NAND, NOR, XNOR, NOT, BUF = range(8)

TYPE_WEIGHTS = [(AND, 18), (OR, 18), (XOR, 10), (NAND, 18), (NOR, 18), (XNOR, 10), (NOT, 4),
                (BUF, 4)]

CASES = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "tests", "cases")

# name, chains, chain length, unknown chains, unknown flops per chain, resistant cones,
# redundant pairs, seed
PROFILES = {
    "64x128": (64, 128, 3, 4, 16, 4, 0x4C42_0040),
    "8x6": (8, 6, 1, 2, 1, 1, 0x4C42_0008),
    "4x3": (4, 3, 0, 0, 1, 0, 0x4C42_0004),
}

LEVELS = 5
LEVEL_SHARE = [0.30, 0.25, 0.20, 0.15, 0.10]
GLOBAL_PICK = 0.12


class Netlist:
    def __init__(self, flops):
        self.flops = flops
        self.gates = []
        self.fanout = [0] * flops
        self.position = [float(f) for f in range(flops)]

    def add(self, kind, in0, in1, position):
        if kind in (NOT, BUF):
            in1 = 0
        else:
            self.fanout[in1] += 1
        self.fanout[in0] += 1
        self.gates.append((kind, in0, in1))
        self.fanout.append(0)
        self.position.append(position)
        return self.flops + len(self.gates) - 1


# NODES OF ONE LEVEL BY POSITION
class Pool:
    def __init__(self, nodes, position):
        pairs = sorted((position[n], n) for n in nodes)
        self.keys = [p for p, _ in pairs]
        self.nodes = [n for _, n in pairs]

    def pick(self, rng, centre, window, fanout=None):
        if not self.nodes:
            return None
        if rng.random() < GLOBAL_PICK:
            return rng.choice(self.nodes)
        low = bisect.bisect_left(self.keys, centre - window)
        high = bisect.bisect_right(self.keys, centre + window)
        if high <= low:
            index = min(bisect.bisect_left(self.keys, centre), len(self.nodes) - 1)
            return self.nodes[index]
        choice = self.nodes[rng.randrange(low, high)]
        if fanout is not None:
            # A few tries for a node nobody reads yet, so that few gates end unobserved
            for _ in range(3):
                if fanout[choice] == 0:
                    break
                choice = self.nodes[rng.randrange(low, high)]
        return choice


def gate_type(rng, two_input_only=False):
    while True:
        total = sum(w for _, w in TYPE_WEIGHTS)
        draw = rng.randrange(total)
        for kind, weight in TYPE_WEIGHTS:
            if draw < weight:
                break
            draw -= weight
        if not (two_input_only and kind in (NOT, BUF)):
            return kind


def generate(chains, chain_len, unknown_chains, unknown_per_chain, resistant, redundant, seed):
    rng = random.Random(seed)
    flops = chains * chain_len
    window = 2.0 * chain_len

    # UNKNOWN FLOPS AND THEIR PRIVATE FANOUT
    # The flops that capture an unknown value, and the flops they feed, are read only by
    # gates that drive those same flops, so the unknown values stay inside their chains.
    x_chains = sorted(rng.sample(range(chains), unknown_chains))
    unknown = []
    tainted = []
    for chain in x_chains:
        cells = rng.sample(range(chain_len), 2 * unknown_per_chain)
        unknown += [chain * chain_len + c for c in cells[:unknown_per_chain]]
        tainted += [chain * chain_len + c for c in cells[unknown_per_chain:]]
    unknown.sort()
    tainted.sort()
    private = set(unknown) | set(tainted)

    net = Netlist(flops)
    normal_flops = [f for f in range(flops) if f not in private]
    pools = [Pool(normal_flops, net.position)]

    # LEVELS OF RANDOM GATES
    budget = 2 * flops - resistant * 12 - redundant * 2 - 2 * len(tainted)
    for level in range(1, LEVELS + 1):
        count = max(1, int(round(budget * LEVEL_SHARE[level - 1])))
        made = []
        for _ in range(count):
            centre = rng.uniform(0, flops)
            kind = gate_type(rng)
            in0 = pools[level - 1].pick(rng, centre, window, net.fanout)
            in1 = pools[rng.randrange(level)].pick(rng, centre, window, net.fanout)
            if in1 == in0:
                in1 = pools[0].pick(rng, centre, window)
            made.append(net.add(kind, in0, in1, centre))
        pools.append(Pool(made, net.position))
    shallow = Pool([n for p in pools[:3] for n in p.nodes], net.position)
    deep = Pool([n for p in pools[2:] for n in p.nodes], net.position)

    # RANDOM-PATTERN-RESISTANT CONES
    # Wide AND or OR trees whose output faults need one rare input combination
    for _ in range(resistant):
        centre = rng.uniform(0, flops)
        width = rng.randrange(8, 15) if chains > 8 else 4
        layer = [shallow.pick(rng, centre, window) for _ in range(width)]
        kind = rng.choice((AND, OR))
        while len(layer) > 1:
            nxt = []
            for i in range(0, len(layer) - 1, 2):
                nxt.append(net.add(kind, layer[i], layer[i + 1], centre))
            if len(layer) % 2:
                nxt.append(layer[-1])
            layer = nxt

    # REDUNDANT PAIRS
    # a OR (a AND b) equals a, so the AND output stuck-at-0 cannot be detected
    for _ in range(redundant):
        centre = rng.uniform(0, flops)
        a = deep.pick(rng, centre, window)
        b = shallow.pick(rng, centre, window)
        inner = net.add(AND, a, b, centre)
        net.add(OR, a, inner, centre)

    # PRIVATE GATES OF THE TAINTED FLOPS
    drive = [None] * flops
    sources = list(unknown)
    for index, flop in enumerate(tainted):
        centre = float(flop)
        first = net.add(gate_type(rng, True), unknown[index % len(unknown)],
                        deep.pick(rng, centre, window), centre)
        if rng.random() < 0.5:
            first = net.add(gate_type(rng, True), first, rng.choice(sources + tainted), centre)
        drive[flop] = first
        net.fanout[first] += 1

    # FUNCTIONAL D OF EVERY OTHER FLOP
    # Unread gates go first, each to the free flop nearest to it, then the rest take a
    # nearby deep gate.
    free = sorted(normal_flops + unknown)
    unread = [n for n in range(flops, flops + len(net.gates)) if net.fanout[n] == 0]
    rng.shuffle(unread)
    if len(unread) > len(free):
        raise SystemExit("gen_cut: more unread gates than flops to drive")
    for node in unread:
        i = bisect.bisect_left(free, net.position[node])
        candidates = [j for j in (i - 1, i) if 0 <= j < len(free)]
        j = min(candidates, key=lambda k: abs(free[k] - net.position[node]))
        drive[free.pop(j)] = node
        net.fanout[node] += 1
    for flop in free:
        node = deep.pick(rng, float(flop), window)
        drive[flop] = node
        net.fanout[node] += 1

    return net, drive, unknown, x_chains


def check(net, drive, unknown, x_chains, chain_len):
    flops = net.flops
    for g, (kind, in0, in1) in enumerate(net.gates):
        node = flops + g
        if not (0 <= kind <= BUF and 0 <= in0 < node and 0 <= in1 < node):
            raise SystemExit("gen_cut: gate %d out of order" % node)
    if not all(d is not None and flops <= d < flops + len(net.gates) for d in drive):
        raise SystemExit("gen_cut: a flop without a driving gate")

    # Unknown values must stay in the unknown chains however many captures follow
    readers = [[] for _ in range(flops + len(net.gates))]
    for g, (kind, in0, in1) in enumerate(net.gates):
        readers[in0].append(flops + g)
        if kind not in (NOT, BUF):
            readers[in1].append(flops + g)
    driven_by = {}
    for flop, node in enumerate(drive):
        driven_by.setdefault(node, []).append(flop)
    reached = set(unknown)
    frontier = list(unknown)
    while frontier:
        node = frontier.pop()
        for nxt in readers[node] + driven_by.get(node, []):
            if nxt not in reached:
                reached.add(nxt)
                frontier.append(nxt)
    escaped = [n for n in reached if n < flops and n // chain_len not in x_chains]
    if escaped:
        raise SystemExit("gen_cut: unknown values reach flops %s" % escaped[:8])


def render(net, drive, unknown, chains, chain_len):
    lines = ["# generated by dv/lbist/gen/gen_cut.py, do not edit",
             "%d %d %d %d %d" % (net.flops, len(net.gates), len(unknown), chains, chain_len)]
    lines += ["%d %d %d" % gate for gate in net.gates]
    lines += ["%d" % d for d in drive]
    lines += ["%d" % f for f in unknown]
    return "\n".join(lines) + "\n"


def main():
    parser = argparse.ArgumentParser(description="Write the synthetic scan CUT tables.")
    parser.add_argument("--out", default=CASES, help="folder of the tables")
    parser.add_argument("--check", action="store_true",
                        help="fail if a table in the folder differs from a fresh one")
    args = parser.parse_args()

    stale = []
    for name, (chains, chain_len, x_count, x_per, resistant, redundant, seed) in PROFILES.items():
        net, drive, unknown, x_chains = generate(chains, chain_len, x_count, x_per, resistant,
                                                 redundant, seed)
        check(net, drive, unknown, x_chains, chain_len)
        text = render(net, drive, unknown, chains, chain_len)
        path = os.path.join(args.out, "hlsc_lbist_cut_%s.tbl" % name)
        print("%s: %d flops, %d gates, unknown flops %s in chains %s" %
              (os.path.basename(path), net.flops, len(net.gates), unknown,
               " ".join(str(c) for c in x_chains)))
        if args.check:
            try:
                with open(path) as handle:
                    if handle.read() != text:
                        stale.append(path)
            except OSError:
                stale.append(path)
        else:
            with open(path, "w") as handle:
                handle.write(text)
    if stale:
        print("gen_cut: stale tables: %s" % " ".join(stale))
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
