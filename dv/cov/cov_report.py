#!/usr/bin/env python3
# ----------------------------------------------------------------------------
# cov_report.py
# Coverage totals per RTL file and cover points
# ----------------------------------------------------------------------------

import argparse
import glob
import os
import re
import sys
from collections import defaultdict

RTL_DIR = "rtl"
CHECKER_DIR = "rtl/chk"
COVER_PATTERN = re.compile(r"\bcover\s+property\b")


def fail(message):
    print(f"FAIL coverage: {message}")
    sys.exit(1)


def is_rtl(path):
    return os.path.dirname(path) == RTL_DIR and path.endswith(".sv")


# ----------------------------------------------------------------------------
# Inputs
# ----------------------------------------------------------------------------


def read_info(path):
    lines = defaultdict(dict)
    branches = defaultdict(dict)
    current = None
    with open(path) as info:
        for record in info:
            record = record.strip()
            if record.startswith("SF:"):
                current = os.path.relpath(record[3:])
            elif record.startswith("DA:") and current:
                number, count = record[3:].split(",")[:2]
                line = int(number)
                lines[current][line] = max(lines[current].get(line, 0), int(count))
            elif record.startswith("BRDA:") and current:
                number, block, branch, count = record[5:].split(",", 3)
                key = (int(number), block, branch)
                hits = 0 if count == "-" else int(count)
                branches[current][key] = branches[current].get(key, 0) + hits
    return lines, branches


def read_cover_points(path):
    points = defaultdict(lambda: {"name": "", "hits": 0})
    with open(path, errors="replace") as data:
        for record in data:
            match = re.match(r"C '(.*)' (\d+)$", record.rstrip("\n"))
            if not match:
                continue
            fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01") if item)
            if not fields.get("page", "").startswith("v_user"):
                continue
            key = (os.path.relpath(fields["f"]), int(fields["l"]))
            points[key]["name"] = fields.get("o", "")
            points[key]["hits"] += int(match.group(2))
    return points


# Each exclusion names a file, a line or range, the kind of point, the
# expected source text and a reason. A line that no longer holds the text
# fails the run, so an exclusion never drifts onto other code. The kind none
# marks a file that must have no points at all, such as a package. The kind
# unbuilt-<build> marks a cover point inside a generate branch that the build
# leaves out, which must then be absent from its data.
def read_exclusions(path):
    exclusions = []
    with open(path) as table:
        for number, record in enumerate(table, 1):
            record = record.strip()
            if not record or record.startswith("#"):
                continue
            if "|" not in record or not record.split("|", 2)[-1].strip() or record.count("|") != 2:
                fail(f"{path}:{number} needs 'file lines kind | source text | reason'")
            head, text, reason = (part.strip() for part in record.split("|"))
            parts = head.split()
            if len(parts) != 3 or (parts[2] not in ("line", "branch", "all", "none") and
                                   not re.fullmatch(r"unbuilt-\w+", parts[2])):
                fail(f"{path}:{number} needs 'file lines kind' with kind line, branch, all, "
                     "none or unbuilt-<build>")
            file, span, kind = parts
            first, _, last = span.partition("-")
            first, last = int(first), int(last or first)
            source = open(file).read().splitlines()
            if last > len(source) or text not in source[first - 1]:
                fail(f"{path}:{number} expects '{text}' on {file}:{first}")
            exclusions.append((file, first, last, kind, reason))
    return exclusions


# ----------------------------------------------------------------------------
# Report
# ----------------------------------------------------------------------------


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--info", required=True)
    parser.add_argument("--data", required=True)
    parser.add_argument("--exclude", required=True)
    parser.add_argument("--minimum", type=float, required=True)
    parser.add_argument("--build", required=True)
    args = parser.parse_args()

    lines, branches = read_info(args.info)
    points = read_cover_points(args.data)
    exclusions = read_exclusions(args.exclude)

    # Exclusions
    excluded_lines = 0
    excluded_branches = 0
    pointless = {file for file, _, _, kind, _ in exclusions if kind == "none"}
    unbuilt = {(file, first) for file, first, _, kind, _ in exclusions
               if kind == f"unbuilt-{args.build}"}
    for file, first, last, kind, _ in exclusions:
        if kind == "none" or kind.startswith("unbuilt-"):
            continue
        matched = 0
        for line in range(first, last + 1):
            if kind in ("line", "all") and line in lines[file]:
                del lines[file][line]
                matched += 1
                excluded_lines += 1
            if kind in ("branch", "all"):
                for key in [key for key in branches[file] if key[0] == line]:
                    del branches[file][key]
                    matched += 1
                    excluded_branches += 1
        if not matched:
            fail(f"exclusion {file}:{first} matches no coverage point")

    # Per file
    files = set(glob.glob(os.path.join(RTL_DIR, "*.sv"))) | {f for f in lines if is_rtl(f)}
    files = sorted(files | pointless)
    print(f"{'file':34} {'lines':>15} {'branches':>15}")
    totals = [0, 0, 0, 0]
    empty = []
    for file in files:
        line_hit = sum(1 for count in lines[file].values() if count > 0)
        line_total = len(lines[file])
        branch_hit = sum(1 for count in branches[file].values() if count > 0)
        branch_total = len(branches[file])
        totals = [a + b for a, b in zip(totals, (line_hit, line_total, branch_hit, branch_total))]
        if file in pointless and (line_total or branch_total):
            fail(f"{file} is excluded as having no points, but has {line_total} lines "
                 f"and {branch_total} branches")
        if not line_total and not branch_total:
            print(f"{file:34} {'no points':>15} {'no points':>15}")
            if file not in pointless:
                empty.append(file)
            continue
        line_text = f"{line_hit}/{line_total} {percent(line_hit, line_total):5.1f}%"
        branch_text = f"{branch_hit}/{branch_total} {percent(branch_hit, branch_total):5.1f}%"
        print(f"{file:34} {line_text:>15} {branch_text:>15}")
    print(f"excluded: {excluded_lines} lines and {excluded_branches} branches "
          f"by {len(exclusions)} entries")
    if not totals[1] or not totals[3]:
        fail("no RTL line or branch points in the coverage data")

    # Cover points
    print()
    print(f"{'cover point':58} {'hits':>10}")
    declared = []
    for file in sorted(glob.glob(os.path.join(CHECKER_DIR, "*.sv"))):
        for number, text in enumerate(open(file).read().splitlines(), 1):
            if COVER_PATTERN.search(text) and not text.lstrip().startswith("//"):
                declared.append((file, number))
    status = 0
    for key in sorted(unbuilt):
        if key in points:
            print(f"FAIL coverage: cover point {key[0]}:{key[1]} is marked unbuilt in the "
                  f"{args.build} build but is in its data")
            status = 1
    declared = [key for key in declared if key not in unbuilt]
    for key in declared:
        if key not in points:
            print(f"{key[0] + ':' + str(key[1]):58} {'missing':>10}")
            status = 1
            continue
        point = points[key]
        label = f"{os.path.basename(key[0])}:{key[1]} {point['name']}"
        print(f"{label:58} {point['hits']:>10}")
        if point["hits"] == 0:
            status = 1
    never = [key for key in declared if points.get(key, {"hits": 0})["hits"] == 0]

    # Totals
    line_percent = percent(totals[0], totals[1])
    branch_percent = percent(totals[2], totals[3])
    print()
    print(f"COVERAGE lines {line_percent:.1f}%")
    print(f"COVERAGE branches {branch_percent:.1f}%")
    print(f"COVERAGE cover points {len(declared) - len(never)}/{len(declared)} hit")
    for file, number in never:
        print(f"FAIL coverage: cover point {file}:{number} never hit")
    for file in empty:
        print(f"FAIL coverage: {file} has no points and no exclusion of kind none")
        status = 1
    if not declared:
        print("FAIL coverage: no cover property found")
        status = 1
    if line_percent < args.minimum or branch_percent < args.minimum:
        print(f"FAIL coverage: below {args.minimum:.0f}% of lines or branches")
        status = 1
    return status


if __name__ == "__main__":
    sys.exit(main())
