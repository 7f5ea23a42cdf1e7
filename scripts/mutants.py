#!/usr/bin/env python3
import argparse
import concurrent.futures
import csv
import random
import re
import shutil
import os
import signal
import subprocess
import sys
import time
from pathlib import Path

import results

TABLE = Path("dv/mutants/mutants.tsv")
FIELDS = ["id", "unit", "file", "line", "old", "new", "test", "status", "reason"]
# what a unit or top-level run needs, and nothing of the build folders
COPIED = ["Makefile", "tools", "scripts", "rtl", "dv"]

# a row may be waived as equivalent without a proof, with its reason, at most
# this often; a row proved equivalent is marked proved and is not counted
MAX_WAIVED = 2

# the wall-clock limit of a mutant run, from the time of its unchanged run;
# a cycle watchdog that fires is a kill, this limit is only a guard
TIMEOUT_FACTOR = 10
TIMEOUT_FLOOR = 300

# a line is control logic when it tests a condition or drives a control signal
CONTROL_NAME = r"\w*_(valid|ready|en|we|re|sel|state|next|stall|last|hit|done|go|kill|flush|pop|push|full|empty|grant|req|ack|busy|fire|take)(_s\d)?\b"
CONTROL = re.compile(
    r"^\s*((end\s+)?else\s+)?if\s*\(|^\s*case[zx]?\s*\(|^\s*(assign\s+)?" + CONTROL_NAME + r"(\s*\[[^]]*\])?\s*<?=[^=]"
)

# declarations, and the reset condition, whose negation every test kills at once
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
        rows = list(csv.DictReader(handle, delimiter="\t", quoting=csv.QUOTE_NONE, escapechar="\\", restval=""))
    for row in rows:
        row["reason"] = row.get("reason") or ""
    return rows


def write_table(rows):
    TABLE.parent.mkdir(parents=True, exist_ok=True)
    with open(TABLE, "w", newline="") as handle:
        writer = csv.DictWriter(handle, FIELDS, delimiter="\t", quoting=csv.QUOTE_NONE, escapechar="\\", lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)


def shuffle(items, count, seed, salt, work):
    # shuf draws, so that a row can be drawn again by hand with the same source
    source = Path(work) / f"random-{seed}-{salt}.bin"
    source.parent.mkdir(parents=True, exist_ok=True)
    source.write_bytes(random.Random(f"{seed}-{salt}").randbytes(1 << 16))
    text = "".join(f"{item}\n" for item in items)
    picked = subprocess.run(
        ["shuf", "-n", str(count), f"--random-source={source}"], input=text, capture_output=True, text=True, check=True
    ).stdout.split("\n")
    return [line for line in picked if line]


def draw(args):
    rows = read_table()
    for row in rows:
        track(row)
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
    picks = shuffle(control, half, args.seed, f"control-{number}", args.work)
    picks += shuffle(data, args.count - len(picks), args.seed, f"data-{number}", args.work)
    if len(picks) < args.count:
        print(f"only {len(picks)} lines left to draw from", file=sys.stderr)
    for pick in picks:
        unit, name, index = pick.split("\t")
        text = Path(name).read_text().split("\n")[int(index) - 1]
        choices = mutations(text)
        operator = shuffle([str(position) for position in range(len(choices))], 1, args.seed, f"op-{number}", args.work)[0]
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
                "reason": "",
            }
        )
        print(f"M{number:03d} {name}:{index} [{choices[int(operator)][0]}] {new.strip()}")
        number += 1
    write_table(rows)


def copy_tree(folder):
    if folder.exists():
        shutil.rmtree(folder)
    folder.mkdir(parents=True)
    ignore = shutil.ignore_patterns("__pycache__", "*.pyc")
    for name in COPIED:
        source = Path(name)
        if source.is_dir():
            shutil.copytree(source, folder / name, ignore=ignore, symlinks=False)
        elif source.is_file():
            shutil.copy2(source, folder / name)
    (folder / ".venv").symlink_to(Path(".venv").resolve())


# unit:NAME or top:MODULE, optionally narrowed to one cocotb test by :TEST
def split_test(test):
    kind, name, *narrow = test.split(":")
    return kind, name, narrow[0] if narrow else None


def run_folder(folder, test):
    kind, name, _ = split_test(test)
    return folder / "build" / kind / name


# The copy gets a make of its own: variables of an outer make (BUILD, JOBS)
# would otherwise reach it through MAKEFLAGS.
def run_test(folder, test, args, timeout):
    kind, name, narrow = split_test(test)
    target = {"unit": f"run-unit-{name}", "top": f"run-top-{name}"}[kind]
    command = ["make", "--no-print-directory", "-C", str(folder), target, "BUILD=build",
               f"SEED={args.seed}", f"RUN_TIMEOUT={timeout}"]
    environment = {key: value for key, value in os.environ.items() if key not in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL")}
    environment.pop("COCOTB_TEST_FILTER", None)
    if narrow:
        environment["COCOTB_TEST_FILTER"] = rf"\.{narrow}$"
    with open(folder / "make.log", "w") as log:
        subprocess.run(command, stdout=log, stderr=subprocess.STDOUT, stdin=subprocess.DEVNULL, env=environment)
    return judge(run_folder(folder, test), args.error_pattern, results.read_known(args.known))


# cocotb's line for a finished test, which is all that is left of the tests
# that ended before a run was stopped
VERDICT = re.compile(r"cocotb\.regression\s+(\S+) (passed|failed)\s*$")


# Only a failed test kills: an assertion, a checker or the testbench's cycle
# watchdog. A listed known failure kills only if it also fails on a check
# its listing does not name. A run that timed out, never started a test or
# ended without a verdict on any test is no kill.
def judge(run, error_pattern, known):
    outcome = results.Run(run)
    if (run / "results.xml").is_file():
        results.read_results(outcome)
    elif (run / "sim.log").is_file():
        for line in (run / "sim.log").read_text(errors="replace").splitlines():
            match = VERDICT.search(line)
            if match:
                outcome.tests[match.group(1)] = "fail" if match.group(2) == "failed" else "pass"
    results.read_log(outcome, error_pattern, quiet=True)
    for name, state in outcome.tests.items():
        check, _ = known.get((run.name, name), (None, None))
        if state == "fail" and (check is None or results.unlisted(outcome.messages.get(name, []), check)):
            return "killed"
    status = run / "sim.rc"
    if status.is_file() and status.read_text().strip() == "124":
        return "timeout"
    if not outcome.tests:
        return "build-error"
    return "survived"


def locate(row, root=Path(".")):
    path = root / row["file"]
    if not path.is_file():
        return None, f"{row['file']} no longer exists"
    lines = path.read_text().split("\n")
    found = [index for index, text in enumerate(lines) if text.strip() == row["old"]]
    if not found:
        return None, f"the old text is no longer in {row['file']}"

    # The old text can occur more than once in its file. The row takes the
    # occurrence nearest its recorded line, and the earlier one of two at the
    # same distance, so a row that has not moved keeps its own line.
    recorded = int(row["line"]) - 1
    return min(found, key=lambda index: (abs(index - recorded), index)), ""


# A row follows its old text on every run, rows marked gone included. It is
# gone only while the text is missing from its file, and a row that comes back
# is new until its next run.
def track(row):
    index, why = locate(row)
    if index is None:
        moved = row["status"] != "gone" or row["reason"] != why
        row["status"], row["reason"] = "gone", why
        return moved
    line = str(index + 1)
    moved = line != row["line"] or row["status"] == "gone"
    row["line"] = line
    if row["status"] == "gone":
        row["status"], row["reason"] = "new", ""
    return moved


def check(args):
    rows = read_table()
    for row in rows:
        before = (row["line"], row["status"])
        if track(row):
            if row["status"] == "gone":
                print(f"{row['id']} {row['file']} gone: {row['reason']}")
            elif before[1] == "gone":
                print(f"{row['id']} {row['file']}:{row['line']} back, status new")
            else:
                print(f"{row['id']} {row['file']}: line {before[0]} now {row['line']}")
    write_table(rows)
    return 0


# The line is looked up again in the copy, because the product files can
# change between the check of the table and the copy.
def apply(folder, row):
    index, why = locate(row, folder)
    if index is None:
        return why
    path = folder / row["file"]
    lines = path.read_text().split("\n")
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"]
    path.write_text("\n".join(lines))
    row["line"] = str(index + 1)
    return ""


def run_row(row, args, timeout):
    folder = Path(args.work) / row["id"]
    copy_tree(folder)
    why = apply(folder, row)
    if why:
        row["reason"] = why
        return "gone", 0.0
    start = time.monotonic()
    outcome = run_test(folder, row["test"], args, timeout)
    return outcome, time.monotonic() - start


def run(args):
    rows = read_table()
    chosen = [row for row in rows
              if (not args.units or row["unit"] in args.units) and (not args.ids or row["id"] in args.ids)]
    if not chosen:
        sys.exit(f"no rows for units {' '.join(args.units or [])} and ids {' '.join(args.ids or [])} in {TABLE}")
    waived = [row for row in rows if row["status"] == "equivalent"]
    if len(waived) > MAX_WAIVED or any(not row["reason"] for row in waived):
        sys.exit(f"at most {MAX_WAIVED} rows may be waived as equivalent, each with its reason")

    outcomes = {}
    runnable = []
    provable = []
    for row in chosen:
        track(row)
        if row["status"] == "gone":
            outcomes[row["id"]] = "gone"
        elif row["status"] == "equivalent":
            outcomes[row["id"]] = "equivalent"
        elif row["status"] in ("proved", "not-proved"):
            provable.append(row)
        else:
            runnable.append(row)

    # a proved row is proved again on every run, because any change to its
    # module can break the equivalence without touching its line
    for row in provable:
        proved, seconds = prove_row(row, args)
        outcomes[row["id"]] = "proved" if proved else "not-proved"
        print(f"{row['id']} proof {'passed' if proved else 'failed'}, {seconds:.0f} s", flush=True)

    # the unchanged tree must pass every test that a row names, and sets its time limit
    def baseline(test):
        folder = Path(args.work) / ("baseline-" + test.replace(":", "-"))
        copy_tree(folder)
        start = time.monotonic()
        return run_test(folder, test, args, args.timeout), time.monotonic() - start

    limits = {}
    failing = []
    with concurrent.futures.ThreadPoolExecutor(args.jobs) as pool:
        tests = sorted({row["test"] for row in runnable})
        for test, (outcome, seconds) in zip(tests, pool.map(baseline, tests)):
            limits[test] = min(args.timeout, max(TIMEOUT_FLOOR, int(TIMEOUT_FACTOR * seconds)))
            print(f"baseline {test}: {'pass' if outcome == 'survived' else outcome}, {seconds:.0f} s", flush=True)
            if outcome != "survived":
                failing.append(test)
    if failing:
        sys.exit(f"baseline fails for {' '.join(failing)}, no mutant was run")

    # the longest tests first, so that the last to finish are short ones
    runnable.sort(key=lambda row: -limits[row["test"]])
    with concurrent.futures.ThreadPoolExecutor(args.jobs) as pool:
        futures = [(row, pool.submit(run_row, row, args, limits[row["test"]])) for row in runnable]
        for row, future in futures:
            outcome, seconds = future.result()
            outcomes[row["id"]] = outcome
            print(f"{row['id']} {row['test']} {outcome}, {seconds:.0f} s", flush=True)

    for row in rows:
        if row["id"] in outcomes:
            row["status"] = outcomes[row["id"]]
            if row["status"] == "gone":
                print(f"{row['id']} {row['file']}:{row['line']} gone: {row['reason']}")
            elif row["status"] == "equivalent":
                print(f"{row['id']} {row['file']}:{row['line']} waived as equivalent: {row['reason']}")
            elif row["status"] == "proved":
                print(f"{row['id']} {row['file']}:{row['line']} proved equivalent: {row['reason']}")
            elif row["status"] != "killed":
                print(f"{row['id']} {row['file']}:{row['line']} {row['status']}: {row['new']}")

    # the table may have been edited during the runs: only the rows run here are written
    done = {row["id"]: row for row in rows if row["id"] in outcomes}
    current = read_table()
    for index, row in enumerate(current):
        if row["id"] in done and row["old"] == done[row["id"]]["old"] and row["file"] == done[row["id"]]["file"]:
            current[index] = done[row["id"]]
    write_table(current)

    counts = {status: sum(1 for value in outcomes.values() if value == status)
              for status in ("killed", "proved", "survived", "build-error", "timeout", "not-proved", "gone",
                             "equivalent")}
    print("mutants: " + ", ".join(f"{count} {status}" for status, count in counts.items() if count)
          + f" of {len(outcomes)}")
    # a gone row is reported and fails nothing
    unkilled = counts["survived"] + counts["build-error"] + counts["timeout"] + counts["not-proved"]
    return 1 if unkilled else 0


# A row is proved with eqy: dv/mutants/<id>.eqy reads the product files
# under {gold} and the same files of a mutated copy under {gate}. Only an
# exit status of 0 is a proof; a time-out or an undecided partition is not.
def prove_row(row, args):
    template = TABLE.parent / f"{row['id']}.eqy"
    if not template.is_file():
        print(f"{row['id']}: no proof, {template} is missing")
        return False, 0.0
    folder = Path(args.work) / f"{row['id']}-eqy"
    copy_tree(folder / "tree")
    why = apply(folder / "tree", row)
    if why:
        print(f"{row['id']}: no proof, {why}")
        return False, 0.0
    config = folder / f"{row['id']}.eqy"
    config.write_text(template.read_text().format(gold=Path(".").resolve(), gate=(folder / "tree").resolve()))
    start = time.monotonic()
    command = ["eqy", "-f", "-j", str(args.jobs), "-d", str((folder / "run").resolve()), config.name]
    # eqy runs its solvers through make, so a proof out of time is stopped as a group
    with open(folder / "eqy.log", "w") as log:
        process = subprocess.Popen(command, cwd=folder, stdout=log, stderr=subprocess.STDOUT,
                                   stdin=subprocess.DEVNULL, start_new_session=True)
        try:
            status = process.wait(timeout=args.proof_timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGTERM)
            process.wait()
            log.write(f"stopped after {args.proof_timeout} s\n")
            status = None
    return status == 0, time.monotonic() - start


def prove(args):
    rows = {row["id"]: row for row in read_table()}
    if args.ids:
        chosen = [rows[name] for name in args.ids]
    else:
        chosen = [row for row in rows.values() if row["status"] in ("proved", "not-proved")]
    failed = []
    for row in chosen:
        proved, seconds = prove_row(row, args)
        print(f"{row['id']}: {'equivalent' if proved else 'not proved'}, {seconds:.0f} s, "
              f"log in {Path(args.work) / (row['id'] + '-eqy') / 'eqy.log'}", flush=True)
        if not proved:
            failed.append(row["id"])
    return 1 if failed else 0


def main():
    parser = argparse.ArgumentParser()
    commands = parser.add_subparsers(dest="command", required=True)

    drawing = commands.add_parser("draw")
    drawing.add_argument("--units", type=str.split, required=True)
    drawing.add_argument("--count", type=int, required=True)
    drawing.add_argument("--seed", type=int, default=1)
    drawing.add_argument("--test", help="test that should catch the rows, unit:NAME or top:MODULE")
    drawing.add_argument("--work", default="build/mutants", help="folder for the random sources")
    drawing.set_defaults(handler=draw)

    running = commands.add_parser("run")
    running.add_argument("--units", type=str.split, default=[], help="rows of these units")
    running.add_argument("--ids", type=str.split, default=[], help="rows with these ids, within --units if given")
    running.add_argument("--seed", type=int, default=1)
    running.add_argument("--timeout", type=int, default=1800)
    running.add_argument("--jobs", type=int, default=2)
    running.add_argument("--error-pattern", required=True)
    running.add_argument("--known", help="file of known failures, which kill only on a check they do not name")
    running.add_argument("--work", default="build/mutants", help="folder for the copies of the tree")
    running.add_argument("--proof-timeout", type=int, default=1800)
    running.set_defaults(handler=run)

    checking = commands.add_parser("check", help="move every row to the current line of its old text")
    checking.set_defaults(handler=check)

    proving = commands.add_parser("prove")
    proving.add_argument("ids", nargs="*", help="rows to prove, by default every row marked proved")
    proving.add_argument("--jobs", type=int, default=2)
    proving.add_argument("--work", default="build/mutants", help="folder for the copies and the proofs")
    proving.add_argument("--proof-timeout", type=int, default=1800)
    proving.set_defaults(handler=prove)

    args = parser.parse_args()
    return args.handler(args)


if __name__ == "__main__":
    sys.exit(main())
