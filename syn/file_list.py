#!/usr/bin/env python3
"""Print the source files of a Verilator-style file list, expanding -F lists in order."""

import sys
from pathlib import Path


def expand(path, seen):
    for line in path.read_text().split("\n"):
        line = line.strip()
        if not line:
            continue
        if line.startswith("-F "):
            expand((path.parent / line[3:].strip()).resolve(), seen)
        elif not line.startswith("-"):
            source = (path.parent / line).resolve()
            if source not in seen:
                seen.add(source)
                print(source)


if __name__ == "__main__":
    expand(Path(sys.argv[1]).resolve(), set())
