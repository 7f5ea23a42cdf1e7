#!/usr/bin/env python3
import argparse
import concurrent.futures
import csv
import random
import re
import shutil
import subprocess
import sys
from pathlib import Path

import results

TABLE = Path("dv/mutants/mutants.tsv")
FIELDS = ["id", "unit", "file", "line", "old", "new", "test", "status"]
WORK = Path("build/mutants")
LEFT_OUT = {"build", ".git", ".venv"}

# a line is control logic when it tests a condition or drives a control signal
CONTROL_NAME = r"\w*_(valid|ready|en|we|re|sel|state|next|stall|last|hit|done|go|kill|flush|pop|push|full|empty|grant|req|ack|busy|fire|take)(_s\d)?\b"
CONTROL = re.compile(
    r"^\s*((end\s+)?else\s+)?if\s*\(|^\s*case[zx]?\s*\(|^\s*(assign\s+)?" + CONTROL_NAME + r"(\s*\[[^]]*\])?\s*<?=[^=]"
)

# declarations, and the reset branch, whose faults every test kills at once
SKIP = re.compile(
    r"^\s*(else\s+)?if\s*\(\s*!\s*rst_n\s*\)|^\s*(`|//|module\b|endmodule\b|input\b|output\b|inout\b|wire\b|reg\b|integer\b|genvar\b"
    r"|localparam\b|parameter\b|function\b|endfunction\b|task\b|endtask\b|generate\b|endgenerate\b"
    r"|begin\b|end\b|endcase\b|default\s*:|always\b|initial\b|\.\w+\s*\(|\)\s*;)"
)


def flip_constant(match):
    width, base, digits = match.group(1), match.group(2).lower(), match.group(3).replace("_", "")
    radix = {"b": 2, "d": 10, "h": 16}[base]
    try:
        value = int(digits, radix) ^ 1
    except ValueError:
        return None
    text = {"b": format(value, "b").zfill(len(digits)), "d": str(value), "h": format(value, "x")}[base]
    return f"{width}'{match.group(2)}{text}"


def negate_if(code):
    match = re.search(r"\bif\s*\(", code)
    if not match:
        return None
    depth = 0
    for position in range(match.end() - 1, len(code)):
        if code[position] == "(":
            depth += 1
        elif code[position] == ")":
            depth -= 1
            if depth == 0:
                condition = code[match.end() : position]
                return code[: match.end()] + "!(" + condition + ")" + code[position:]
    return None


def substitute(pattern, replacement):
    def apply(code):
        new, count = re.subn(pattern, replacement, code, count=1)
        return new if count else None

    return apply


def flip_first_constant(code):
    for match in re.finditer(r"(\d+)'([bBdDhH])([0-9a-fA-F_]+)", code):
        flipped = flip_constant(match)
        if flipped is not None:
            return code[: match.start()] + flipped + code[match.end() :]
    return None


OPERATORS = {
    "eq-ne": substitute(r"(?<![=!<>])==(?!=)", "!="),
    "ne-eq": substitute(r"!=(?!=)", "=="),
    "and-or": substitute(r"&&", "||"),
    "or-and": substitute(r"\|\|", "&&"),
    "bitand-bitor": substitute(r"(?<![&(~])&(?![&])(?=\s)", "|"),
    "bitor-bitand": substitute(r"(?<![|(~])\|(?![|])(?=\s)", "&"),
    "inc-dec": substitute(r"\+\s*(\d+'[dDhHbB])?1\b", lambda m: "- " + (m.group(1) or "") + "1"),
    "dec-inc": substitute(r"(?<=\s)-\s*(\d+'[dDhHbB])?1\b", lambda m: "+ " + (m.group(1) or "") + "1"),
    "lt-le": substitute(r"(?<![<])<(?![<=])", "<="),
    "gt-ge": substitute(r"(?<![>])>(?![>=])", ">="),
    "constant-bit": flip_first_constant,
    "negate-if": negate_if,
}


def split_comment(text):
    position = text.find("//")
    return (text, "") if position < 0 else (text[:position], text[position:])


def mutations(text):
    code, comment = split_comment(text)
    found = []
    for name, operator in OPERATORS.items():
        new = operator(code)
        if new is not None and new != code:
            found.append((name, new + comment))
    return found


def unit_files(unit):
    listing = Path(f"rtl/{unit}/{unit}.f")
    if not listing.is_file():
        sys.exit(f"missing file: {listing}")
    files = []
    for entry in listing.read_text().split("\n"):
        entry = entry.split("//")[0].strip()
        if entry and not entry.startswith(("-", "+")) and entry.endswith(".v"):
            files.append(entry)
    return files


def read_table():
    if not TABLE.is_file():
        return []
    with open(TABLE, newline="") as handle:
        return list(csv.DictReader(handle, delimiter="\t", quoting=csv.QUOTE_NONE, escapechar="\\"))


def write_table(rows):
    TABLE.parent.mkdir(parents=True, exist_ok=True)
    with open(TABLE, "w", newline="") as handle:
        writer = csv.DictWriter(handle, FIELDS, delimiter="\t", quoting=csv.QUOTE_NONE, escapechar="\\", lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)


def shuffle(items, count, seed, salt):
    # shuf draws, so that a row can be drawn again by hand with the same source
    source = WORK / f"random-{seed}-{salt}.bin"
    source.parent.mkdir(parents=True, exist_ok=True)
    source.write_bytes(random.Random(f"{seed}-{salt}").randbytes(1 << 16))
    text = "".join(f"{item}\n" for item in items)
    picked = subprocess.run(
        ["shuf", "-n", str(count), f"--random-source={source}"], input=text, capture_output=True, text=True, check=True
    ).stdout.split("\n")
    return [line for line in picked if line]


def draw(args):
    rows = read_table()
    taken = {(row["file"], row["line"]) for row in rows}
    number = 1 + max((int(row["id"][1:]) for row in rows), default=0)

    control, data = [], []
    for unit in args.units:
        for name in unit_files(unit):
            for index, text in enumerate(Path(name).read_text().split("\n"), start=1):
                if (name, str(index)) in taken or SKIP.match(text) or not mutations(text):
                    continue
                (control if CONTROL.search(split_comment(text)[0]) else data).append(f"{unit}\t{name}\t{index}")

    half = args.count // 2
    picks = shuffle(control, half, args.seed, f"control-{number}")
    picks += shuffle(data, args.count - len(picks), args.seed, f"data-{number}")
    if len(picks) < args.count:
        print(f"only {len(picks)} lines left to draw from", file=sys.stderr)
    for pick in picks:
        unit, name, index = pick.split("\t")
        text = Path(name).read_text().split("\n")[int(index) - 1]
        choices = mutations(text)
        operator = shuffle([str(position) for position in range(len(choices))], 1, args.seed, f"op-{number}")[0]
        new = choices[int(operator)][1]
        rows.append(
            {
                "id": f"M{number:03d}",
                "unit": unit,
                "file": name,
                "line": index,
                "old": text.strip(),
                "new": new.strip(),
                "test": args.test or f"unit:{unit}",
                "status": "new",
            }
        )
        print(f"M{number:03d} {name}:{index} [{choices[int(operator)][0]}] {new.strip()}")
        number += 1
    write_table(rows)


def copy_tree(folder):
    if folder.exists():
        shutil.rmtree(folder)
    folder.mkdir(parents=True)
    ignore = shutil.ignore_patterns("__pycache__", "*.pyc", "sim_build", "obj_dir")
    for source in Path(".").iterdir():
        if source.name in LEFT_OUT:
            continue
        if source.is_dir():
            shutil.copytree(source, folder / source.name, ignore=ignore, symlinks=False)
        elif source.is_file():
            shutil.copy2(source, folder / source.name)
    (folder / ".venv").symlink_to(Path(".venv").resolve())


def run_test(folder, test, args):
    kind, name = test.split(":", 1)
    target = {"unit": f"run-unit-{name}", "top": f"run-top-{name}"}[kind]
    command = ["make", "--no-print-directory", "-C", str(folder), target, f"SEED={args.seed}", f"RUN_TIMEOUT={args.timeout}"]
    with open(folder / "make.log", "w") as log:
        subprocess.run(command, stdout=log, stderr=subprocess.STDOUT, stdin=subprocess.DEVNULL)
    return judge(folder / "build" / kind / name, args.error_pattern)


# a wall-clock time-out or a run that never started is no kill, a failed test is
def judge(run, error_pattern):
    status = run / "sim.rc"
    if status.is_file() and status.read_text().strip() == "124":
        return "timeout"
    if not (run / "results.xml").is_file():
        return "build-error"
    outcome = results.Run(run)
    results.read_results(outcome)
    results.read_log(outcome, error_pattern)
    if not outcome.tests:
        return "build-error"
    return "killed" if outcome.failed else "survived"


def apply(folder, row):
    path = folder / row["file"]
    lines = path.read_text().split("\n")
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        return False
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"]
    path.write_text("\n".join(lines))
    return True


def run_row(row, args):
    folder = WORK / row["id"]
    copy_tree(folder)
    if not apply(folder, row):
        return "stale"
    return run_test(folder, row["test"], args)


def run(args):
    rows = read_table()
    chosen = [row for row in rows if row["unit"] in args.units]
    if not chosen:
        sys.exit(f"no rows for units {' '.join(args.units)} in {TABLE}")

    # the untouched tree must pass every test that a row names
    failing = []
    for test in sorted({row["test"] for row in chosen}):
        folder = WORK / ("baseline-" + test.replace(":", "-"))
        copy_tree(folder)
        outcome = run_test(folder, test, args)
        print(f"baseline {test}: {'pass' if outcome == 'survived' else outcome}")
        if outcome != "survived":
            failing.append(test)
    if failing:
        sys.exit(f"baseline fails for {' '.join(failing)}, no mutant was run")

    with concurrent.futures.ThreadPoolExecutor(args.jobs) as pool:
        outcomes = dict(zip((row["id"] for row in chosen), pool.map(lambda row: run_row(row, args), chosen)))
    for row in rows:
        if row["id"] in outcomes:
            row["status"] = outcomes[row["id"]]
            print(f"{row['id']} {row['file']}:{row['line']} {row['status']}")
    write_table(rows)

    killed = sum(1 for value in outcomes.values() if value == "killed")
    print(f"mutants: {killed} killed of {len(outcomes)}")
    for status in ("survived", "build-error", "timeout", "stale"):
        count = sum(1 for value in outcomes.values() if value == status)
        if count:
            print(f"mutants: {count} {status}")


def main():
    parser = argparse.ArgumentParser()
    commands = parser.add_subparsers(dest="command", required=True)

    drawing = commands.add_parser("draw")
    drawing.add_argument("--units", type=str.split, required=True)
    drawing.add_argument("--count", type=int, required=True)
    drawing.add_argument("--seed", type=int, default=1)
    drawing.add_argument("--test", help="test that should catch the rows, unit:NAME or top:MODULE")
    drawing.set_defaults(handler=draw)

    running = commands.add_parser("run")
    running.add_argument("--units", type=str.split, required=True)
    running.add_argument("--seed", type=int, default=1)
    running.add_argument("--timeout", type=int, default=1800)
    running.add_argument("--jobs", type=int, default=2)
    running.add_argument("--error-pattern", required=True)
    running.set_defaults(handler=run)

    args = parser.parse_args()
    args.handler(args)


if __name__ == "__main__":
    main()
