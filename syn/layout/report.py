#!/usr/bin/env python3
"""Tabulate the layout sign-off figures of every unit, or of a whole block, and fail on any miss."""

import argparse
import math
import re
import sys
from pathlib import Path

CLOCK_PERIOD_PS = 3000.0
MAX_UNIT_CELLS = 40000
CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")

SECTIONS = {
    "CELLS": ("cells", "area_um2"),
    "TIMING": tuple(
        f"{corner}_{check}_{figure}"
        for corner in CORNERS
        for check in CHECKS
        for figure in ("worst_slack_ps", "tns_ps")
    ),
    "PORTS": ("inputs", "outputs", "port_delay_warnings", "ports_without_delay"),
    "ROUTING": ("routed_nets", "unrouted_nets"),
}


class ReportError(Exception):
    pass


def read_signoff(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    figures = {}
    section = None
    for number, line in enumerate(path.read_text().splitlines(), 1):
        line = line.strip()
        if not line:
            continue
        if line in SECTIONS:
            section = line
            figures[section] = {}
            continue
        words = line.split()
        if section is None or len(words) != 2:
            raise ReportError(f"{path}:{number}: unparsed line '{line}'")
        try:
            value = float(words[1])
        except ValueError:
            value = math.nan
        if not math.isfinite(value):
            raise ReportError(f"{path}:{number}: unparsed figure '{line}'")
        figures[section][words[0]] = value
    flat = {}
    for section, names in SECTIONS.items():
        if section not in figures:
            raise ReportError(f"{path}: missing section {section}")
        for name in names:
            if name not in figures[section]:
                raise ReportError(f"{path}: missing figure {name} in {section}")
            flat[name] = figures[section][name]
    return flat


def read_drc(report_path, log_path):
    if not report_path.is_file():
        raise ReportError(f"missing report {report_path}")
    listed = sum(
        1 for line in report_path.read_text().splitlines() if line.startswith("violation type")
    )
    if not log_path.is_file():
        raise ReportError(f"missing log {log_path}")
    counts = re.findall(r"Number of violations = (\d+)", log_path.read_text())
    if not counts:
        raise ReportError(f"{log_path}: no count of router violations")
    return max(listed, int(counts[-1]))


def read_period(sdc_path):
    if not sdc_path.is_file():
        raise ReportError(f"missing constraints {sdc_path}")
    match = re.search(r"create_clock\b.*-period\s+([0-9.]+)", sdc_path.read_text())
    if match is None:
        raise ReportError(f"{sdc_path}: no clock period")
    return float(match.group(1))


def read_ports(netlist_path, top):
    """Every bit of the top's ports, with its direction."""
    if not netlist_path.is_file():
        raise ReportError(f"missing netlist {netlist_path}")
    text = netlist_path.read_text()
    module = re.search(rf"^module\s+{re.escape(top)}\b(.*?)^endmodule", text, re.M | re.S)
    if module is None:
        raise ReportError(f"{netlist_path}: no module {top}")
    ports = {}
    declaration = re.compile(
        r"^\s*(input|output|inout)\s+(?:wire\s+)?(?:\[(\d+):(\d+)\]\s+)?([^;]+);", re.M
    )
    for direction, high, low, names in declaration.findall(module.group(1)):
        for name in (word.strip() for word in names.split(",")):
            if high == "":
                ports[name] = direction
                continue
            first, last = sorted((int(high), int(low)))
            for bit in range(first, last + 1):
                ports[f"{name}[{bit}]"] = direction
    if not ports:
        raise ReportError(f"{netlist_path}: no ports in {top}")
    return ports


def read_constraints(sdc_path):
    """Clocks, generated clocks and the port delays of a written SDC."""
    if not sdc_path.is_file():
        raise ReportError(f"missing constraints {sdc_path}")
    clocks = {}
    generated = {}
    delays = {}
    for line in sdc_path.read_text().splitlines():
        words = line.split()
        if not words:
            continue
        targets = [
            braced or bare
            for braced, bare in re.findall(r"\[get_ports (?:\{([^}]*)\}|([^\s\]]+))\]", line)
        ]
        if words[0] == "create_clock":
            name = re.search(r"-name\s+(\S+)", line)
            if name and targets:
                clocks[name.group(1)] = targets[-1].split()
        elif words[0] == "create_generated_clock":
            name = re.search(r"-name\s+(\S+)", line)
            divide = re.search(r"-divide_by\s+(\d+)", line)
            multiply = re.search(r"-multiply_by\s+(\d+)", line)
            if name and len(targets) == 2:
                generated[name.group(1)] = {
                    "source": targets[0].split(),
                    "ports": targets[1].split(),
                    "ratio": (int(divide.group(1)) if divide else 1)
                    / (int(multiply.group(1)) if multiply else 1),
                }
        elif words[0] in ("set_input_delay", "set_output_delay"):
            kinds = {kind for kind in ("min", "max") if f"-{kind}" in words} or {"min", "max"}
            for target in targets:
                for port in target.split():
                    delays.setdefault(port, set()).update(kinds)
    return clocks, generated, delays


def read_port_check(report_path):
    """Ports that the layout's port check found without a delay."""
    if not report_path.is_file():
        raise ReportError(f"missing report {report_path}")
    return [
        line.strip()
        for line in report_path.read_text().splitlines()
        if line.strip() and not line.startswith("Warning")
    ]


def port_misses(netlist_path, sdc_path, check_path, top, clock_outputs):
    """A block's ports: every one but the clocks has a minimum and a maximum delay, and each
    clock output carries a clock generated from the main clock at the same rate."""
    ports = read_ports(netlist_path, top)
    clocks, generated, delays = read_constraints(sdc_path)
    found = []
    clock_inputs = {port for sources in clocks.values() for port in sources}
    main_clock = next(iter(clocks.values()), [])
    for port in clock_outputs:
        if ports.get(port) != "output":
            found.append(f"no output {port}")
            continue
        carriers = [clock for clock in generated.values() if port in clock["ports"]]
        if not carriers:
            found.append(f"no generated clock on {port}")
        elif carriers[0]["source"] != main_clock or carriers[0]["ratio"] != 1:
            found.append(f"the clock on {port} is not the main clock divided by one")
    for kind in ("min", "max"):
        lacking = [
            port
            for port in sorted(ports)
            if port not in clock_inputs
            and port not in clock_outputs
            and kind not in delays.get(port, set())
        ]
        if lacking:
            shown = " ".join(lacking[:4]) + (" .." if len(lacking) > 4 else "")
            found.append(f"no {kind} delay on {len(lacking)} ports ({shown})")
    unexpected = [port for port in read_port_check(check_path) if port not in clock_outputs]
    if unexpected:
        found.append(f"ports without delay in the layout's check: {' '.join(unexpected)}")
    return found


def read_synthesis_cells(log_path):
    if not log_path.is_file():
        raise ReportError(f"missing log {log_path}")
    match = re.search(r"^cells (\d+)$", log_path.read_text(), re.M)
    if match is None:
        raise ReportError(f"{log_path}: no cell count")
    return int(match.group(1))


def unit_figures(build, unit, clock_outputs=None):
    flow = build / unit / "flow"
    reports = flow / "reports" / "asap7" / unit / "base"
    results = flow / "results" / "asap7" / unit / "base"
    figures = read_signoff(reports / "6_signoff.rpt")
    figures["drc"] = read_drc(
        reports / "5_route_drc.rpt", flow / "logs" / "asap7" / unit / "base" / "5_2_route.log"
    )
    figures["synthesis_cells"] = read_synthesis_cells(build / unit / "synth.log")
    figures["period_ps"] = read_period(results / "6_final.sdc")
    if clock_outputs is not None:
        figures["port_misses"] = port_misses(
            results / "6_final.v",
            results / "6_final.sdc",
            reports / "6_port_delays.rpt",
            unit,
            clock_outputs,
        )
    return figures


def route_note(build, unit):
    flow = build / unit / "flow"
    try:
        count = read_drc(
            flow / "reports" / "asap7" / unit / "base" / "5_route_drc.rpt",
            flow / "logs" / "asap7" / unit / "base" / "5_2_route.log",
        )
    except ReportError:
        return ""
    return f" (the router left {count} violations)"


def misses(figures):
    found = []
    if figures["synthesis_cells"] > MAX_UNIT_CELLS:
        found.append(f"{figures['synthesis_cells']} cells in synthesis")
    if figures["period_ps"] != CLOCK_PERIOD_PS:
        found.append(f"clock period {figures['period_ps']:g} ps")
    for corner in CORNERS:
        for check in CHECKS:
            slack = figures[f"{corner}_{check}_worst_slack_ps"]
            if slack < 0.0:
                found.append(f"{check} slack {slack:.1f} ps at {corner}")
    if "port_misses" in figures:
        found.extend(figures["port_misses"])
    elif figures["ports_without_delay"] or figures["port_delay_warnings"]:
        found.append(f"{figures['ports_without_delay']:.0f} ports without a min or max delay")
    if figures["unrouted_nets"]:
        found.append(f"{figures['unrouted_nets']:.0f} unrouted nets")
    if figures["routed_nets"] == 0:
        found.append("no routed nets")
    if figures["drc"]:
        found.append(f"{figures['drc']} router violations")
    return found


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("build", type=Path, help="folder that holds one folder per unit")
    parser.add_argument("units", nargs="+")
    parser.add_argument(
        "--block",
        action="store_true",
        help="check a whole block's ports against its final SDC, not only the layout's count",
    )
    parser.add_argument(
        "--clock-output",
        action="append",
        default=[],
        metavar="PORT",
        help="with --block, an output that carries a generated clock and no data delay",
    )
    args = parser.parse_args()
    if args.clock_output and not args.block:
        parser.error("--clock-output needs --block")
    clock_outputs = args.clock_output if args.block else None

    header = (
        f"{'unit':16} {'synth':>6} {'cells':>7} {'area_um2':>9} "
        + " ".join(f"{c + ' ' + k:>14}" for c in CORNERS for k in ("setup", "hold"))
        + f" {'routed/unrouted':>16} {'drc':>4}  result"
    )
    print(header)
    failed = []
    for unit in args.units:
        try:
            figures = unit_figures(args.build, unit, clock_outputs)
        except ReportError as error:
            print(f"{unit:16} {'no figures':>7}  {error}{route_note(args.build, unit)}")
            failed.append(unit)
            continue
        slacks = " ".join(
            f"{figures[f'{c}_{k}_worst_slack_ps']:7.1f}/{figures[f'{c}_{k}_tns_ps']:6.1f}"
            for c in CORNERS
            for k in CHECKS
        )
        routing = f"{figures['routed_nets']:.0f}/{figures['unrouted_nets']:.0f}"
        found = misses(figures)
        print(
            f"{unit:16} {figures['synthesis_cells']:6d} {figures['cells']:7.0f}"
            f" {figures['area_um2']:9.1f} {slacks}"
            f" {routing:>16} {figures['drc']:4d}  {'; '.join(found) if found else 'met'}"
        )
        if found:
            failed.append(unit)
    print("Cells in synthesis and after layout. Slacks are worst/total negative, in ps.")
    if failed:
        print(f"FAILED: {' '.join(failed)}")
        return 1
    print("All units met.")
    return 0


if __name__ == "__main__":
    sys.exit(main())
