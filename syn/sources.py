#!/usr/bin/env python3
"""Absolute source paths of a file list and the lists it includes with -F, one a line."""

import sys
from pathlib import Path


def sources(filelist, skip):
    for raw in filelist.read_text().splitlines():
        line = raw.split("#")[0].split("//")[0].strip()
        if not line:
            continue
        if line.startswith("-F "):
            yield from sources((filelist.parent / line[3:].strip()).resolve(), skip)
        elif line.startswith(("+", "-")):
            continue
        else:
            path = (filelist.parent / line).resolve()
            if not any(path.is_relative_to(folder) for folder in skip):
                yield path


if __name__ == "__main__":
    skip = [Path(folder).resolve() for folder in sys.argv[2:]]
    for path in sources(Path(sys.argv[1]).resolve(), skip):
        print(path)
