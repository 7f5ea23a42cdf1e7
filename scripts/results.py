#!/usr/bin/env python3
import argparse
import re
import sys
import xml.etree.ElementTree as ET
from pathlib import Path

RUNNING = re.compile(r"running (\S+) \(\d+/\d+\)")


class Run:
    def __init__(self, folder):
        self.folder = Path(folder)
        self.tests = {}
        # every failure message of a failed test: its results entry, then
        # each simulator error line charged to it
        self.messages = {}
        self.problems = []

    @property
    def passed(self):
        return sum(1 for state in self.tests.values() if state == "pass")

    @property
    def failed(self):
        return sum(1 for state in self.tests.values() if state == "fail") + len(self.problems)

    @property
    def skipped(self):
        return sum(1 for state in self.tests.values() if state == "skip")


def read_results(run):
    path = run.folder / "results.xml"
    if not path.is_file():
        run.problems.append("no results file (build error or simulator crash)")
        return
    try:
        root = ET.parse(path).getroot()
    except ET.ParseError as error:
        run.problems.append(f"unreadable results file: {error}")
        return
    for case in root.iter("testcase"):
        name = f"{case.get('classname', '')}.{case.get('name', '')}".lstrip(".")
        failures = case.findall("failure") + case.findall("error")
        if failures:
            run.tests[name] = "fail"
            run.messages[name] = [failure.get("message") or (failure.text or "").strip() for failure in failures]
        elif case.find("skipped") is not None:
            run.tests[name] = "skip"
        else:
            run.tests[name] = "pass"
    if not run.tests:
        run.problems.append("no test ran")


# the simulator leaves a failed assertion out of results.xml, so each error
# line of the log fails the cocotb test that was running when it was printed
def read_log(run, error_pattern, quiet=False):
    path = run.folder / "sim.log"
    if error_pattern is None or not path.is_file():
        return
    error = re.compile(error_pattern)
    current = None
    charged = set()
    with open(path, errors="replace") as log:
        for line in log:
            match = RUNNING.search(line)
            if match:
                current = match.group(1)
                continue
            if not error.search(line):
                continue
            if current is None:
                if not charged:
                    run.problems.append(f"simulator error before the first test: {line.strip()}")
                    charged.add(None)
                continue
            run.messages.setdefault(current, []).append(line.strip())
            if current not in charged:
                charged.add(current)
                if run.tests.get(current) != "fail":
                    run.tests[current] = "fail"
                    if not quiet:
                        print(f"{run.folder}: {current}: {line.strip()}")


def read_status(run):
    path = run.folder / "sim.rc"
    if not path.is_file():
        if (run.folder / "results.xml").is_file():
            run.problems.append("no exit status recorded")
        return
    status = path.read_text().strip()
    if status == "124":
        # the time-out is why the results file is missing, and counts once
        run.problems = [problem for problem in run.problems if not problem.startswith("no results file")]
        run.problems.append("wall-clock time-out")
    elif status != "0" and run.failed == 0:
        run.problems.append(f"simulator exited with status {status}")


KNOWN = re.compile(r'(\S+)\s+(\S+)\s+"([^"]+)"\s+(\S.*)')


# A known failure is '<run folder name> <test name> "<check>" <reason>', where
# the check is a regular expression. It still counts as failed, but it does
# not fail the target if every failure message of the test matches the check.
def read_known(path):
    known = {}
    if path is None:
        return known
    for number, line in enumerate(Path(path).read_text().splitlines(), 1):
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        match = KNOWN.fullmatch(line)
        if not match:
            sys.exit(f'{path}:{number}: a known failure needs a run, a test, a "check" and a reason')
        run, test, check, reason = match.groups()
        try:
            known[(run, test)] = (re.compile(check), reason)
        except re.error as error:
            sys.exit(f"{path}:{number}: check {check!r}: {error}")
    return known


# the failure messages of a test that its check does not account for
def unlisted(messages, check):
    if not messages:
        return ["no failure message"]
    return [message for message in messages if not check.search(message)]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--error-pattern", help="regular expression of simulator error lines")
    parser.add_argument("--total", action="store_true", help="print the summed closing line")
    parser.add_argument("--known", help="file of known failures, each with its reason")
    parser.add_argument("folders", nargs="+")
    args = parser.parse_args()
    known = read_known(args.known)
    unexpected = 0

    runs = []
    for folder in args.folders:
        run = Run(folder)
        read_results(run)
        read_log(run, args.error_pattern)
        read_status(run)
        runs.append(run)

    for run in runs:
        for name, state in sorted(run.tests.items()):
            check, reason = known.get((run.folder.name, name), (None, None))
            others = unlisted(run.messages.get(name, []), check) if state == "fail" and check else None
            if state == "fail" and check and not others:
                print(f"KNOWN FAIL {run.folder}: {name}: {reason}")
            elif state == "fail":
                print(f"FAIL {run.folder}: {name}")
                if others:
                    print(f"  listed as a known failure, but it also fails on: {others[0]}")
                unexpected += 1
            elif reason:
                print(f"listed as a known failure but passed: {run.folder}: {name}")
        for problem in run.problems:
            print(f"FAIL {run.folder}: {problem}")
            unexpected += 1
        if run.problems and (run.folder / "sim.log").is_file():
            tail = (run.folder / "sim.log").read_text(errors="replace").splitlines()[-10:]
            print("\n".join(f"  | {line}" for line in tail))
        line = f"{run.folder}  pass {run.passed}  fail {run.failed}"
        if run.skipped:
            line += f"  skip {run.skipped}"
        print(line)

    passed = sum(run.passed for run in runs)
    failed = sum(run.failed for run in runs)
    skipped = sum(run.skipped for run in runs)
    if args.total:
        closing = f"{passed} passed, {failed} failed"
        if skipped:
            closing += f", {skipped} skipped"
        print(closing)
    return 1 if unexpected or passed == 0 else 0


if __name__ == "__main__":
    sys.exit(main())
