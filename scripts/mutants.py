#!/usr/bin/env python3
# ============================================================================
# mutants.py : draw and run one-line RTL faults
# ============================================================================
"""Deliberate test bugs: each row of the mutant table is one planted fault.

draw  adds rows to the table (lines drawn with shuf, fault from a fixed list)
run   applies each row whose unit has joined to a copy and runs its test
"""

import argparse
import csv
import os
import re
import shutil
import subprocess
import sys
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
JOINED = ROOT / "dv" / "mutants" / "joined.txt"
FIELDS = ["id", "unit", "kind", "file", "line", "old", "new", "test", "waiver"]
KNOWN = ROOT / "dv" / "known_issues.txt"
TOTAL = 30
MAX_WAIVERS = 2
SEED_TEXT = "dubreka-cjt mutant draw"

# ----------------------------------------------------------------------------
# Units, their RTL folders and the test that must catch their faults
# ----------------------------------------------------------------------------
UNITS = {
    "link_rx": ("rtl/link_rx", "unit-link_rx"),
    "tower_cal": ("rtl/tower_cal", "unit-tower_cal"),
    "tower_stream": ("rtl/tower_stream", "unit-tower_cal"),
    "esums": ("rtl/esums", "unit-esums"),
    "jet": ("rtl/jet", "unit-jet"),
    "pileup": ("rtl/pileup", "unit-jet"),
    "egamma": ("rtl/egamma", "unit-egamma"),
    "sorter": ("rtl/sorter", "unit-sorter"),
    "out_fmt": ("rtl/out_fmt", "unit-out_fmt"),
    "readout": ("rtl/readout", "unit-readout"),
    "ctrl": ("rtl/ctrl", "unit-ctrl"),
    "spy": ("rtl/spy", "unit-spy"),
}

# ----------------------------------------------------------------------------
# Fault operators, tried in this order from a drawn start
# ----------------------------------------------------------------------------
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"<=(?!\s*[^;]*;\s*$)", "<"),
    (r"(?<![<>=!])>=", ">"),
    (r"(?<![<>=!-])>(?![>=])", ">="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r"(?<![+])\+(?![+:])", "-"),
    (r"(?<![-])-(?![-:>])", "+"),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r"'0\b", "'1"),
    (r"!(?!=)", ""),
    (r"~", ""),
    (r"\^", "|"),
    (r"(?<![&|])&(?![&|])", "|"),
]

CONTROL_WORDS = re.compile(
    r"\b(if|case)\b|state|valid|ready|enable|count|lock|busy|full|empty|"
    r"first|last|commit|pending|toggle|ptr|slot")
# Reset conditions, functions, tasks and checker text are not drawn; the
# assignments inside a reset branch still are
NOT_LOGIC = re.compile(
    r"DBK_ASSERT|DBK_COVER|\$stable|\$past|\$rose|\$fell|\|->|\|=>|"
    r"\bfunction\b|\btask\b|!rst_n|rst_ni\)|\bgenvar\b")
# A drawn line assigns, selects or decides something
LOGIC_LINE = re.compile(r"(<=|[^=!<>]=[^=])|\bif\s*\(|\bassign\b|\?")
SKIP_LINE = re.compile(
    r"^\s*(//|`|import|module|endmodule|parameter|localparam|typedef|input|"
    r"output|logic|end\b|begin\b|else\s*begin\s*$|\)|\(|assert|cover|\w+\s*:\s*assert)")


def candidate_lines(unit):
    folder, _ = UNITS[unit]
    rows = []
    for path in sorted((ROOT / folder).glob("*.sv")):
        text = path.read_text().splitlines()
        if any("generated" in line.lower() for line in text[:4]):
            continue
        inside_assert = False
        for number, line in enumerate(text, start=1):
            if "ifndef SYNTHESIS" in line:
                inside_assert = True
            if inside_assert:
                if "endif" in line:
                    inside_assert = False
                continue
            if SKIP_LINE.match(line) or NOT_LOGIC.search(line):
                continue
            if not LOGIC_LINE.search(line):
                continue
            if not any(re.search(pattern, line) for pattern, _ in OPERATORS):
                continue
            kind = "control" if CONTROL_WORDS.search(line) else "data"
            rows.append((str(path.relative_to(ROOT)), number, line, kind))
    return rows


def shuf(items, count, salt):
    if not items:
        return []
    source = ROOT / "build" / "mutants" / "seed.bin"
    source.parent.mkdir(parents=True, exist_ok=True)
    source.write_bytes((SEED_TEXT + salt).encode() * 4096)
    lines = "\n".join(str(index) for index in range(len(items))) + "\n"
    result = subprocess.run(
        ["shuf", "-n", str(count), f"--random-source={source}"],
        input=lines, capture_output=True, text=True, check=True)
    return [items[int(index)] for index in result.stdout.split()]


def mutate(line, start):
    for step in range(len(OPERATORS)):
        pattern, replacement = OPERATORS[(start + step) % len(OPERATORS)]
        match = re.search(pattern, line)
        if match:
            return line[:match.start()] + replacement + line[match.end():]
    return None


def read_table():
    if not TABLE.exists():
        return []
    with TABLE.open() as handle:
        rows = [row for row in csv.DictReader(
            (line for line in handle if not line.startswith("#")), delimiter="\t")]
    return rows


def write_table(rows):
    TABLE.parent.mkdir(parents=True, exist_ok=True)
    with TABLE.open("w") as handle:
        handle.write("# Deliberate test bugs: one-line RTL faults planted in copies of the\n")
        handle.write("# design to show that the named test catches them. Never in the product.\n")
        writer = csv.DictWriter(handle, fieldnames=FIELDS, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        for row in rows:
            writer.writerow(row)


# ----------------------------------------------------------------------------
# draw
# ----------------------------------------------------------------------------
def draw(args):
    rows = read_table()
    taken = {(row["file"], row["line"]) for row in rows}
    units = args.units or list(UNITS)
    pool = {"control": [], "data": []}
    for unit in units:
        for path, number, line, kind in candidate_lines(unit):
            if (path, str(number)) not in taken:
                pool[kind].append((unit, path, number, line, kind))
    wanted = args.count
    picked = (shuf(pool["control"], wanted // 2, "control")
              + shuf(pool["data"], wanted - wanted // 2, "data"))
    next_id = max([int(row["id"]) for row in rows], default=0) + 1
    for unit, path, number, line, kind in picked:
        new = mutate(line, next_id % len(OPERATORS))
        if new is None or new == line:
            continue
        rows.append({
            "id": str(next_id), "unit": unit, "kind": kind, "file": path,
            "line": str(number), "old": line.strip(), "new": new.strip(),
            "test": UNITS[unit][1], "waiver": ""})
        next_id += 1
    write_table(rows)
    print(f"table has {len(rows)} rows")


# ----------------------------------------------------------------------------
# run
# ----------------------------------------------------------------------------
def run_one(row):
    work = ROOT / "build" / "mutants" / f"m{row['id']}"
    if work.exists():
        shutil.rmtree(work)
    work.mkdir(parents=True)
    for item in ("rtl", "dv", "scripts", "Makefile"):
        source = ROOT / item
        if source.is_dir():
            shutil.copytree(source, work / item)
        else:
            shutil.copy2(source, work / item)
    target = work / row["file"]
    lines = target.read_text().splitlines(keepends=True)
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        return row, "line gone"
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    target.write_text("".join(lines))
    env = dict(os.environ, JOBS="1")
    name = row["test"].removeprefix("unit-")
    build = subprocess.run(
        ["make", "--no-print-directory", "-C", str(work), f"build/unit/{name}/Vtb", "JOBS=1"],
        capture_output=True, text=True, env=env, timeout=1800)
    if build.returncode != 0:
        return row, "build error"
    result = subprocess.run(
        ["make", "--no-print-directory", "-C", str(work), row["test"], "JOBS=1"],
        capture_output=True, text=True, env=env, timeout=1800)
    return row, "killed" if result.returncode != 0 else "survived"


def known_survivors():
    known = {}
    if KNOWN.exists():
        for line in KNOWN.read_text().splitlines():
            if line.startswith("mutant-"):
                name, _, reason = line.partition(" ")
                known[name.removeprefix("mutant-")] = reason.strip()
    return known


def run(args):
    rows = read_table()
    known = known_survivors()
    if not rows:
        print("mutant table is empty")
        return 1
    joined = set()
    if JOINED.exists():
        joined = {line.split()[0] for line in JOINED.read_text().splitlines()
                  if line.strip() and not line.startswith("#")}
    active = [row for row in rows if row["unit"] in joined]
    print(f"{len(active)} of {len(rows)} mutants belong to joined units")
    waivers = [row for row in rows if row["waiver"]]
    if len(waivers) > MAX_WAIVERS:
        print(f"{len(waivers)} waived mutants, at most {MAX_WAIVERS} allowed")
        return 1
    passed = failed = listed = 0
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for row, verdict in pool.map(run_one, active):
            note = ""
            if verdict == "killed":
                passed += 1
            elif verdict == "survived" and row["waiver"]:
                passed += 1
                note = f" (waived: {row['waiver']})"
            elif verdict == "survived" and row["id"] in known:
                listed += 1
                note = f" (known issue: {known[row['id']]})"
            else:
                failed += 1
            print(f"mutant {row['id']:>3} {row['unit']:<12} {row['test']:<16} {verdict}{note}")
    print(f"known surviving mutants: {listed}")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    draw_parser = sub.add_parser("draw")
    draw_parser.add_argument("--count", type=int, default=TOTAL)
    draw_parser.add_argument("units", nargs="*")
    run_parser = sub.add_parser("run")
    run_parser.add_argument("--jobs", type=int, default=max(1, (os.cpu_count() or 2)))
    args = parser.parse_args()
    return draw(args) if args.command == "draw" else run(args)


if __name__ == "__main__":
    sys.exit(main())
