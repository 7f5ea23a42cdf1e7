#!/usr/bin/env python3
import argparse
from pathlib import Path

# findings of the reference after which an x of the RTL may take any value
OPEN_VALUE_FINDINGS = {"x", "undriven", "full_case", "parallel_case"}


def quoted(text):
    return "'" + text.replace("'", "''") + "'"


def listed(items):
    return "[" + ", ".join(quoted(item) for item in items) + "]"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--top", required=True)
    parser.add_argument("--reference", required=True)
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--findings", required=True)
    parser.add_argument("--hints")
    parser.add_argument("--lib", action="append", default=[])
    parser.add_argument("--clock", action="append", default=[])
    parser.add_argument("--reset", action="append", default=[], help="input=level, held at the start")
    parser.add_argument("--reset-cycles", type=int, default=1)
    parser.add_argument("--cuts", help="register bits cut out of both designs, with their reset values")
    parser.add_argument("--budget", type=int, required=True, help="wall time in seconds")
    parser.add_argument("--threads", type=int, default=1)
    parser.add_argument("--output", required=True)
    args = parser.parse_args()

    # paths in the job count from the folder it is run in
    folder = Path(args.output).parent

    def relative(path):
        return str(Path(path).relative_to(folder))

    boxes = relative(args.reference + ".boxes")

    kinds = {line.split()[0] for line in Path(args.findings).read_text().splitlines() if line.strip()}
    open_values = sorted(kinds & OPEN_VALUE_FINDINGS)
    golden_x = "dont_care" if open_values else "free"

    lines = [
        "input_paths:",
        f"  - {listed([relative(args.reference), boxes])}",
        f"  - {listed([relative(args.netlist), boxes])}",
        f"verilog_design1_top: {quoted(args.top)}",
        f"verilog_design2_top: {quoted(args.top)}",
        f"liberty_files: {listed(args.lib)}",
        "mode: replace",
        f"golden_x: {golden_x}",
        "coarse_cells: true",
        f"clock: {listed(args.clock)}",
    ]
    # a cut register holds its reset value while the reset is held
    if args.cuts:
        for line in Path(args.cuts).read_text().splitlines():
            if line.strip():
                name, base, value = line.split()
                args.reset.append(f"{base}_state={value}")
    if args.reset:
        levels = ", ".join(f"{name}: {level}" for name, level in (item.split("=") for item in args.reset))
        lines += [f"reset: {{{levels}}}", f"reset_cycles: {args.reset_cycles}"]
    if args.hints:
        lines.append(f"hints: {listed([relative(args.hints)])}")
    lines += [
        f"budget_wall_s: {args.budget}",
        f"threads: {args.threads}",
        "report_json: 'report.json'",
        "log_file: 'check.log'",
    ]
    Path(args.output).write_text("\n".join(lines) + "\n")
    if open_values:
        print(f"golden_x dont_care, because the reference findings name {', '.join(open_values)}")


if __name__ == "__main__":
    main()
