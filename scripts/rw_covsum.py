#!/usr/bin/env python3
# =============================================================================
# rw_covsum.py
# Line, branch and cover point figures from Verilator coverage
# =============================================================================

import argparse
import collections
import fnmatch
import math
import pathlib
import re
import sys

# lcov records that carry no figure used here
LCOV_OTHER = ("TN:", "FN:", "FNDA:", "FNF:", "FNH:", "BRF:", "BRH:", "LF:", "LH:")


def fail(text):
    sys.exit(f"coverage: {text}")


def read_info(path):
    """Lines and branch arms of an lcov file, each with its hit count."""
    lines = collections.defaultdict(dict)
    branches = collections.defaultdict(list)
    source = None
    for number, text in enumerate(pathlib.Path(path).read_text().splitlines(), 1):
        try:
            if text.startswith("SF:"):
                source = text[3:]
            elif text.startswith("DA:"):
                line, count = text[3:].split(",")[:2]
                lines[source][int(line)] = lines[source].get(int(line), 0) + int(count)
            elif text.startswith("BRDA:"):
                line, _, _, count = text[5:].split(",")
                branches[source].append((int(line), 0 if count == "-" else int(count)))
            elif text == "end_of_record":
                source = None
            elif not text.strip() or text.startswith(LCOV_OTHER):
                continue
            else:
                raise ValueError
        except ValueError:
            fail(f"{path}:{number}: cannot parse '{text}'")
        if text.startswith(("DA:", "BRDA:")) and source is None:
            fail(f"{path}:{number}: record outside a source file")
    if not lines:
        fail(f"{path}: no line records")
    return lines, branches


def read_covers(path):
    """Hits of every cover property, summed over the bridges."""
    covers = collections.defaultdict(int)
    text = pathlib.Path(path).read_text(errors="replace")
    for number, line in enumerate(text.splitlines(), 1):
        if not line.strip() or line.startswith("#"):
            continue
        match = re.match(r"C '(.*)' (\d+)$", line)
        if not match:
            fail(f"{path}:{number}: cannot parse a coverage record")
        fields = match.group(1).split("\x01")[1:]
        if not all("\x02" in field for field in fields):
            fail(f"{path}:{number}: coverage record without its keys")
        keys = dict(field.split("\x02", 1) for field in fields)
        if keys.get("t") == "user":
            covers[keys.get("o", "")] += int(match.group(2))
    return covers


def plan_covers(path):
    """Cover point names of the test plan's cover module."""
    names = re.findall(r"^\s*(c_\w+)\s*:\s*$", pathlib.Path(path).read_text(), re.M)
    if not names:
        fail(f"{path}: no cover point found")
    return names


def read_exclusions(path):
    rules = []
    for text in pathlib.Path(path).read_text().splitlines():
        if not text.strip() or text.startswith("#"):
            continue
        fields = text.split("\t")
        if fields[0] == "file":
            continue
        if len(fields) != 3 or not fields[2].strip():
            fail(f"exclusion without a reason: {text}")
        rules.append(fields)
    return rules


def first_excluded(path, rules, used):
    """Line from which a file is left out, 0 for the whole file, None for none."""
    start = None
    for index, (pattern, mark, _) in enumerate(rules):
        if not fnmatch.fnmatch(path, pattern):
            continue
        if mark == "-":
            used.add(index)
            return 0
        lines = pathlib.Path(path).read_text().splitlines()
        found = [n for n, text in enumerate(lines, 1) if text.strip() == mark]
        if found:
            used.add(index)
            start = found[0] if start is None else min(start, found[0])
    return start


def unit_of(path):
    parts = pathlib.PurePath(path).parts
    return parts[1] if len(parts) > 2 and parts[0] == "rtl" else None


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("info")
    parser.add_argument("data")
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--plan", required=True)
    parser.add_argument("--min", type=float, default=90.0)
    args = parser.parse_args()

    rules = read_exclusions(args.exclusions)
    line_counts, branch_counts = read_info(args.info)
    covers = read_covers(args.data)
    plan = plan_covers(args.plan)

    # Hits per unit outside the exclusions
    used = set()
    lines = collections.defaultdict(lambda: [0, 0])
    branches = collections.defaultdict(lambda: [0, 0])
    for path in line_counts:
        unit = unit_of(path)
        if unit is None:
            continue
        if not pathlib.Path(path).is_file():
            fail(f"{path}: source file of the coverage data not found")
        start = first_excluded(path, rules, used)
        end = math.inf if start is None else start
        for number, count in line_counts[path].items():
            if number < end:
                lines[unit][0] += count > 0
                lines[unit][1] += 1
        for number, count in branch_counts[path]:
            if number < end:
                branches[unit][0] += count > 0
                branches[unit][1] += 1
    stale = [rules[index] for index in range(len(rules)) if index not in used]
    if not lines:
        fail("no RTL source in the coverage data")

    def share(hit, total):
        return 100.0 * hit / total if total else 100.0

    # Figures per unit and in all
    failed = []
    rows = []
    all_lines = [0, 0]
    all_branches = [0, 0]
    for unit in sorted(lines):
        line_hit, line_all = lines[unit]
        branch_hit, branch_all = branches[unit]
        rows.append((unit, line_hit, line_all, branch_hit, branch_all))
        all_lines = [all_lines[0] + line_hit, all_lines[1] + line_all]
        all_branches = [all_branches[0] + branch_hit, all_branches[1] + branch_all]
    rows.append(("all", *all_lines, *all_branches))

    print(f"{'unit':<6} {'lines':>13} {'%':>7}   {'branches':>13} {'%':>7}")
    for unit, line_hit, line_all, branch_hit, branch_all in rows:
        line_share = share(line_hit, line_all)
        branch_share = share(branch_hit, branch_all)
        low = line_share < args.min or branch_share < args.min
        if low:
            failed.append(unit)
        print(f"{unit:<6} {line_hit:>6}/{line_all:<6} {line_share:>6.1f}%   "
              f"{branch_hit:>6}/{branch_all:<6} {branch_share:>6.1f}%"
              f"{'   below ' + str(args.min) + '%' if low else ''}")

    # Cover points of the plan
    print()
    print(f"{'cover point':<32} {'hits':>8}")
    missed = []
    for name in plan:
        print(f"{name:<32} {covers.get(name, 0):>8}")
        if covers.get(name, 0) == 0:
            missed.append(name)
    unplanned = sorted(set(covers) - set(plan))

    print()
    for pattern, mark, _ in stale:
        print(f"coverage: exclusion '{pattern}' from '{mark}' matches no file")
    for name in unplanned:
        print(f"coverage: cover point {name} is not in the plan")
    print(f"coverage: {len(plan) - len(missed)} of {len(plan)} cover points hit, "
          f"units below {args.min}%: {' '.join(failed) or 'none'}, "
          f"cover points not hit: {' '.join(missed) or 'none'}")
    return 1 if failed or missed or stale or unplanned else 0


if __name__ == "__main__":
    sys.exit(main())
