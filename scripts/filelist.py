#!/usr/bin/env python3
import sys
from pathlib import Path


def expand(path, seen, lines):
    if not Path(path).is_file():
        sys.exit(f"missing file: {path}")
    for raw in Path(path).read_text().split("\n"):
        words = raw.split("//")[0].split()
        while words:
            word = words.pop(0)
            if word in ("-f", "-F"):
                expand(words.pop(0), seen, lines)
            elif word not in seen:
                seen.add(word)
                lines.append(word)


# flatten file lists and sources into one list, each entry once
def main():
    output, inputs = sys.argv[1], sys.argv[2:]
    seen, lines = set(), []
    for item in inputs:
        if item.endswith(".f"):
            expand(item, seen, lines)
        elif item not in seen:
            seen.add(item)
            lines.append(item)
    Path(output).write_text("".join(f"{line}\n" for line in lines))


if __name__ == "__main__":
    main()
