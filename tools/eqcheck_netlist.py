#!/usr/bin/env python3
import argparse
import fnmatch
import gzip
import re
import sys
from collections import Counter
from pathlib import Path

KEYWORDS = {
    "module", "endmodule", "input", "output", "inout", "wire", "reg", "tri",
    "supply0", "supply1", "assign", "parameter", "localparam", "defparam",
}


def read_text(path):
    opener = gzip.open if str(path).endswith(".gz") else open
    with opener(path, "rt") as handle:
        return handle.read()


def library_cells(paths):
    cells = set()
    for path in paths:
        cells.update(re.findall(r'\bcell\s*\(\s*"?([A-Za-z0-9_]+)"?\s*\)', read_text(path)))
    return cells


# statements of a netlist, split at semicolons and after endmodule; escaped
# names run to the next blank and may hold any character
TOKEN = re.compile(r"\\\S+|//[^\n]*|/\*.*?\*/|;|(?<![\w$])endmodule(?![\w$])", re.S)


def statements(text):
    start = 0
    for match in TOKEN.finditer(text):
        token = match.group(0)
        if token == ";" or token == "endmodule":
            yield text[start:match.end()]
            start = match.end()
    yield text[start:]


def strip_comments(text):
    text = re.sub(r"/\*.*?\*/", " ", text, flags=re.S)
    return re.sub(r"//[^\n]*", " ", text)


def first_word(statement):
    match = re.match(r"\s*(\\\S+|[A-Za-z_][A-Za-z0-9_$]*)", strip_comments(statement))
    return match.group(1) if match else ""


# pins of an instance that carry a net: .A(net) with something inside
def connected_pins(statement):
    body = strip_comments(statement)
    return [pin for pin, net in re.findall(r"\.\s*(\\\S+|\w+)\s*\(([^()]*)\)", body) if net.strip()]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--lib", action="append", default=[])
    parser.add_argument("--physical", action="append", default=[],
                        help="name pattern of cells without logic (fill, tap, decap)")
    parser.add_argument("--output", required=True)
    parser.add_argument("netlist")
    args = parser.parse_args()

    cells = library_cells(args.lib)
    kept = []
    instances = Counter()
    removed = Counter()
    unknown = Counter()
    for statement in statements(read_text(args.netlist)):
        word = first_word(statement)
        if not word or word in KEYWORDS:
            kept.append(statement)
            continue
        physical = any(fnmatch.fnmatchcase(word, pattern) for pattern in args.physical)
        if physical and word not in cells:
            pins = connected_pins(statement)
            if pins:
                sys.exit(f"{args.netlist}: {word} is taken for a cell without logic, "
                         f"but pins {', '.join(pins)} are connected")
            removed[word] += 1
            continue
        if word not in cells:
            unknown[word] += 1
        instances[word] += 1
        kept.append(statement)

    Path(args.output).write_text("".join(kept))
    print(f"{sum(instances.values())} cells, {sum(removed.values())} fill, tap and decap cells removed")
    for word, count in sorted(removed.items()):
        print(f"  removed {count} {word}")
    for word, count in sorted(unknown.items()):
        print(f"  not in the libraries: {count} {word} (a module or an unknown cell)")


if __name__ == "__main__":
    main()
