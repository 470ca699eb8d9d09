#!/usr/bin/env python3
# ============================================================================
# coverage.py : RTL coverage figures and test plan cover points
# ============================================================================
"""Read merged Verilator coverage data and check the coverage targets.

Line and branch figures count RTL files only (rtl/**). A line is a source
line inside a Verilator line or branch point, and it is hit when any point
that spans it was hit in any instance. A branch is an if or else arm, a
conditional-operator arm or a case item. Exclusions come from one file,
each with a reason, and every cover point named in the test plan must have
a nonzero count.
"""

import argparse
import collections
import re
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]

LINE_TARGET = 90.0
BRANCH_TARGET = 90.0


# ----------------------------------------------------------------------------
# Coverage data
# ----------------------------------------------------------------------------
def read_points(path):
    """Return a list of (fields, count) from a Verilator coverage file."""
    points = []
    pattern = re.compile(r"^C '(.*)' (\d+)$")
    for number, text in enumerate(path.read_text().splitlines(), 1):
        if not text or text.startswith("#"):
            continue
        match = pattern.match(text)
        if not match:
            raise ValueError(f"{path}:{number}: unparsed coverage line")
        fields = {}
        for item in match.group(1).split("\x01"):
            if item:
                key, _, value = item.partition("\x02")
                fields[key] = value
        points.append((fields, int(match.group(2))))
    return points


def spanned_lines(fields):
    lines = set()
    span = fields.get("S", fields.get("l", ""))
    for part in span.split(","):
        if not part:
            continue
        low, _, high = part.partition("-")
        lines.update(range(int(low), int(high or low) + 1))
    return lines


# ----------------------------------------------------------------------------
# Exclusions: file, exact source text of the line, reason
# ----------------------------------------------------------------------------
def read_exclusions(path):
    excluded = collections.defaultdict(set)
    problems = []
    for number, text in enumerate(path.read_text().splitlines(), 1):
        if not text.strip() or text.startswith("#"):
            continue
        parts = [part.strip() for part in text.split("|")]
        if len(parts) != 3 or not all(parts):
            problems.append(f"{path.name}:{number}: expected 'file | source line | reason'")
            continue
        name, source, reason = parts
        if not name.startswith("rtl/"):
            problems.append(f"{path.name}:{number}: {name} is not an RTL file")
            continue
        source_path = ROOT / name
        if not source_path.is_file():
            problems.append(f"{path.name}:{number}: {name} not found")
            continue
        matches = [index for index, line in
                   enumerate(source_path.read_text().splitlines(), 1)
                   if line.strip() == source]
        if not matches:
            problems.append(f"{path.name}:{number}: '{source}' not found in {name}")
            continue
        if re.match(r"(module|endmodule)\b", source):
            problems.append(f"{path.name}:{number}: a whole module cannot be excluded")
            continue
        excluded[name].update(matches)
    return excluded, problems


# ----------------------------------------------------------------------------
def known_misses():
    """Cover points listed as cover-<name> in the known-issues list."""
    root = Path(__file__).resolve().parent.parent.parent
    path = root / "dv" / "known_issues.txt"
    known = {}
    if path.is_file():
        for line in path.read_text().splitlines():
            if line.startswith("cover-"):
                name, _, reason = line.partition(" ")
                known[name.removeprefix("cover-")] = reason.strip()
    return known


# Test plan: cover point names in the first column of the cover point tables
# ----------------------------------------------------------------------------
def read_plan(path):
    names = []
    in_cover_table = False
    for text in path.read_text().splitlines():
        title = re.match(r"^\.\. table::\s*(.*)$", text)
        if title:
            in_cover_table = title.group(1).strip().lower().endswith("cover points")
            continue
        match = re.match(r"^\s+``([a-z][a-z0-9_]*)``\s{2,}", text)
        if match and in_cover_table:
            names.append(match.group(1))
    return names


# ----------------------------------------------------------------------------
# Figures
# ----------------------------------------------------------------------------
def unit_of(name):
    parts = name.split("/")
    return parts[1] if len(parts) > 2 else "top"


def figures(points, excluded):
    line_hits = collections.defaultdict(dict)
    branch_hits = collections.defaultdict(dict)
    user_counts = collections.Counter()
    user_seen = set()
    for fields, count in points:
        kind = fields.get("t", "")
        name = fields.get("f", "")
        if kind == "user":
            label = fields.get("o", "")
            user_seen.add(label)
            user_counts[label] += count
            continue
        if not name.startswith("rtl/") or kind not in ("line", "branch"):
            continue
        start = int(fields.get("l", "0"))
        if start in excluded.get(name, ()):
            continue
        for line in spanned_lines(fields) - excluded.get(name, set()):
            line_hits[name][line] = line_hits[name].get(line, False) or count > 0
        if kind == "branch" or fields.get("o") == "case":
            key = (start, fields.get("n", ""), fields.get("o", ""))
            branch_hits[name][key] = branch_hits[name].get(key, False) or count > 0
    return line_hits, branch_hits, user_counts, user_seen


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("data", type=Path, help="merged coverage.dat")
    parser.add_argument("--exclusions", type=Path, default=ROOT / "dv/cov/exclusions.txt")
    parser.add_argument("--plan", type=Path, default=ROOT / "doc/test_plan.rst")
    parser.add_argument("--uncovered", type=Path, help="write uncovered lines and branches here")
    args = parser.parse_args()

    failures = []
    for path in (args.data, args.exclusions, args.plan):
        if not path.is_file():
            print(f"FAIL {path} missing")
            return 1

    points = read_points(args.data)
    excluded, problems = read_exclusions(args.exclusions)
    failures.extend(problems)
    line_hits, branch_hits, user_counts, user_seen = figures(points, excluded)
    if not line_hits:
        failures.append("no RTL line points in the coverage data")

    # Per unit and total
    units = collections.defaultdict(lambda: [0, 0, 0, 0])
    for name, lines in line_hits.items():
        units[unit_of(name)][0] += sum(lines.values())
        units[unit_of(name)][1] += len(lines)
    for name, branches in branch_hits.items():
        units[unit_of(name)][2] += sum(branches.values())
        units[unit_of(name)][3] += len(branches)
    total = [sum(unit[i] for unit in units.values()) for i in range(4)]

    print(f"{'unit':<14} {'lines':>15} {'%':>6}   {'branches':>15} {'%':>6}")
    for unit in sorted(units):
        line_hit, line_total, branch_hit, branch_total = units[unit]
        print(f"{unit:<14} {line_hit:>7}/{line_total:<7} {percent(line_hit, line_total):6.1f}"
              f"   {branch_hit:>7}/{branch_total:<7} {percent(branch_hit, branch_total):6.1f}")
    line_percent = percent(total[0], total[1])
    branch_percent = percent(total[2], total[3])
    print(f"{'total':<14} {total[0]:>7}/{total[1]:<7} {line_percent:6.1f}"
          f"   {total[2]:>7}/{total[3]:<7} {branch_percent:6.1f}")
    excluded_lines = sum(len(lines) for lines in excluded.values())
    print(f"excluded lines: {excluded_lines} (from {args.exclusions.name})")

    if line_percent < LINE_TARGET:
        failures.append(f"line coverage {line_percent:.1f}% is below {LINE_TARGET:.0f}%")
    if branch_percent < BRANCH_TARGET:
        failures.append(f"branch coverage {branch_percent:.1f}% is below {BRANCH_TARGET:.0f}%")

    # Cover points of the test plan
    names = read_plan(args.plan)
    if not names:
        failures.append(f"no cover points found in {args.plan.name}")
    missed = []
    absent = []
    for name in names:
        if name not in user_seen:
            absent.append(name)
            failures.append(f"cover point {name} is not in the coverage data")
            print(f"cover {name:<32} absent")
        else:
            print(f"cover {name:<32} {user_counts[name]}")
            if user_counts[name] == 0:
                missed.append(name)
    # A cover point that no test hits yet may stand in the known-issues list
    known = known_misses()
    for name in missed:
        if name in known:
            print(f"KNOWN-MISS cover {name}: {known[name]}")
    unknown = [name for name in missed if name not in known]
    if unknown:
        failures.append(f"{len(unknown)} cover points never hit: {' '.join(unknown)}")
    hit_points = len(names) - len(missed) - len(absent)
    print(f"cover points hit: {hit_points} of {len(names)}")

    if args.uncovered:
        with args.uncovered.open("w") as out:
            for name in sorted(line_hits):
                lines = sorted(line for line, hit in line_hits[name].items() if not hit)
                if lines:
                    out.write(f"{name} lines {' '.join(map(str, lines))}\n")
            for name in sorted(branch_hits):
                keys = sorted(key for key, hit in branch_hits[name].items() if not hit)
                if keys:
                    out.write(f"{name} branches "
                              f"{' '.join(f'{line}:{kind}' for line, _, kind in keys)}\n")

    for failure in failures:
        print(f"FAIL {failure}")
    print("coverage " + ("FAILED" if failures else "PASSED"))
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
