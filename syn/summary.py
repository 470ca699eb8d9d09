#!/usr/bin/env python3
# ============================================================================
# summary.py : cell counts and slack of one synthesis run
# ============================================================================

import re
import sys
from pathlib import Path

CORNERS = ("slow", "fast")
MACROS = ("fakeram7_256x256", "fakeram7_64x256", "fakeregfile_64x64")
SEQ_PREFIXES = ("DFF", "DHL", "DLL")


def fail(message):
    print(f"synth: FAILED, {message}")
    sys.exit(1)


# ----------------------------------------------------------------------------
# Cell statistics
# ----------------------------------------------------------------------------
def parse_stat(path):
    modules = {}
    name = None
    in_cells = False
    for line in path.read_text().splitlines():
        header = re.match(r"^=== (.+) ===$", line)
        if header:
            name = header.group(1)
            modules[name] = {}
            in_cells = False
            continue
        if name is None:
            continue
        if re.match(r"^\s*\d+\s+(?:[\d.eE+-]+\s+)?cells\s*$", line):
            in_cells = True
            continue
        if in_cells:
            cell = re.match(r"^\s*(\d+)\s+(?:[\d.eE+-]+\s+)?(\S+)\s*$", line)
            if cell and cell.group(2) != "submodules":
                modules[name][cell.group(2)] = int(cell.group(1))
            elif cell:
                continue
            else:
                in_cells = False
    return modules


def flatten_counts(modules, name, cache):
    if name in cache:
        return cache[name]
    totals = {}
    for cell, count in modules[name].items():
        if cell in modules:
            for leaf, leaf_count in flatten_counts(modules, cell, cache).items():
                totals[leaf] = totals.get(leaf, 0) + count * leaf_count
        else:
            totals[cell] = totals.get(cell, 0) + count
    cache[name] = totals
    return totals


def split_counts(totals):
    macros = {m: totals.get(m, 0) for m in MACROS}
    cells = sum(c for k, c in totals.items() if k not in MACROS)
    flops = sum(c for k, c in totals.items() if k.startswith(SEQ_PREFIXES))
    return cells, flops, macros


# ----------------------------------------------------------------------------
# Timing summaries
# ----------------------------------------------------------------------------
def parse_timing(path):
    result = {"max_wns": None, "min_wns": None, "max_path": [], "min_path": []}
    for line in path.read_text().splitlines():
        fields = line.split()
        if not fields:
            continue
        if fields[0] in ("max_wns", "min_wns"):
            result[fields[0]] = float(fields[1])
        elif fields[0] in ("max_path", "min_path"):
            result[fields[0]].append(" ".join(fields[1:]))
        elif fields[0] in ("max_paths", "min_paths", "corner"):
            continue
        else:
            fail(f"unparsed line in {path.name}: {line}")
    return result


def main():
    out_dir = Path(sys.argv[1])
    stat_path = out_dir / "stat.txt"
    if not stat_path.is_file():
        fail(f"{stat_path} missing")
    modules = parse_stat(stat_path)
    top = sys.argv[2] if len(sys.argv) > 2 else None
    if not modules or (top and top not in modules):
        fail(f"no statistics for {top} in {stat_path}")
    top = top or next(iter(modules))

    # Cells of the top and of each module it instantiates, submodules included
    cache = {}
    print(f"{'module':48s} {'cells':>9s} {'buffers':>9s} {'flops':>9s}  macros")
    units = [top] + sorted(c for c in modules[top] if c in modules)
    for name in units:
        totals = flatten_counts(modules, name, cache)
        cells, flops, macros = split_counts(totals)
        buffers = sum(c for k, c in totals.items() if k.startswith("BUF"))
        macro_text = " ".join(f"{m}={c}" for m, c in macros.items() if c)
        print(f"{name:48s} {cells:9d} {buffers:9d} {flops:9d}  {macro_text}")

    # Slack per corner
    problems = []
    for corner in CORNERS:
        path = out_dir / f"timing_{corner}.txt"
        if not path.is_file():
            fail(f"{path} missing")
        timing = parse_timing(path)
        setup_path = out_dir / f"check_setup_{corner}.txt"
        if not setup_path.is_file():
            fail(f"{setup_path} missing")
        setup_text = setup_path.read_text().strip()
        if setup_text:
            print(setup_text)
            problems.append(f"constraint warnings at the {corner} corner")
        for check, label in (("max", "setup"), ("min", "hold")):
            wns = timing[f"{check}_wns"]
            if wns is None:
                fail(f"no {label} paths timed at the {corner} corner")
            print(f"{corner:5s} {label:5s} worst slack {wns:8.1f} ps")
            for text in timing[f"{check}_path"][:3]:
                print(f"      {text}")
            if wns < 0:
                problems.append(f"negative {label} slack at the {corner} corner")

    if problems:
        fail(", ".join(problems))
    print("synth: PASSED, no negative setup or hold slack")


if __name__ == "__main__":
    main()
