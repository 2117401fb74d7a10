#!/usr/bin/env python3
"""Draw one-line RTL faults for the mutant table.

Lines are drawn with shuf from a fixed random source, half of them from control logic, and each drawn
line takes the first operator of the fixed list that applies to it. Rows are appended to mutants.tsv;
rows already in the table are never redrawn.
"""
import argparse
import pathlib
import re
import subprocess
import sys

OPERATORS = [
    ("==", "!="),
    ("!=", "=="),
    ("&&", "||"),
    ("||", "&&"),
    (">=", ">"),
    (" > ", " >= "),
    (" < ", " <= "),
    ("+ 1", "- 1"),
    ("- 1", "+ 1"),
    ("1'b1", "1'b0"),
    ("1'b0", "1'b1"),
    ("'1", "'0"),
    ("'0", "'1"),
    (" & ", " | "),
    (" | ", " & "),
    ("~", ""),
    ("!", ""),
]
CONTROL = re.compile(r"\b(if|case)\b|(valid|ready|grant|state|busy|issue|pending|hold|req|ack|gnt|full|empty|blocked|owner|quiesce|force)\w*\s*(<=|=)")
SKIP = re.compile(r"^\s*(//|`|import|localparam|parameter|typedef|module|endmodule|input|output|logic\s*\[?.*;\s*$|assert|assume|cover|\$)")


def candidates(path):
    rows = []
    in_block_comment = False
    for number, text in enumerate(path.read_text().splitlines(), start=1):
        stripped = text.strip()
        if in_block_comment:
            if "*/" in stripped:
                in_block_comment = False
            continue
        if stripped.startswith("/*"):
            in_block_comment = "*/" not in stripped
            continue
        if not stripped or SKIP.match(text):
            continue
        code = text.split("//")[0]
        for old, new in OPERATORS:
            if old in code and not (old == "!" and "!=" in code):
                kind = "control" if CONTROL.search(code) else "data"
                rows.append((number, kind, old, new, code.rstrip()))
                break
    return rows


def shuf(items, count, seed):
    if count <= 0 or not items:
        return []
    text = "\n".join(str(i) for i in range(len(items))) + "\n"
    source = subprocess.run(["bash", "-c", f"yes {seed} | head -c 65536"], capture_output=True).stdout
    tmp = pathlib.Path("/tmp/mutant_random_source")
    tmp.write_bytes(source)
    out = subprocess.run(["shuf", "-n", str(count), "--random-source", str(tmp)], input=text,
                         capture_output=True, text=True, check=True).stdout.split()
    return [items[int(i)] for i in out]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--unit", action="append", required=True,
                        help="unit=test=count, the unit's files are rtl/<unit>*.sv without checkers")
    parser.add_argument("--seed", default="fernley")
    parser.add_argument("--first-id", type=int, default=1)
    parser.add_argument("--balance", action="store_true",
                        help="give the odd row of an odd share to the class with fewer rows drawn so far")
    args = parser.parse_args()

    table = pathlib.Path(args.table)
    existing = table.read_text().splitlines() if table.exists() else []
    taken = {(r.split("\t")[1], r.split("\t")[2]) for r in existing[1:]}
    # ids of rows that left the table are never given again, so a draw may start past the highest id left
    next_id = max((int(r.split("\t")[0][1:]) for r in existing[1:]), default=0) + 1
    next_id = max(next_id, args.first_id)
    rows = []
    drawn_of = {"control": 0, "data": 0}
    for spec in args.unit:
        unit, test, count = spec.split("=")
        files = sorted(p for p in pathlib.Path("rtl").glob(f"{unit}*.sv") if not p.name.endswith(("_chk.sv", "_if.sv")))
        pool = {"control": [], "data": []}
        for path in files:
            for number, kind, old, new, code in candidates(path):
                if (str(path), str(number)) not in taken:
                    pool[kind].append((str(path), number, kind, old, new, code))
        half = int(count) // 2
        if args.balance and int(count) % 2:
            half += int(drawn_of["control"] > drawn_of["data"])
        control = int(count) - half

        # a unit short of lines of one class takes the rest from the other
        control = min(control, len(pool["control"]))
        half = min(int(count) - control, len(pool["data"]))
        control = min(int(count) - half, len(pool["control"]))
        if control + half < int(count):
            sys.exit(f"{unit}: {count} rows asked, {control + half} lines left to draw from")
        drawn = shuf(pool["control"], control, args.seed + unit + "c")
        drawn += shuf(pool["data"], half, args.seed + unit + "d")
        drawn_of["control"] += control
        drawn_of["data"] += half
        for path, number, kind, old, new, code in drawn:
            rows.append(f"m{next_id:02d}\t{path}\t{number}\t{kind}\t{code.strip()}\t{code.strip().replace(old, new, 1)}\t{test}")
            next_id += 1
    header = "id\tfile\tline\tclass\told\tnew\ttest"
    body = existing[1:] + rows
    table.write_text("\n".join([header] + body) + "\n")
    print(f"{len(rows)} rows added, {len(body)} in the table")


if __name__ == "__main__":
    sys.exit(main())
