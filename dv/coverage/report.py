#!/usr/bin/env python3

import argparse
import re
import sys
from collections import defaultdict

BRANCH_KINDS = {"if", "elsif", "else", "case", "cond_then", "cond_else"}


def read_points(path):
    # each bench names its own hierarchy, so a point is identified by its place in the source
    points = {}
    with open(path) as handle:
        for text in handle:
            match = re.match(r"C '(.*)' (\d+)\s*$", text)
            if not match:
                continue
            fields = {}
            for item in match.group(1).split("\x01"):
                if "\x02" in item:
                    key, value = item.split("\x02", 1)
                    fields[key] = value
            key = (fields.get("t"), fields.get("f"), fields.get("l"), fields.get("n"), fields.get("o"),
                   fields.get("S"), fields.get("h") if fields.get("t") == "covergroup" else None)
            if key in points:
                points[key]["count"] += int(match.group(2))
            else:
                fields["count"] = int(match.group(2))
                points[key] = fields
    return list(points.values())


def expand_lines(spec):
    lines = set()
    for part in spec.split(","):
        if not part:
            continue
        first, _, last = part.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


def shipped_files(file_list):
    files = []
    with open(file_list) as handle:
        for text in handle:
            text = text.strip()
            if text.endswith(".sv"):
                files.append(text)
    return files


def read_exclusions(path):
    exclusions = []
    with open(path) as handle:
        for number, text in enumerate(handle, 1):
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            words = text.split()
            if len(words) < 3 or not re.fullmatch(r"\d+(-\d+)?", words[1]):
                sys.exit(f"{path}:{number}: expected file, line or range, and a reason")
            bin_name = None
            reason = words[2:]
            if reason[0].startswith("bin="):
                bin_name = reason[0][4:]
                reason = reason[1:]
            if not reason:
                sys.exit(f"{path}:{number}: exclusion without a reason")
            exclusions.append({"where": f"{path}:{number}", "file": words[0], "lines": expand_lines(words[1]),
                               "spec": words[1], "bin": bin_name, "reason": " ".join(reason), "used": False,
                               "reached": False})
    return exclusions


def excluded(exclusions, file, lines, count, bin_name=None):
    # an excluded point that counts is either not unreachable or, after an edit, no longer on that line
    for entry in exclusions:
        if entry["file"] == file and entry["bin"] == bin_name and lines & entry["lines"]:
            entry["used"] = True
            entry["reached"] = entry["reached"] or count > 0
            return True
    return False


def testplan_items(path):
    items = []
    inside = False
    with open(path) as handle:
        for text in handle:
            if text.strip() == "Cover points":
                inside = True
                continue
            if inside and re.match(r"^-{3,}$", text.strip()):
                continue
            if not inside:
                continue
            if text.startswith("* "):
                items.append(text[2:].strip())
            elif items and text.startswith("  ") and text.strip():
                items[-1] += " " + text.strip()
            elif items and text.strip():
                break
    return items


def read_cover_map(path):
    mapping = []
    with open(path) as handle:
        for number, text in enumerate(handle, 1):
            if not text.strip() or text.startswith("#"):
                continue
            fields = [field.strip() for field in text.split("|")]
            if len(fields) != 3:
                sys.exit(f"{path}:{number}: expected item | cover points | parts not measured")
            mapping.append({"item": fields[0], "measures": fields[1].split(), "unmeasured": fields[2]})
    return mapping


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--data", required=True)
    parser.add_argument("--rtl", required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--cover-points", required=True)
    parser.add_argument("--testplan", default="doc/testplan.rst")
    parser.add_argument("--target", type=float, default=90.0)
    parser.add_argument("--misses", help="file to list every missed line and branch in")
    parser.add_argument("--known-data", help="data of the known-issue rows, used for cover points only")
    args = parser.parse_args()

    points = read_points(args.data)
    files = shipped_files(args.rtl)
    exclusions = read_exclusions(args.exclusions)
    failed = False

    # lines and branches of the shipped rtl
    line_count = {file: defaultdict(int) for file in files}
    branches = {file: [] for file in files}
    dropped_lines = set()
    dropped_branches = 0
    for point in points:
        file = point.get("f")
        if file not in line_count or point.get("t") not in ("line", "branch"):
            continue
        lines = expand_lines(point.get("S", ""))
        for line in lines:
            if excluded(exclusions, file, {line}, point["count"]):
                dropped_lines.add((file, line))
            else:
                line_count[file][line] = max(line_count[file][line], point["count"])
        if point.get("o") in BRANCH_KINDS:
            if excluded(exclusions, file, {int(point["l"])}, point["count"]):
                dropped_branches += 1
            else:
                branches[file].append(point)

    print(f"{'file':40} {'lines':>15} {'branches':>15}")
    total_lines = total_lines_hit = total_branches = total_branches_hit = 0
    for file in files:
        lines = line_count[file]
        if not lines and not branches[file]:
            print(f"{file:40} {'no points':>15}")
            continue
        lines_hit = sum(1 for count in lines.values() if count)
        branches_hit = sum(1 for point in branches[file] if point["count"])
        line_pct = percent(lines_hit, len(lines))
        branch_pct = percent(branches_hit, len(branches[file]))
        mark = "  below target" if min(line_pct, branch_pct) < args.target else ""
        print(f"{file:40} {lines_hit:5}/{len(lines):<5} {line_pct:5.1f}% {branches_hit:5}/{len(branches[file]):<5}"
              f" {branch_pct:5.1f}%{mark}")
        total_lines += len(lines)
        total_lines_hit += lines_hit
        total_branches += len(branches[file])
        total_branches_hit += branches_hit
    if args.misses:
        with open(args.misses, "w") as handle:
            for file in files:
                for line in sorted(line for line, count in line_count[file].items() if not count):
                    handle.write(f"{file}:{line} line\n")
                for point in sorted(branches[file], key=lambda point: (int(point["l"]), int(point["n"]))):
                    if not point["count"]:
                        handle.write(f"{file}:{point['l']}.{point['n']} branch {point['o']}\n")

    line_pct = percent(total_lines_hit, total_lines)
    branch_pct = percent(total_branches_hit, total_branches)
    print(f"{'total':40} {total_lines_hit:5}/{total_lines:<5} {line_pct:5.1f}% {total_branches_hit:5}/{total_branches:<5}"
          f" {branch_pct:5.1f}%")
    print(f"excluded with a reason: {len(dropped_lines)} lines, {dropped_branches} branches")
    for entry in exclusions:
        where = f"{entry['file']}:{entry['spec']}" + (f" bin {entry['bin']}" if entry["bin"] else "")
        print(f"  {where}: {entry['reason']}")
    if not total_lines:
        print("coverage: no line of the shipped rtl in the data")
        failed = True
    if line_pct < args.target or branch_pct < args.target:
        print(f"coverage: total below the target of {args.target:.0f}%")
        failed = True

    # cover points: covergroup bins by name, cover properties by label
    bins = {}
    for point in points:
        if point.get("t") == "covergroup":
            name = point["h"]
            if not excluded(exclusions, point["f"], {int(point["l"])}, point["count"], name):
                bins[name] = bins.get(name, 0) + point["count"]
        elif point.get("t") == "user":
            bins[point["o"]] = bins.get(point["o"], 0) + point["count"]

    # a bin that only a failing known-issue row reaches is counted, and named in the report
    known_bins = {}
    if args.known_data:
        for point in read_points(args.known_data):
            if point.get("t") == "covergroup":
                known_bins[point["h"]] = known_bins.get(point["h"], 0) + point["count"]
            elif point.get("t") == "user":
                known_bins[point["o"]] = known_bins.get(point["o"], 0) + point["count"]
    only_known = set()
    for name, count in known_bins.items():
        if count and name in bins and not bins[name]:
            bins[name] = count
            only_known.add(name)

    def selected(measure):
        return [name for name in bins if name == measure or name.startswith(measure + ".")]

    items = testplan_items(args.testplan)
    if not items:
        print(f"coverage: no cover points found in {args.testplan}")
        failed = True
    mapping = read_cover_map(args.cover_points)
    mapped = set()
    print()
    for item in items:
        entry = next((entry for entry in mapping if item.startswith(entry["item"])), None)
        if entry is None:
            print(f"NOT MEASURED  {item}")
            failed = True
            continue
        names = []
        missed = []
        for measure in entry["measures"]:
            found = selected(measure)
            if not found:
                missed.append(f"{measure} (not in the data)")
            names += found
        mapped.update(names)
        missed += sorted(name for name in names if not bins[name])
        hit = sum(1 for name in names if bins[name])
        if not entry["measures"]:
            verdict = "NOT MEASURED"
        elif missed:
            verdict = "MISSED"
        elif entry["unmeasured"]:
            verdict = "PARTLY"
        else:
            verdict = "HIT"
        failed = failed or verdict != "HIT"
        print(f"{verdict:12}  {item}")
        if entry["measures"]:
            print(f"{'':14}{' '.join(entry['measures'])}: {hit}/{len(names)} bins hit")
        for name in missed:
            print(f"{'':14}missed {name}")
        for name in sorted(n for n in names if n in only_known):
            print(f"{'':14}hit only in a known-issue row: {name}")
        if entry["unmeasured"]:
            print(f"{'':14}not measured: {entry['unmeasured']}")

    others = defaultdict(list)
    for name in set(bins) - mapped:
        others[name.split(".")[0]].append(name)
    for group in sorted(others):
        hit = sum(1 for name in others[group] if bins[name])
        print(f"{'no item':12}  {group}: {hit}/{len(others[group])} bins hit")

    for entry in exclusions:
        if not entry["used"]:
            print(f"coverage: exclusion at {entry['where']} matches nothing")
            failed = True
        elif entry["reached"]:
            print(f"coverage: exclusion at {entry['where']} covers a point that was reached")
            failed = True

    print()
    print("coverage: FAILED" if failed else "coverage: PASSED")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
