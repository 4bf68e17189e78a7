#!/usr/bin/env python3
import argparse
import pathlib
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]
SV_PATH = ROOT / "rtl" / "lbist" / "hlsc_lbist_phase_pkg.sv"
C_PATH = ROOT / "dv" / "lbist" / "model" / "hlsc_lbist_phase.h"

# POLYNOMIALS
# POLY holds bits W-1..0 of p(x), the x^W term implied.
POLY = {8: 0x71, 16: 0xA011, 32: 0x00400007}
PERIOD_FACTORS = {8: [3, 5, 17], 16: [3, 5, 17, 257], 32: [3, 5, 17, 257, 65537]}
CHAINS_MAX = {8: 16, 16: 64, 32: 1024}

# SEPARATION BOUNDS (shifts)
# The three-tap sets of a 32-bit PRPG fall into about a thousand clusters of neighbouring
# phases, so the full table of 1,024 chains can't keep the default bound. It must keep
# four loads of the longest chain apart instead.
DEFAULT_WIDTH = 32
DEFAULT_CHAINS = 64
DEFAULT_CHAIN_LEN = 128
MAX_CHAIN_LEN = 4096
SEPARATION_PATTERNS = 4096
SEPARATION_DEFAULT = DEFAULT_CHAIN_LEN * SEPARATION_PATTERNS
SEPARATION_FULL = 4 * MAX_CHAIN_LEN

# Start state of the phase check, the default KEYON_SEED, nonzero in every width
CHECK_SEED = 0x2545F491


# FIELD ARITHMETIC
def step(width, state):
    msb = (state >> (width - 1)) & 1
    state = (state << 1) & ((1 << width) - 1)
    return state ^ POLY[width] if msb else state


def reduction_table(width):
    # Remainder of h x^W for every byte of the high half h, one table per byte position
    tables = []
    for position in range(0, width, 8):
        tables.append([reduce_slowly(width, byte << (position + width)) for byte in range(256)])
    return tables


def reduce_slowly(width, value):
    modulus = (1 << width) | POLY[width]
    for bit in range(value.bit_length() - 1, width - 1, -1):
        if (value >> bit) & 1:
            value ^= modulus << (bit - width)
    return value


REDUCTION = {}


def multiply(width, a, b):
    # Carry-less product four bits of b at a time, then the high half folded by bytes
    multiples = [0] * 16
    for nibble in range(1, 16):
        low = nibble & -nibble
        multiples[nibble] = multiples[nibble ^ low] ^ (a << (low.bit_length() - 1))
    product = 0
    for position in range(width - 4, -4, -4):
        product = (product << 4) ^ multiples[(b >> position) & 15]
    if width not in REDUCTION:
        REDUCTION[width] = reduction_table(width)
    high = product >> width
    product &= (1 << width) - 1
    for index, table in enumerate(REDUCTION[width]):
        product ^= table[(high >> (8 * index)) & 255]
    return product


def square_table(width):
    # Squaring is linear over GF(2), so it folds byte by byte like the reduction.
    tables = []
    for position in range(0, width, 8):
        table = []
        for byte in range(256):
            spread = 0
            for bit in range(8):
                if (byte >> bit) & 1:
                    spread |= 1 << (2 * (position + bit))
            table.append(reduce_slowly(width, spread))
        tables.append(table)
    return tables


SQUARE = {}


def square(width, a):
    if width not in SQUARE:
        SQUARE[width] = square_table(width)
    result = 0
    for index, table in enumerate(SQUARE[width]):
        result ^= table[(a >> (8 * index)) & 255]
    return result


def power(width, base, exponent):
    result = 1
    while exponent:
        if exponent & 1:
            result = multiply(width, result, base)
        base = square(width, base)
        exponent >>= 1
    return result


def is_prime(number):
    if number < 2:
        return False
    divisor = 2
    while divisor * divisor <= number:
        if number % divisor == 0:
            return False
        divisor += 1
    return True


def check_primitive(width):
    period = (1 << width) - 1
    factors = PERIOD_FACTORS[width]
    product = 1
    for factor in factors:
        if not is_prime(factor):
            raise SystemExit(f"W={width}: {factor} is not prime")
        product *= factor
    if product != period:
        raise SystemExit(f"W={width}: factors do not multiply to 2^{width}-1")
    x = 2
    if power(width, x, period) != 1:
        return False
    return all(power(width, x, period // factor) != 1 for factor in factors)


# PHASE OF A TAP SET
def parity(value):
    return bin(value).count("1") & 1


def solve_gf2(rows, rhs, width):
    # Rows and the right-hand side are bit masks, one bit per unknown.
    pivots = []
    rows = list(rows)
    rhs = list(rhs)
    rank = 0
    for column in range(width):
        found = None
        for index in range(rank, width):
            if (rows[index] >> column) & 1:
                found = index
                break
        if found is None:
            return None
        rows[rank], rows[found] = rows[found], rows[rank]
        rhs[rank], rhs[found] = rhs[found], rhs[rank]
        for index in range(width):
            if index != rank and (rows[index] >> column) & 1:
                rows[index] ^= rows[rank]
                rhs[index] ^= rhs[rank]
        pivots.append(column)
        rank += 1
    solution = 0
    for index, column in enumerate(pivots):
        if rhs[index]:
            solution |= 1 << column
    return solution


class Field:
    def __init__(self, width):
        self.width = width
        self.period = (1 << width) - 1

        # Reference sequence, bit W-1 of the PRPG from state 1
        self.reference = []
        state = 1
        for _ in range(2 * width):
            self.reference.append((state >> (width - 1)) & 1)
            state = step(width, state)
        self.hankel = [
            sum(self.reference[j + k] << j for j in range(width)) for k in range(width)
        ]

        # Logarithm tables of the subgroups of prime order
        self.subgroups = {}
        for factor in PERIOD_FACTORS[width]:
            generator = power(width, 2, self.period // factor)
            table = {}
            element = 1
            for exponent in range(factor):
                table[element] = exponent
                element = multiply(width, element, generator)
            self.subgroups[factor] = table

    def functional(self, taps, state):
        return parity(state & sum(1 << tap for tap in taps))

    def multiplier(self, taps):
        # g with L_c(y) = L_ref(g y), from the basis y = x^k
        rhs = [self.functional(taps, 1 << k) for k in range(self.width)]
        return solve_gf2(self.hankel, rhs, self.width)

    def logarithm(self, element):
        residues = []
        for factor, table in self.subgroups.items():
            image = power(self.width, element, self.period // factor)
            if image not in table:
                raise SystemExit(f"W={self.width}: no logarithm of {element:#x}")
            residues.append((table[image], factor))

        # Chinese remainder
        phase = 0
        for residue, factor in residues:
            rest = self.period // factor
            phase += residue * rest * pow(rest, -1, factor)
        return phase % self.period

    def phase(self, taps):
        multiplier = self.multiplier(taps)
        if multiplier is None or multiplier == 0:
            raise SystemExit(f"W={self.width}: taps {taps} give no phase")
        return self.logarithm(multiplier)

    def check_phase(self, taps, phase, seed):
        # The chain must read the reference sequence advanced by its phase.
        chain_state = seed
        reference_state = multiply(self.width, power(self.width, 2, phase), seed)
        for _ in range(2 * self.width):
            chain_bit = self.functional(taps, chain_state)
            reference_bit = (reference_state >> (self.width - 1)) & 1
            if chain_bit != reference_bit:
                return False
            chain_state = step(self.width, chain_state)
            reference_state = step(self.width, reference_state)
        return True


def distance(period, first, second):
    gap = abs(first - second)
    return min(gap, period - gap)


def candidate_taps(width):
    return [
        (t0, t1, t2)
        for t0 in range(width)
        for t1 in range(t0 + 1, width)
        for t2 in range(t1 + 1, width)
    ]


# TAP SELECTION
def spread_subset(period, phases, threshold):
    # Walks the phases in order and keeps each one at least threshold past the last kept,
    # then drops the last while it comes too close to the first across the wrap.
    order = sorted(range(len(phases)), key=lambda index: phases[index])
    kept = [order[0]]
    for index in order[1:]:
        if phases[index] - phases[kept[-1]] >= threshold:
            kept.append(index)
    while len(kept) > 1 and period - phases[kept[-1]] + phases[kept[0]] < threshold:
        kept.pop()
    return kept


def choose_taps(field):
    candidates = candidate_taps(field.width)
    phases = [field.phase(taps) for taps in candidates]
    if len(set(phases)) != len(phases):
        raise SystemExit(f"W={field.width}: two tap sets share a phase")
    count = CHAINS_MAX[field.width]

    # Widest spacing at which enough tap sets remain
    low, high = 1, field.period // count + 1
    while high - low > 1:
        middle = (low + high) // 2
        if len(spread_subset(field.period, phases, middle)) >= count:
            low = middle
        else:
            high = middle
    pool = sorted(spread_subset(field.period, phases, low))

    # Farthest point first, ties to the lowest tap set, so that every prefix of the table
    # (the chains of a smaller CHAINS) is spread as well as the pool allows.
    nearest = {index: field.period for index in pool}
    chosen = []
    for _ in range(count):
        best = max(pool, key=lambda index: (nearest[index], -index))
        pool.remove(best)
        del nearest[best]
        chosen.append((candidates[best], phases[best]))
        for index in pool:
            gap = distance(field.period, phases[index], phases[best])
            if gap < nearest[index]:
                nearest[index] = gap
    return chosen


def minimum_separation(period, phases):
    ordered = sorted(phases)
    gaps = [ordered[i + 1] - ordered[i] for i in range(len(ordered) - 1)]
    gaps.append(period - ordered[-1] + ordered[0])
    return min(gaps)


def build_tables():
    tables = {}
    report = []
    failed = False
    for width in sorted(POLY):
        if not check_primitive(width):
            print(f"FAIL W={width}: polynomial {POLY[width]:#x} is not primitive")
            failed = True
            continue
        field = Field(width)
        chosen = choose_taps(field)

        seed = CHECK_SEED & field.period
        for chain, (taps, phase) in enumerate(chosen):
            if len(set(taps)) != 3 or max(taps) >= width:
                print(f"FAIL W={width} chain {chain}: taps {taps}")
                failed = True
            if field.phase(taps) != phase or not field.check_phase(taps, phase, seed):
                print(f"FAIL W={width} chain {chain}: phase {phase} does not hold")
                failed = True

        # Two chains with one tap set would receive the same bits
        first_chain = {}
        for chain, (taps, _) in enumerate(chosen):
            key = tuple(sorted(taps))
            if key in first_chain:
                print(f"FAIL W={width} chains {first_chain[key]} and {chain}: same taps {key}")
                failed = True
            else:
                first_chain[key] = chain

        phases = [phase for _, phase in chosen]
        counts = sorted({min(DEFAULT_CHAINS, len(chosen)), len(chosen)})
        for count in counts:
            separation = minimum_separation(field.period, phases[:count])
            line = f"W={width} chains 0..{count - 1}: minimum phase separation {separation}"
            if width == DEFAULT_WIDTH:
                bound = SEPARATION_DEFAULT if count <= DEFAULT_CHAINS else SEPARATION_FULL
                line += f" (bound {bound})"
                if separation < bound:
                    print("FAIL " + line)
                    failed = True
                    continue
            report.append(line)
        tables[width] = [taps for taps, _ in chosen]
    return tables, report, failed


# OUTPUT
def sv_text(tables):
    lines = [
        "// Generated by rtl/lbist/gen_phase_table.py. Do not edit.",
        "package hlsc_lbist_phase_pkg;",
        "",
    ]
    for width, table in tables.items():
        lines.append(f"  localparam int unsigned PS_CHAINS_W{width} = {len(table)};")
    lines.append("")
    for width, table in tables.items():
        lines.append(
            f"  localparam int unsigned PS_TAPS_W{width}[PS_CHAINS_W{width}][3] = '{{"
        )
        rows = [f"      '{{{t0}, {t1}, {t2}}}" for t0, t1, t2 in table]
        lines.append(",\n".join(rows))
        lines.append("  };")
        lines.append("")
    lines += [
        "  function automatic int unsigned ps_tap(int unsigned prpg_w, int unsigned chain, int unsigned k);",
        "    ps_tap = 0;",
        "    if (k < 3) begin",
        "      case (prpg_w)",
    ]
    for width in tables:
        lines += [
            f"        {width}: if (chain < PS_CHAINS_W{width}) ps_tap = PS_TAPS_W{width}[chain][k];",
        ]
    lines += [
        "        default: ps_tap = 0;",
        "      endcase",
        "    end",
        "  endfunction",
        "",
        "endpackage",
        "",
    ]
    return "\n".join(lines)


def c_text(tables):
    lines = [
        "/* Generated by rtl/lbist/gen_phase_table.py. Do not edit. */",
        "#ifndef HLSC_LBIST_PHASE_H",
        "#define HLSC_LBIST_PHASE_H",
        "",
    ]
    for width, table in tables.items():
        lines.append(f"#define HLSC_LBIST_PS_CHAINS_W{width} {len(table)}u")
    lines.append("")
    for width, table in tables.items():
        lines.append(
            f"static const unsigned short hlsc_lbist_ps_taps_W{width}[{len(table)}][3] = {{"
        )
        rows = [f"  {{{t0}, {t1}, {t2}}}" for t0, t1, t2 in table]
        lines.append(",\n".join(rows))
        lines.append("};")
        lines.append("")
    lines += [
        "/* Tap k of chain for a PRPG of prpg_w bits, 0 for a width or chain out of range */",
        "#define HLSC_LBIST_PS_TAP(prpg_w, chain, k) \\",
    ]
    for width in tables:
        lines += [
            f"  ((prpg_w) == {width} && (chain) < HLSC_LBIST_PS_CHAINS_W{width} && (k) < 3 ? \\",
            f"     (unsigned)hlsc_lbist_ps_taps_W{width}[(chain)][(k)] : \\",
        ]
    lines[-1] = lines[-1].rstrip(" \\") + " 0u" + ")" * len(tables)
    lines += [
        "",
        "#endif",
        "",
    ]
    return "\n".join(lines)


def main():
    parser = argparse.ArgumentParser(description="Phase-shifter taps of the LBIST PRPG.")
    parser.add_argument(
        "--check",
        action="store_true",
        help="regenerate in memory and fail if the committed files differ",
    )
    args = parser.parse_args()

    tables, report, failed = build_tables()
    for line in report:
        print(line)
    if failed:
        return 1

    outputs = {SV_PATH: sv_text(tables), C_PATH: c_text(tables)}
    if args.check:
        stale = [
            path
            for path, text in outputs.items()
            if not path.exists() or path.read_text() != text
        ]
        for path in stale:
            print(f"FAIL {path.relative_to(ROOT)} differs from the generator")
        return 1 if stale else 0

    for path, text in outputs.items():
        path.parent.mkdir(parents=True, exist_ok=True)
        path.write_text(text)
        print(f"wrote {path.relative_to(ROOT)}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
