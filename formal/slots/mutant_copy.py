#!/usr/bin/env python3
"""Write a copy of the module that a row of the mutant table changes, with the row's fault applied
as the mutant run applies it and the module renamed <module>_<id>, or the name given after the
output file, so that it can stand beside the product module in one proof."""

import re
import sys
from pathlib import Path

# run.py of the mutant flow, copied beside this script by the proof
from run import locate, read_tsv, unplaced


def main():
    if len(sys.argv) not in (5, 6):
        sys.exit("usage: mutant_copy.py TABLE ID RTL OUT [MODULE]")
    table, ident, rtl, out = sys.argv[1:5]
    rows = [row for row in read_tsv(Path(table)) if row["id"] == ident]
    if len(rows) != 1 or rows[0].get("status"):
        sys.exit(f"mutant_copy.py: {ident} is not a live row of {table}")
    row = rows[0]

    source = Path(rtl) / Path(row["file"]).relative_to("rtl")
    lines = source.read_text().splitlines(keepends=True)
    index = locate(lines, row)
    if index is None:
        sys.exit(f"mutant_copy.py: {ident}: {unplaced(lines, row)[1]}")
    line = lines[index]
    lines[index] = line[:len(line) - len(line.lstrip())] + row["new"] + "\n"

    module = source.stem
    name = sys.argv[5] if len(sys.argv) == 6 else f"{module}_{ident}"
    text, count = re.subn(rf"^module {module}\b", f"module {name}", "".join(lines),
                          flags=re.M)
    if count != 1:
        sys.exit(f"mutant_copy.py: no single module {module} in {source}")
    Path(out).write_text(text)


if __name__ == "__main__":
    main()
