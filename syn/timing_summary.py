#!/usr/bin/env python3
"""Worst setup slack of a synthesis run, for the design and per unit."""

import argparse
import re
import sys
from collections import defaultdict
from pathlib import Path

NUMBER = r"-?\d+(?:\.\d+)?"
ENDPOINT_LINE = re.compile(rf"^Endpoint (\S+), slack ({NUMBER}), from (\S+)$")
PATH_HEAD = re.compile(rf"^Endpoint (\S+), slack ({NUMBER})$")
PATH_START = re.compile(r"^Startpoint (\S+), (rising|falling) edge of (\S+)$")
PATH_COLUMNS = re.compile(r"^\s+delay\s+time\s+fanout\s+load\s+slew\s+pins \(cell\) net$")
PATH_INPUT = re.compile(rf"^\s+{NUMBER}\s+{NUMBER}\s+input delay and latency$")
PATH_PORT = re.compile(rf"^\s+{NUMBER}\s+{NUMBER} [v^]\s+\d+\s+{NUMBER}\s+{NUMBER}\s+(\S+) \(port\) \S+$")
PATH_ARC = re.compile(
    rf"^\s+{NUMBER}\s+{NUMBER} [v^]\s+\d+\s+{NUMBER}\s+{NUMBER}\s+(\S+) -> \S+ \((\S+)\) \S+$")
PATH_ARRIVAL = re.compile(rf"^\s+{NUMBER}\s+arrival at (\S+)(?: \(\S+\))?$")
PATH_REQUIRED = re.compile(rf"^\s+{NUMBER}\s+required$")
PATH_SLACK = re.compile(rf"^\s+({NUMBER})\s+slack \((met|violated)\)$")
TOTAL_LINE = re.compile(rf"^(wns|tns|worst slack) ({NUMBER})$")
RESULT_LINE = re.compile(rf"^(cells|registers|area) ({NUMBER})$")
MODULE_HEAD = re.compile(r"^=== (\S+(?: hierarchy)?) ===$")
MODULE_CELLS = re.compile(rf"^\s+(\d+)\s+({NUMBER}) cells$")
CELL_LINE = re.compile(rf"^\s+(\d+)\s+{NUMBER}\s+(\S+)$")
# flip-flops and latches of the standard cell library
REGISTER_CELL = re.compile(r"^(DFF|SDF|DHL|DLL|ASYNC_DFF)")

PORTS = "(ports)"
TOP = "(top)"


class ReportError(Exception):
    pass


def read_lines(path):
    if not path.is_file():
        raise ReportError(f"{path}: report missing")
    lines = [line.rstrip("\n") for line in path.read_text().splitlines()]
    return [line for line in lines if not line.startswith("# generated-by")]


def slack_value(text):
    """Slack and whether it is negative, also where it rounds to -0.0."""
    return float(text), text.startswith("-")


def unit_of(endpoint):
    """First level of the instance path, or a group for ports and top flops."""
    if "/" not in endpoint:
        return PORTS
    instance = endpoint.rsplit("/", 1)[0]
    first = re.split(r"[./]", instance, maxsplit=1)[0]
    return TOP if first == instance else first


def bus_name(name):
    """Register or port name with bit indices, cell tag and pin dropped."""
    name = re.sub(r"\$[^/]*(/[^/]+)?$", "", name)
    return re.sub(r"\[\d+\]", "[*]", name)


def read_totals(folder):
    totals = {}
    for line in read_lines(folder / "timing.rpt"):
        match = TOTAL_LINE.match(line)
        if not match:
            raise ReportError(f"timing.rpt: cannot parse '{line}'")
        totals[match.group(1)] = float(match.group(2))
    for key in ("wns", "tns", "worst slack"):
        if key not in totals:
            raise ReportError(f"timing.rpt: no '{key}' line")
    return totals


def read_results(folder):
    results = {}
    for line in read_lines(folder / "results.rpt"):
        match = RESULT_LINE.match(line)
        if match:
            results[match.group(1)] = float(match.group(2))
    for key in ("cells", "registers", "area"):
        if key not in results:
            raise ReportError(f"results.rpt: no '{key}' line")
    return results


def read_endpoints(folder):
    endpoints = []
    for line in read_lines(folder / "endpoints.rpt"):
        match = ENDPOINT_LINE.match(line)
        if not match:
            raise ReportError(f"endpoints.rpt: cannot parse '{line}'")
        endpoints.append((match.group(1), *slack_value(match.group(2))))
    if not endpoints:
        raise ReportError("endpoints.rpt: no timed endpoint")
    return endpoints


def read_paths(path):
    """Full path reports: endpoint, startpoint, slack and logic depth."""
    lines = read_lines(path)
    if [line.strip() for line in lines if line.strip()] == ["no path is found"]:
        return []
    paths = []
    current = None
    for line in lines:
        if not line.strip():
            continue
        head = PATH_HEAD.match(line)
        if head:
            if current is not None:
                raise ReportError(f"{path.name}: path to {current['end']} has no slack line")
            current = {"end": head.group(1), "start": None, "depth": 0, "slack": None}
            continue
        if current is None:
            raise ReportError(f"{path.name}: line outside a path '{line}'")
        start = PATH_START.match(line)
        arc = PATH_ARC.match(line)
        slack = PATH_SLACK.match(line)
        if start:
            current["start"] = start.group(1)
        elif arc:
            # the launching flop or macro is no logic level
            if arc.group(1) != current["start"]:
                current["depth"] += 1
        elif slack:
            if current["start"] is None:
                raise ReportError(f"{path.name}: path to {current['end']} has no startpoint")
            current["slack"], current["negative"] = slack_value(slack.group(1))
            paths.append(current)
            current = None
        elif not (PATH_COLUMNS.match(line) or PATH_INPUT.match(line) or PATH_PORT.match(line)
                  or PATH_ARRIVAL.match(line) or PATH_REQUIRED.match(line)):
            raise ReportError(f"{path.name}: cannot parse '{line}'")
    if current is not None:
        raise ReportError(f"{path.name}: last path to {current['end']} is cut short")
    return paths


def read_cells(folder, macros):
    """Cells per module, and macro instances of the whole design."""
    modules = {}
    library_cells = defaultdict(dict)
    section = None
    for line in read_lines(folder / "cells.rpt"):
        head = MODULE_HEAD.match(line)
        total = MODULE_CELLS.match(line)
        cell = CELL_LINE.match(line)
        if head:
            section = head.group(1)
        elif section is None:
            continue
        elif total:
            modules[section] = int(total.group(1))
        elif cell:
            library_cells[section][cell.group(2)] = int(cell.group(1))

    # a run that keeps modules adds a section for the whole hierarchy
    whole = "design hierarchy" if "design hierarchy" in modules else None
    if whole is None and len(modules) == 1:
        whole = next(iter(modules))
    if whole is None:
        raise ReportError("cells.rpt: no section for the whole design")
    macro_count = {name: count for name, count in library_cells[whole].items()
                   if name in macros}
    registers = {module: sum(count for name, count in cells.items() if REGISTER_CELL.match(name))
                 for module, cells in library_cells.items()}
    return modules, whole, macro_count, registers


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("run", type=Path, help="run folder of make synth")
    parser.add_argument("--unit", action="append", default=[],
                        help="instance that must hold timed endpoints (repeat)")
    parser.add_argument("--macros", default="", help="names of the macro cells")
    parser.add_argument("--groups", type=int, default=10,
                        help="failing path groups listed per unit")
    args = parser.parse_args()

    try:
        totals = read_totals(args.run)
        results = read_results(args.run)
        endpoints = read_endpoints(args.run)
        failing = read_paths(args.run / "failing.rpt")
        modules, whole, macro_count, registers = read_cells(args.run, set(args.macros.split()))
    except ReportError as error:
        print(f"timing summary: {error}", file=sys.stderr)
        return 2

    worst = defaultdict(lambda: float("inf"))
    total_negative = defaultdict(float)
    counts = defaultdict(int)
    violations = defaultdict(int)
    negatives = 0
    zeros = 0
    for name, slack, negative in endpoints:
        unit = unit_of(name)
        counts[unit] += 1
        worst[unit] = min(worst[unit], slack)
        negatives += negative
        zeros += slack == 0 and not negative
        if negative:
            violations[unit] += 1
            total_negative[unit] += slack

    # cross-checks between the reports
    problems = []
    for unit in args.unit:
        if counts[unit] == 0:
            problems.append(f"unit {unit} has no timed endpoint")
    design_worst = min(worst.values())
    if abs(design_worst - totals["worst slack"]) > 0.15:
        problems.append(f"worst endpoint slack {design_worst} differs from the total "
                        f"{totals['worst slack']}")
    # a slack printed as 0.0 may lie on either side of zero
    if not negatives <= len(failing) <= negatives + zeros:
        problems.append(f"{negatives} endpoints have negative slack and {zeros} a slack of "
                        f"0.0, but {len(failing)} failing paths are reported")
    if modules[whole] != int(results["cells"]):
        problems.append(f"{modules[whole]} cells in cells.rpt, {int(results['cells'])} "
                        f"in results.rpt")
    if registers[whole] != int(results["registers"]):
        problems.append(f"{registers[whole]} registers in cells.rpt, "
                        f"{int(results['registers'])} in results.rpt")
    kept = sum(count for module, count in registers.items() if module != whole)
    if whole == "design hierarchy" and kept != registers[whole]:
        problems.append(f"the kept modules hold {kept} registers, the design {registers[whole]}")
    if problems:
        for problem in problems:
            print(f"timing summary: {problem}", file=sys.stderr)
        return 2

    macro_text = ", ".join(f"{name} {count}" for name, count in sorted(macro_count.items()))
    print(f"cells {int(results['cells'])}, registers {int(results['registers'])}, "
          f"area {results['area']:.0f} um2, macros {sum(macro_count.values())}"
          + (f" ({macro_text})" if macro_text else ""))
    print(f"worst setup slack {totals['worst slack']:.1f} ps, "
          f"total negative slack {totals['tns']:.1f} ps")
    print()

    order = list(args.unit) + sorted(unit for unit in counts if unit not in args.unit)
    print(f"{'unit':<14}{'cells':>9}{'registers':>11}{'endpoints':>11}{'failing':>9}"
          f"{'worst (ps)':>12}{'TNS (ps)':>12}")
    for unit in order:
        module = "cvy_" + unit[2:] if unit.startswith("u_") else None
        cells = str(modules[module]) if module in modules else "-"
        flops = str(registers[module]) if module in registers else "-"
        print(f"{unit:<14}{cells:>9}{flops:>11}{counts[unit]:>11}{violations[unit]:>9}"
              f"{worst[unit]:>12.1f}{total_negative[unit]:>12.1f}")

    failing = [path for path in failing if path["negative"]]
    if failing:
        groups = {}
        for path in failing:
            key = (unit_of(path["end"]), bus_name(path["start"]), bus_name(path["end"]))
            group = groups.setdefault(key, {"slack": path["slack"], "depth": 0, "count": 0})
            group["count"] += 1
            group["slack"] = min(group["slack"], path["slack"])
            group["depth"] = max(group["depth"], path["depth"])
        print()
        print("failing paths by unit, bits of one bus together (worst slack, deepest logic)")
        for unit in order:
            unit_groups = sorted((value["slack"], key, value) for key, value in groups.items()
                                 if key[0] == unit)
            if not unit_groups:
                continue
            print(f"{unit}: {len(unit_groups)} groups")
            for slack, key, value in unit_groups[:args.groups]:
                print(f"  {slack:8.1f} ps  depth {value['depth']:>3}  {value['count']:>5} ends  "
                      f"{key[1]} -> {key[2]}")
            if len(unit_groups) > args.groups:
                print(f"  ... {len(unit_groups) - args.groups} more groups")

    if any(negative for _, _, negative in endpoints):
        print(f"\nsetup timing not met: worst slack {totals['worst slack']:.1f} ps")
        return 1
    print("\nsetup timing met")
    return 0


if __name__ == "__main__":
    sys.exit(main())
