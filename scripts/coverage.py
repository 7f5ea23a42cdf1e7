#!/usr/bin/env python3
import argparse
import re
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

ROOT = Path(__file__).resolve().parents[1]
FIELD = re.compile("\x01([^\x02]*)\x02([^\x01']*)")
SHIPPED = re.compile(r"^rtl/.+\.v$")
PRAGMA = re.compile(r"verilator\s+coverage_off")
KINDS = ("line", "branch")


class Point:
    def __init__(self, fields):
        self.file = fields["f"]
        self.line = int(fields["l"])
        self.kind = fields["t"]
        self.comment = fields.get("o", "")
        self.span = fields.get("S") or fields["l"]
        self.key = (self.file, self.line, int(fields.get("n", 0)), self.kind, self.comment)
        self.count = 0
        self.excluded = None

    @property
    def unit(self):
        return self.file.split("/")[1]

    def extent(self):
        numbers = [int(number) for part in self.span.split(",") for number in part.split("-")]
        return min(numbers + [self.line]), max(numbers + [self.line])


def relative(path):
    path = Path(path)
    if path.is_absolute():
        try:
            path = path.relative_to(ROOT)
        except ValueError:
            pass
    return path.as_posix()


# one point per source location, hit if any instance in any run hit it
def read_points(path, problems):
    points = {}
    for number, text in enumerate(path.read_text(errors="replace").splitlines(), 1):
        if not text.startswith("C '"):
            continue
        key, _, count = text[3:].rpartition("' ")
        fields = dict(FIELD.findall(key))
        if not count.isdigit() or not all(fields.get(name) for name in "flt"):
            problems.append(f"{path}:{number}: unparsed coverage line")
            continue
        if fields.get("t") not in KINDS:
            continue
        fields["f"] = relative(fields["f"])
        if not SHIPPED.match(fields["f"]):
            continue
        point = Point(fields)
        point = points.setdefault(point.key, point)
        point.count += int(count)
    return points


def source_line(path, number):
    lines = (ROOT / path).read_text(errors="replace").splitlines()
    return lines[number - 1].strip() if 0 < number <= len(lines) else None


# path:line[:arm] | text on that line | reason
def read_exclusions(path, points, problems):
    listed = set()
    by_line = defaultdict(list)
    for point in points.values():
        by_line[(point.file, point.line)].append(point)
    for number, text in enumerate(Path(path).read_text().splitlines(), 1):
        text = text.strip()
        if not text or text.startswith("#"):
            continue
        where = f"{path}:{number}"
        parts = [part.strip() for part in text.split("|")]
        match = re.fullmatch(r"([^:\s]+):(\d+)(?::(\w+))?", parts[0])
        if len(parts) != 3 or not match or not parts[1] or not parts[2]:
            problems.append(f"{where}: expected 'path:line[:arm] | source text | reason'")
            continue
        file, line, arm = match.group(1), int(match.group(2)), match.group(3)
        actual = source_line(file, line) if (ROOT / file).is_file() else None
        if actual is None or parts[1] not in actual:
            problems.append(f"{where}: {file}:{line} no longer reads '{parts[1]}'")
            continue
        listed.add((file, line))
        if PRAGMA.search(parts[1]):
            continue
        selected = [point for point in by_line[(file, line)] if arm in (None, point.comment)]
        if not selected:
            problems.append(f"{where}: no coverage point on {parts[0]}")
        for point in selected:
            if point.count:
                problems.append(f"{where}: {parts[0]} is excluded but was reached")
            point.excluded = parts[2]
    return listed


def check_pragmas(listed, problems):
    for path in sorted((ROOT / "rtl").rglob("*.v")):
        file = relative(path)
        for number, text in enumerate(path.read_text(errors="replace").splitlines(), 1):
            if PRAGMA.search(text) and (file, number) not in listed:
                problems.append(f"{file}:{number}: coverage_off pragma without an exclusion entry")


# every shipped file must have been compiled in at least one run
def check_compiled(runs, problems):
    compiled = set()
    for run in runs:
        for list_file in (run / "files.f", run.parent / "files.f"):
            if list_file.is_file():
                compiled.update(relative(word) for word in list_file.read_text().split())
    for path in sorted((ROOT / "rtl").rglob("*.v")):
        if relative(path) not in compiled:
            problems.append(f"{relative(path)}: compiled in no coverage run")


def figure(points, kind):
    counted = [point for point in points if point.kind == kind and not point.excluded]
    hit = sum(1 for point in counted if point.count)
    percent = 100.0 * hit / len(counted) if counted else 100.0
    return hit, len(counted), percent


def write_uncovered(path, points):
    with open(path, "w") as out:
        for point in sorted(points, key=lambda point: point.key):
            if point.count or point.excluded:
                continue
            text = source_line(point.file, point.line) or ""
            out.write(f"{point.file}:{point.span}\t{point.kind} {point.comment}\t{text}\n")


# nearby uncovered points of one file form an area, largest first
def largest_areas(points, unit, count=3, gap=4):
    areas = []
    missed = [point for point in points if point.unit == unit and not point.count and not point.excluded]
    for point in sorted(missed, key=lambda point: (point.file, point.extent())):
        first, last = point.extent()
        area = areas[-1] if areas else None
        if area and area["file"] == point.file and first <= area["last"] + gap:
            area["last"] = max(area["last"], last)
            area["points"] += 1
        else:
            areas.append({"file": point.file, "first": first, "last": last, "points": 1})
    areas.sort(key=lambda area: (-area["points"], area["first"] - area["last"], area["file"], area["first"]))
    return areas[:count]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--minimum", type=float, default=90.0, help="percent, for line and branch")
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--output", required=True, help="folder for the merged data and the reports")
    parser.add_argument("runs", nargs="+")
    args = parser.parse_args()

    output = Path(args.output)
    output.mkdir(parents=True, exist_ok=True)
    runs = [Path(run) for run in args.runs]
    problems = []

    inputs = []
    for run in runs:
        data = run / "coverage.dat"
        if data.is_file() and data.stat().st_size > 0:
            inputs.append(str(data))
        else:
            problems.append(f"{run}: no coverage file")

    merged = output / "merged.dat"
    merged.unlink(missing_ok=True)
    if inputs:
        result = subprocess.run(["verilator_coverage", "--write", str(merged)] + inputs,
                                capture_output=True, text=True)
        if result.returncode != 0 or not merged.is_file():
            problems.append(f"verilator_coverage --write failed: {result.stderr.strip()}")
    points = read_points(merged, problems) if merged.is_file() else {}
    if not points:
        problems.append("no coverage points in the shipped RTL")

    listed = read_exclusions(args.exclusions, points, problems)
    check_pragmas(listed, problems)
    check_compiled(runs, problems)
    write_uncovered(output / "uncovered.txt", points.values())

    units = sorted({point.unit for point in points.values()})
    print(f"{'unit':<8}{'line':>22}{'branch':>22}")
    rows = [(unit, [point for point in points.values() if point.unit == unit]) for unit in units]
    rows.append(("total", list(points.values())))
    for name, selected in rows:
        cells = []
        for kind in KINDS:
            hit, total, percent = figure(selected, kind)
            cells.append(f"{percent:6.1f}% {hit:6d}/{total:<6d}")
        print(f"{name:<8}{cells[0]:>22}{cells[1]:>22}")
    excluded = sum(1 for point in points.values() if point.excluded)
    print(f"excluded points: {excluded}, uncovered points listed in {output / 'uncovered.txt'}")

    for unit in units:
        areas = largest_areas(points.values(), unit)
        if areas:
            print(f"uncovered in {unit}: " + ", ".join(
                f"{Path(area['file']).name}:{area['first']}-{area['last']} ({area['points']})" for area in areas))

    failed = bool(problems)
    for problem in problems:
        print(f"FAIL {problem}")
    for kind in KINDS:
        percent = figure(points.values(), kind)[2]
        if percent < args.minimum:
            print(f"FAIL {kind} coverage {percent:.2f}% is under {args.minimum:g}%")
            failed = True
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
