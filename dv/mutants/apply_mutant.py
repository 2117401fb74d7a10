#!/usr/bin/env python3
"""Apply one row of the mutant table to a copy of the tree."""
import pathlib
import sys

table, wanted, root = sys.argv[1:4]
for row in pathlib.Path(table).read_text().splitlines()[1:]:
    ident, path, line, _kind, old, new, _test = row.split("\t")
    if ident != wanted:
        continue
    target = pathlib.Path(root) / path
    lines = target.read_text().splitlines(keepends=True)
    number = int(line) - 1
    if number >= len(lines) or lines[number].split("//")[0].strip() != old:
        sys.exit(f"{ident}: line {line} of {path} no longer reads '{old}'")
    indent = lines[number][: len(lines[number]) - len(lines[number].lstrip())]
    lines[number] = indent + new + "\n"
    target.write_text("".join(lines))
    sys.exit(0)
sys.exit(f"{wanted}: no such row")
