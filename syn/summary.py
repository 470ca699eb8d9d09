#!/usr/bin/env python3
# ============================================================================
# summary.py : cell counts, slack, run time and memory of a synthesis
# ============================================================================

import re
import sys
from pathlib import Path

CORNERS = ("slow", "fast")
MACROS = ("fakeram7_256x256", "fakeram7_64x256", "fakeregfile_64x64")
SEQ_PREFIXES = ("DFF", "DHL", "DLL")

# Pre-layout setup slack at the slow corner must leave a fifth of the 2778 ps
# period for wires. Hold is only reported, because it is closed after clock
# tree synthesis and signed off in layout.
PERIOD_PS = 2778.0
SLOW_SETUP_MARGIN_PS = 0.2 * PERIOD_PS


def fail(message):
    print(f"synth: FAILED, {message}")
    sys.exit(1)


def need(path):
    if not path.is_file():
        fail(f"{path} missing")
    return path


# ----------------------------------------------------------------------------
# Cell statistics
# ----------------------------------------------------------------------------
def parse_stat(path):
    modules = {}
    name = None
    in_cells = False
    for line in need(path).read_text().splitlines():
        header = re.match(r"^=== (.+) ===$", line)
        if header:
            name = header.group(1)
            modules[name] = {}
            in_cells = False
            continue
        if name is None:
            continue
        # A module of instances only has a submodule list and no cell line
        if re.match(r"^\s*\d+\s+(?:[\d.eE+-]+\s+)?(?:cells|- submodules)\s*$", line):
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


def netlist_counts(folder, top, skip=()):
    """Leaf cell counts of one netlist, leaving out black-box cells."""
    modules = parse_stat(folder / "stat.txt")
    if top not in modules:
        fail(f"no statistics for {top} in {folder / 'stat.txt'}")
    totals = flatten_counts(modules, top, {})
    return {k: c for k, c in totals.items() if k not in skip}


def split_counts(totals):
    macros = {m: totals.get(m, 0) for m in MACROS}
    cells = sum(c for k, c in totals.items() if k not in MACROS)
    flops = sum(c for k, c in totals.items() if k.startswith(SEQ_PREFIXES))
    buffers = sum(c for k, c in totals.items() if k.startswith("BUF"))
    return cells, buffers, flops, macros


def stat_top(folder):
    """Name of the top module of a unit run, the last module in its report."""
    names = list(parse_stat(folder / "stat.txt"))
    if not names:
        fail(f"no modules in {folder / 'stat.txt'}")
    tops = [n for n in names if "$dbk_top." in n and n.count(".") == 1]
    if len(tops) != 1:
        fail(f"cannot tell the unit module in {folder / 'stat.txt'}")
    return tops[0]


# ----------------------------------------------------------------------------
# Run time and memory
# ----------------------------------------------------------------------------
def parse_time(path):
    seconds = None
    peak_kb = None
    for line in need(path).read_text().splitlines():
        line = line.strip()
        if line.startswith("Elapsed (wall clock) time"):
            clock = line.split(": ", 1)[1].split(":")
            seconds = 0.0
            for part in clock:
                seconds = seconds * 60 + float(part)
        elif line.startswith("Maximum resident set size"):
            peak_kb = int(line.split(": ", 1)[1])
        elif line.startswith("Exit status") and line.split(": ", 1)[1] != "0":
            fail(f"{path} records a failed step")
    if seconds is None or peak_kb is None:
        fail(f"no run time or peak memory in {path}")
    return seconds, peak_kb


# ----------------------------------------------------------------------------
# Timing summaries
# ----------------------------------------------------------------------------
def parse_timing(path):
    result = {"max_wns": None, "min_wns": None, "max_path": [], "min_path": []}
    for line in need(path).read_text().splitlines():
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


def report_timing(sta_dir, label, out):
    problems = []
    setup_text = need(sta_dir / "check_setup.txt").read_text().strip()
    if setup_text:
        out(setup_text)
        problems.append(f"constraint warnings in {label}")
    for corner in CORNERS:
        timing = parse_timing(sta_dir / f"timing_{corner}.txt")
        for check, name in (("max", "setup"), ("min", "hold")):
            wns = timing[f"{check}_wns"]
            if wns is None:
                fail(f"no {name} paths timed at the {corner} corner in {label}")
            out(f"{label} {corner:5s} {name:5s} worst slack {wns:8.1f} ps")
            for text in timing[f"{check}_path"][:3]:
                out(f"      {text}")
            if check == "min":
                if wns < 0:
                    out("      hold not met before layout, signed off by make pnr")
                continue
            floor = SLOW_SETUP_MARGIN_PS if corner == "slow" else 0.0
            if wns < floor:
                problems.append(f"setup slack {wns:.1f} ps below {floor:.1f} ps at the "
                                f"{corner} corner in {label}")
    return problems


def report_boundaries(path, insts, out):
    seen = set()
    out("unit outputs: bits, source and sink delay of the worst bit (ps), "
        "worst slack (ps), rule")
    exceptions = []
    for line in need(path).read_text().splitlines():
        fields = line.split()
        if len(fields) != 8 or fields[0] != "boundary" or \
                fields[7] not in ("within", "exception"):
            fail(f"unparsed line in {path.name}: {line}")
        try:
            int(fields[3])
            [float(f) for f in fields[4:7]]
        except ValueError:
            fail(f"unparsed line in {path.name}: {line}")
        seen.add(fields[1])
        out("  " + " ".join(fields[1:]))
        if fields[7] == "exception":
            exceptions.append(f"{fields[1]}.{fields[2]}")
    for inst in insts:
        if inst not in seen:
            fail(f"no boundary line for {inst}")
    out(f"boundary exceptions: {', '.join(exceptions) if exceptions else 'none'}")


# ----------------------------------------------------------------------------
# Main
# ----------------------------------------------------------------------------
def main():
    args = sys.argv[1:]
    alone = bool(args) and args[0] == "--alone"
    if alone:
        args = args[1:]
    if len(args) < 2:
        fail("usage: summary.py [--alone] <build folder> <instance>...")
    build = Path(args[0])
    insts = args[1:]
    lines = []

    def out(text):
        print(text)
        lines.append(text)

    # Cells per unit, the glue logic of dbk_top and the whole
    header = (f"{'unit':16s} {'cells':>10s} {'buffers':>9s} {'flops':>9s} "
              f"{'min':>6s} {'GB':>5s}  macros")
    out(header)
    whole = {}
    seconds = 0.0
    peak_kb = 0
    unit_modules = set()
    for inst in insts:
        folder = build / inst
        top = stat_top(folder)
        unit_modules.add(top)
        totals = netlist_counts(folder, top)
        for cell, count in totals.items():
            whole[cell] = whole.get(cell, 0) + count
        cells, buffers, flops, macros = split_counts(totals)
        text = " ".join(f"{m}={c}" for m, c in macros.items() if c)
        step_s, step_kb = parse_time(folder / "time_synth.txt")
        out(f"{inst:16s} {cells:10d} {buffers:9d} {flops:9d} "
            f"{step_s / 60:6.1f} {step_kb / 1048576:5.1f}  {text}")
        seconds += step_s
        peak_kb = max(peak_kb, step_kb)

    problems = []
    if alone:
        for inst in insts:
            problems += report_timing(build / inst / "sta", inst, out)
            parse_time(build / inst / "sta" / "time_sta.txt")
    else:
        top_dir = build / "top"
        glue = netlist_counts(top_dir, "dbk_top", skip=unit_modules)
        for cell, count in glue.items():
            whole[cell] = whole.get(cell, 0) + count
        cells, buffers, flops, macros = split_counts(glue)
        out(f"{'dbk_top glue':16s} {cells:10d} {buffers:9d} {flops:9d}")
        cells, buffers, flops, macros = split_counts(whole)
        text = " ".join(f"{m}={c}" for m, c in macros.items() if c)
        out(f"{'whole build':16s} {cells:10d} {buffers:9d} {flops:9d}  {text}")

        for step in (build / "time_elab.txt", top_dir / "time_synth.txt",
                     build / "sta" / "time_sta_slow.txt",
                     build / "sta" / "time_sta_fast.txt"):
            step_s, step_kb = parse_time(step)
            seconds += step_s
            peak_kb = max(peak_kb, step_kb)
            out(f"step {step.parent.name}/{step.name}: {step_s / 60:.1f} min, "
                f"{step_kb / 1048576:.1f} GB")
        out(f"run time, all steps one after another: {seconds / 60:.1f} min, "
            f"peak memory of one step: {peak_kb / 1048576:.1f} GB")
        problems += report_timing(build / "sta", "dbk_top", out)
        report_boundaries(build / "sta" / "boundary.txt", insts, out)

    (build / ("summary_alone.txt" if alone else "summary.txt")).write_text(
        "\n".join(lines) + "\n")
    if problems:
        fail(", ".join(problems))
    print(f"synth: PASSED, setup slack at least {SLOW_SETUP_MARGIN_PS:.1f} ps (slow) and 0 ps (fast), "
          "hold reported only")


if __name__ == "__main__":
    main()
