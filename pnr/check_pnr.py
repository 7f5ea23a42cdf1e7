import argparse
import math
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")


def read(path, problems):
    if not path.is_file():
        problems.append(f"missing report: {path}")
        return None
    return path.read_text(errors="replace")


# A slack just below zero is printed as -0.0, which must fail as well.
def below_zero(value):
    return value < 0 or math.copysign(1.0, value) < 0


def corner_slack(text, problems):
    slack = {}
    routed = None
    key = None
    for line in text.splitlines():
        line = line.strip()
        if not line or line.startswith("---") or line.split() == ["Group", "Slack"]:
            continue
        header = re.fullmatch(r"corner (\w+) (max|min)", line)
        group = re.fullmatch(r"\S+\s+(-?\d+(?:\.\d+)?)", line)
        if header:
            key = (header[1], header[2])
            slack.setdefault(key, None)
        elif re.fullmatch(r"routed [01]", line):
            routed = line.endswith("1")
        elif group and key:
            value = float(group[1])
            if slack[key] is None or below_zero(value - slack[key]):
                slack[key] = value
        else:
            problems.append(f"corner slack: unparsed line '{line}'")
    return slack, routed


def route_violations(text, problems):
    counts = re.findall(r"\[INFO DRT-0199\]\s+Number of violations = (\d+)", text)
    if not counts:
        problems.append("route log: no violation count")
        return None
    return int(counts[-1])


def cell_usage(text, problems):
    block = re.search(r"^Cell type report:.*\n((?:\s+.*\n)+?)\s+Total\s+(\d+)\s+[\d.]+\s*$", text, re.MULTILINE)
    if not block:
        problems.append("final log: no cell type report")
        return {}
    cells = {"Total": int(block[2])}
    for line in block[1].splitlines():
        row = re.fullmatch(r"\s+(\S.*?)\s+(\d+)\s+[\d.]+\s*", line)
        if row:
            cells[row[1]] = int(row[2])
        else:
            problems.append(f"final log: unparsed cell line '{line.strip()}'")
    return cells


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--flow-status", type=int, required=True)
    parser.add_argument("logs", type=Path)
    parser.add_argument("reports", type=Path)
    args = parser.parse_args()

    problems = []
    if args.flow_status != 0:
        problems.append(f"flow exit status {args.flow_status}")

    # cells and area
    final_log = read(args.logs / "6_report.log", problems)
    if final_log is not None:
        cells = cell_usage(final_log, problems)
        if cells:
            logic = cells["Total"] - sum(cells.get(row, 0) for row in ("Macro", "Fill cell", "Tap cell"))
            print(f"cells: {logic} without fill and taps, {cells.get('Macro', 0)} macros")
        area = re.search(r"^Design area (\d+) um\^2 (\d+)% utilization\.$", final_log, re.MULTILINE)
        if area:
            print(f"area: {area[1]} um2, {area[2]}% utilization")
        else:
            problems.append("final log: no design area")

    # routing
    violations = None
    route_log = read(args.logs / "5_2_route.log", problems)
    if route_log is not None:
        violations = route_violations(route_log, problems)
    slack, routed = {}, None
    slack_text = read(args.reports / "6_corner_slack.rpt", problems)
    if slack_text is not None:
        slack, routed = corner_slack(slack_text, problems)
        if routed is None:
            problems.append("corner slack: no routing state")
    print(f"route: {'every net routed' if routed else 'unrouted nets'}, "
          f"{'?' if violations is None else violations} violations")
    if routed is False:
        problems.append("unrouted nets")
    if violations:
        problems.append(f"{violations} route violations")

    # worst slack per corner
    for corner in CORNERS:
        setup = slack.get((corner, "max"))
        hold = slack.get((corner, "min"))
        print(f"{corner}: setup {'?' if setup is None else setup} ps, hold {'?' if hold is None else hold} ps")
        for check, value in (("setup", setup), ("hold", hold)):
            if value is None:
                problems.append(f"{corner} {check}: no worst slack")
            elif below_zero(value):
                problems.append(f"{corner} {check}: worst slack {value} ps")

    for problem in problems:
        print(f"failed: {problem}")
    print("layout passed" if not problems else "layout failed")
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
