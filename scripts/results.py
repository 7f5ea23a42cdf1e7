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
        if case.find("failure") is not None or case.find("error") is not None:
            run.tests[name] = "fail"
        elif case.find("skipped") is not None:
            run.tests[name] = "skip"
        else:
            run.tests[name] = "pass"
    if not run.tests:
        run.problems.append("no test ran")


# the simulator leaves a failed assertion out of results.xml, so each error
# line of the log fails the cocotb test that was running when it was printed
def read_log(run, error_pattern):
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
            elif current not in charged:
                charged.add(current)
                if run.tests.get(current) != "fail":
                    run.tests[current] = "fail"
                    print(f"{run.folder}: {current}: {line.strip()}")


def read_status(run):
    path = run.folder / "sim.rc"
    if not path.is_file():
        if (run.folder / "results.xml").is_file():
            run.problems.append("no exit status recorded")
        return
    status = path.read_text().strip()
    if status == "124":
        run.problems.append("wall-clock time-out")
    elif status != "0" and run.failed == 0:
        run.problems.append(f"simulator exited with status {status}")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--error-pattern", help="regular expression of simulator error lines")
    parser.add_argument("--total", action="store_true", help="print the summed closing line")
    parser.add_argument("folders", nargs="+")
    args = parser.parse_args()

    runs = []
    for folder in args.folders:
        run = Run(folder)
        read_results(run)
        read_log(run, args.error_pattern)
        read_status(run)
        runs.append(run)

    for run in runs:
        for name, state in sorted(run.tests.items()):
            if state == "fail":
                print(f"FAIL {run.folder}: {name}")
        for problem in run.problems:
            print(f"FAIL {run.folder}: {problem}")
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
    return 1 if failed or passed == 0 else 0


if __name__ == "__main__":
    sys.exit(main())
