import argparse
import re
from pathlib import Path

# The platform's RAM views start their M4 supply rails 0.048 um from the edge,
# beside the signal pins there, and the M4 blockage of fakeram7 at the edge.
# Wires into those pins then break the end-of-line keep-out of M4, which left
# thousands of violations that the router did not clear. The copies used for
# layout keep these shapes 0.1 um off both edges, as the blockage of the
# register files already is.
EDGE = 0.1


def trim(text):
    width = float(re.search(r"^\s*SIZE\s+([\d.]+)\s+BY", text, re.MULTILINE)[1])
    lines = []
    section = None
    layer = None
    for line in text.splitlines(keepends=True):
        words = line.split()
        if words[:1] == ["PIN"]:
            section = words[1]
        elif words[:1] == ["OBS"]:
            section = "OBS"
        if words[:1] == ["LAYER"]:
            layer = words[1]
        match = re.fullmatch(r"(\s*RECT\s+)([\d.]+)(\s+[\d.]+\s+)([\d.]+)(\s+[\d.]+\s*;\s*)", line)
        if match and layer == "M4" and section in ("VDD", "VSS", "OBS"):
            left, right = float(match[2]), float(match[4])
            if left < EDGE and right > width - EDGE:
                line = f"{match[1]}{EDGE:.3f}{match[3]}{width - EDGE:.3f}{match[5]}"
        lines.append(line)
    return "".join(lines)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("out", type=Path)
    parser.add_argument("lefs", type=Path, nargs="+")
    args = parser.parse_args()
    args.out.mkdir(parents=True, exist_ok=True)
    for lef in args.lefs:
        (args.out / lef.name).write_text(trim(lef.read_text()))


if __name__ == "__main__":
    main()
