#!/usr/bin/env python3
"""Draw one-line RTL faults into dv/mutants/mutants.tsv."""

import argparse
import csv
import hashlib
import re
import subprocess
import sys
import tempfile
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
UNITS = ["tcd", "lrx", "bxa", "tpg", "tet", "srp", "clu", "met", "cal", "ttx", "l1b", "rin", "evb", "csr", "ldq"]
COLUMNS = ["id", "unit", "file", "line", "class", "old", "new", "test", "status"]
NOTE = "# deliberate test bugs, each applied by dv/mutants/run.py to a copy of the tree\n"

# faults in order of preference, the first that matches is applied once
FAULTS = [
    (r"(?<![=!<>])==(?!=)", "!="),
    (r"(?<![!=])!=(?!=)", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r" \+ ", " - "),
    (r" - ", " + "),
    (r"(?<![>])>=", ">"),
    (r" > ", " >= "),
    (r" < ", " <= "),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r"!(?!=)", ""),
    (r"~", ""),
    (r" & ", " | "),
    (r" \| ", " & "),
]
FAULTS = [(re.compile(pattern), replacement) for pattern, replacement in FAULTS]

DECLARATION = re.compile(
    r"^(logic|wire|reg|bit|byte|int|integer|genvar|localparam|parameter|typedef|enum|struct"
    r"|input|output|inout|import|package|endpackage|module|endmodule|function|endfunction"
    r"|task|endtask|interface|endinterface|modport)\b"
    r"|^[\w:]+_t\b"
)
SKIPPED = re.compile(r"^(`|\.|#\()|\bgenvar\b|^(end|begin|else|end\s+else)(\s+begin)?\s*$")
RESET_TEST = re.compile(r"^if\s*\(\s*!\s*rst_n\s*\)\s*(begin)?$")
HUNK = re.compile(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", re.MULTILINE)
CONTROL_WORDS = {"state", "phase", "valid", "ready", "enable", "en", "push", "pop", "count", "cnt",
                 "ptr", "pointer", "head", "tail", "wrap", "flag", "flags", "full", "empty",
                 "busy", "stall", "pending", "active", "done", "start", "running", "strobe",
                 "lock", "locked", "synced", "resync", "req", "request", "grant", "ack"}


def code_lines(path):
    """Yield (number, code) with comments removed."""
    in_comment = False
    for number, line in enumerate(path.read_text().splitlines(), 1):
        code = ""
        rest = line
        while rest:
            if in_comment:
                end = rest.find("*/")
                if end < 0:
                    rest = ""
                else:
                    rest = rest[end + 2:]
                    in_comment = False
            else:
                start = rest.find("/*")
                line_comment = rest.find("//")
                if line_comment >= 0 and (start < 0 or line_comment < start):
                    code += rest[:line_comment]
                    rest = ""
                elif start >= 0:
                    code += rest[:start]
                    rest = rest[start + 2:]
                    in_comment = True
                else:
                    code += rest
                    rest = ""
        yield number, code.strip()


def changed_lines(path, revision):
    """Lines of the working-tree file added or changed since revision."""
    diff = subprocess.run(["git", "diff", "-U0", revision, "--", str(path)], cwd=ROOT,
                          capture_output=True, text=True, check=True).stdout
    found = set()
    for match in HUNK.finditer(diff):
        start = int(match[1])
        found.update(range(start, start + int(match[2] or 1)))
    return found


def fault(code):
    for pattern, replacement in FAULTS:
        if pattern.search(code):
            return pattern.sub(replacement, code, count=1)
    return None


def classify(code):
    words = {part.lower() for name in re.findall(r"[A-Za-z_]\w*", code) for part in name.split("_")}
    return "control" if words & CONTROL_WORDS else "data"


def eligible(unit, since=None):
    """Candidate rows of one unit, keyed by class, only changed lines if since is given."""
    found = {"control": [], "data": []}
    for path in sorted((ROOT / "rtl" / unit).glob("*.sv")):
        changed = changed_lines(path, since) if since else None
        in_declaration = False
        for number, code in code_lines(path):
            if not code:
                continue
            if in_declaration or DECLARATION.search(code):
                in_declaration = not code.endswith(";")
                continue
            if SKIPPED.search(code) or RESET_TEST.search(code):
                continue
            if changed is not None and number not in changed:
                continue
            new = fault(code)
            if new is None:
                continue
            found[classify(code)].append(dict(
                unit=unit, file=str(path.relative_to(ROOT)), line=str(number), old=code, new=new,
                test=f"{unit}_*", status=""))
    return found


def shares(total, weights):
    """Split total in proportion to weights, by largest remainder."""
    whole = sum(weights.values())
    if not whole:
        return {key: 0 for key in weights}
    exact = {key: total * weight / whole for key, weight in weights.items()}
    result = {key: int(value) for key, value in exact.items()}
    order = sorted(weights, key=lambda key: (result[key] - exact[key], key))
    for key in order[:total - sum(result.values())]:
        result[key] += 1
    return result


def quotas(count, pools, controls=None):
    """Rows per unit and class: units by their eligible lines, then half in control."""
    controls = count // 2 if controls is None else controls
    sizes = {unit: len(pool["control"]) + len(pool["data"]) for unit, pool in pools.items()}
    rows = shares(count, sizes)

    # every unit with lines gets a row, taken from the largest share
    empty = sorted(unit for unit in sizes if sizes[unit] and not rows[unit])
    if count >= len([unit for unit in sizes if sizes[unit]]):
        for unit in empty:
            rows[max(sorted(rows), key=rows.get)] -= 1
            rows[unit] = 1

    # odd shares lean to control where control lines are most common
    control = {unit: rows[unit] // 2 for unit in rows}
    odd = sorted((unit for unit in rows if rows[unit] % 2),
                 key=lambda unit: -len(pools[unit]["control"]) / sizes[unit])
    for unit in odd[:controls - sum(control.values())]:
        control[unit] += 1

    # an added draw can need more or fewer control rows than half of its own
    order = sorted(rows, key=lambda unit: -len(pools[unit]["control"]) / max(sizes[unit], 1))
    while sum(control.values()) < controls:
        unit = next(unit for unit in order if control[unit] < rows[unit])
        control[unit] += 1
    while sum(control.values()) > controls:
        unit = next(unit for unit in reversed(order) if control[unit])
        control[unit] -= 1

    result = {}
    for unit in rows:
        take = min(control[unit], len(pools[unit]["control"]))
        take = max(take, rows[unit] - len(pools[unit]["data"]))
        result[unit] = {"control": take, "data": rows[unit] - take}
    return result


def shuffle(items, count, seed, label):
    """Pick count items with shuf, fed a random stream made from the seed and label."""
    if count <= 0 or not items:
        return []
    with tempfile.TemporaryDirectory() as folder:
        source = Path(folder) / "random"
        block = f"{seed}:{label}".encode()
        source.write_bytes(b"".join(hashlib.sha256(block + i.to_bytes(4, "big")).digest()
                                    for i in range(4096)))
        picked = subprocess.run(
            ["shuf", "-n", str(count), f"--random-source={source}"],
            input="\n".join(items) + "\n", capture_output=True, text=True, check=True,
        ).stdout.split()
    return picked


def read_table(table):
    if not table.exists():
        return []
    lines = [line for line in table.read_text().splitlines(keepends=True) if not line.startswith("#")]
    return list(csv.DictReader(lines, delimiter="\t"))


def write_table(table, rows):
    with table.open("w", newline="") as out:
        out.write(NOTE)
        writer = csv.DictWriter(out, COLUMNS, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)


def draw(count, seed, taken, units, controls=None, since=None):
    candidates = {unit: eligible(unit, since) for unit in units}
    pools = {unit: {kind: [row for row in rows if not taken & {(row["file"], row["line"]),
                                                               (row["file"], row["old"])}]
                    for kind, rows in candidates[unit].items()}
             for unit in units}
    quota = quotas(count, pools, controls)
    drawn = []
    for kind in ("control", "data"):
        for unit in units:
            keys = {f"{row['file']}:{row['line']}": row for row in pools[unit][kind]}
            for key in shuffle(sorted(keys), quota[unit][kind], seed, f"{unit}:{kind}"):
                drawn.append(dict(keys[key], **{"class": kind}))
    return candidates, drawn


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", default="1", help="seed of the random stream given to shuf")
    parser.add_argument("--count", type=int, default=30, help="rows of the first draw")
    parser.add_argument("--add", type=int, metavar="N", help="append N rows to the table")
    parser.add_argument("--changed-since", metavar="REV",
                        help="draw only from lines added or changed since this git revision")
    parser.add_argument("--table", type=Path, default=TABLE)
    parser.add_argument("--dry-run", action="store_true", help="print the draw, write nothing")
    args = parser.parse_args()

    rows = read_table(args.table)
    if rows and not args.add:
        print(f"draw.py: {args.table} holds {len(rows)} rows, use --add N for more")
        return 0
    units = [unit for unit in UNITS if (ROOT / "rtl" / unit).is_dir()]
    # a drawn line stays taken after it moves or leaves the table
    taken = {(row["file"], row["line"]) for row in rows} | {(row["file"], row["old"]) for row in rows}
    # added rows bring the live rows back to half control
    count = args.add or args.count
    controls = None
    if args.add:
        live = [row for row in rows if not row.get("status")]
        have = sum(row["class"] == "control" for row in live)
        controls = min(max((len(live) + count) // 2 - have, 0), count)
    candidates, drawn = draw(count, args.seed, taken, units, controls, args.changed_since)

    last = max((int(row["id"].lstrip("m")) for row in rows), default=0)
    for index, row in enumerate(drawn, last + 1):
        row["id"] = f"m{index:02d}"
    for unit in units:
        print(f"{unit:4} {len(candidates[unit]['control']):5} control "
              f"{len(candidates[unit]['data']):5} data lines")
    for row in drawn:
        print("\t".join(row[column] for column in COLUMNS[:-1]))
    if args.dry_run:
        return 0
    write_table(args.table, rows + drawn)
    print(f"draw.py: {len(drawn)} rows added to {args.table}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
