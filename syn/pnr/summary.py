#!/usr/bin/env python3
# ============================================================================
# summary.py : layout rows by block, checked against their inputs
# ============================================================================

import argparse
import csv
import hashlib
import json
import re
import subprocess
import sys
from pathlib import Path

import fingerprint

BLOCK_KEYS = (
    "cells", "macros", "cell_area", "macro_area", "core_area", "utilization",
    "nets", "routed_nets", "async_pins",
    "setup_WC", "hold_WC", "recovery_pins_WC", "removal_pins_WC",
    "setup_BC", "hold_BC", "recovery_pins_BC", "removal_pins_BC",
)
# Given only where the corner checked at least one reset pin
RESET_KEYS = ("recovery_WC", "removal_WC", "recovery_BC", "removal_BC")
ELAPSED = re.compile(r"^Elapsed time: (?:(\d+):)?(\d+):([\d.]+)\[h:\]min:sec\. .*"
                     r"Peak memory: (\d+)KB\.$")

COLUMNS = (
    "block", "commit", "fingerprint", "origin", "flow", "openroad", "yosys",
    "cells", "macros", "area_um2", "util_pct", "routed_nets", "nets", "drc",
    "setup_wc", "hold_wc", "setup_bc", "hold_bc", "run_min", "peak_gb",
    "reset_pins", "reset_checked", "recovery_wc", "removal_wc", "recovery_bc", "removal_bc",
)
NOT_RECORDED = "not recorded"
RUN_FILE = "run.json"


class ReportError(Exception):
    pass


# ----------------------------------------------------------------------------
# Flow reports of one run
# ----------------------------------------------------------------------------
def read_block_report(path):
    if not path.is_file():
        raise ReportError(f"{path} missing")
    values = {}
    for line in path.read_text().splitlines():
        fields = line.split()
        if len(fields) != 2 or fields[0] not in BLOCK_KEYS + RESET_KEYS:
            raise ReportError(f"{path}: cannot parse '{line}'")
        try:
            values[fields[0]] = float(fields[1])
        except ValueError:
            raise ReportError(f"{path}: cannot parse '{line}'") from None
    missing = [key for key in BLOCK_KEYS if key not in values]
    if missing:
        raise ReportError(f"{path}: no {', '.join(missing)}")
    return values


def read_drc_count(path):
    if not path.is_file():
        raise ReportError(f"{path} missing")
    metrics = json.loads(path.read_text())
    key = "detailedroute__route__drc_errors"
    if key not in metrics:
        raise ReportError(f"{path}: no {key}")
    return int(metrics[key])


# Every stage log ends with one line of elapsed time and peak memory
def read_run_cost(log_dir):
    logs = sorted(log_dir.glob("[1-6]_*.log"))
    logs = [log for log in logs if not log.name.endswith(".tmp.log")]
    if not logs:
        raise ReportError(f"{log_dir}: no stage logs")
    seconds = 0.0
    peak_kb = 0
    for log in logs:
        matches = [ELAPSED.match(line) for line in log.read_text().splitlines()]
        matches = [match for match in matches if match]
        if not matches:
            raise ReportError(f"{log}: no elapsed time line")
        hours, minutes, secs, memory = matches[-1].groups()
        seconds += int(hours or 0) * 3600 + int(minutes) * 60 + float(secs)
        peak_kb = max(peak_kb, int(memory))
    return seconds, peak_kb


def run_row(pnr_dir, build, block):
    folder = pnr_dir / block
    nickname = f"{block}_{build}"
    run_file = folder / RUN_FILE
    if not run_file.is_file():
        raise ReportError(f"{run_file} missing")
    run = json.loads(run_file.read_text())
    report = read_block_report(folder / "reports/asap7" / nickname / "base/6_block.rpt")
    log_dir = folder / "logs/asap7" / nickname / "base"
    seconds, peak_kb = read_run_cost(log_dir)
    return {
        "block": block, "commit": run["commit"], "fingerprint": run["fingerprint"],
        "origin": "run", "flow": run["flow"], "openroad": run["openroad"],
        "yosys": run["yosys"], "cells": int(report["cells"]), "macros": int(report["macros"]),
        "area_um2": round(report["cell_area"] + report["macro_area"]),
        "util_pct": f"{report['utilization']:.1f}", "routed_nets": int(report["routed_nets"]),
        "nets": int(report["nets"]), "drc": read_drc_count(log_dir / "5_2_route.json"),
        "setup_wc": f"{report['setup_WC']:.1f}", "hold_wc": f"{report['hold_WC']:.1f}",
        "setup_bc": f"{report['setup_BC']:.1f}", "hold_bc": f"{report['hold_BC']:.1f}",
        "run_min": f"{seconds / 60:.1f}", "peak_gb": f"{peak_kb / 1048576:.1f}",
        "reset_pins": int(report["async_pins"]),
        "reset_checked": int(min(report[f"{check}_pins_{corner}"]
                                 for check in ("recovery", "removal") for corner in ("WC", "BC"))),
        **{key.lower(): f"{report[key]:.1f}" if key in report else "none" for key in RESET_KEYS},
    }


# ----------------------------------------------------------------------------
# Result rows
# ----------------------------------------------------------------------------
def read_rows(path):
    lines = [line for line in path.read_text().splitlines() if not line.startswith("#")]
    reader = csv.DictReader(lines, delimiter="\t")
    if tuple(reader.fieldnames or ()) != COLUMNS:
        raise ReportError(f"{path}: columns differ from {', '.join(COLUMNS)}")
    return {row["block"]: row for row in reader}


def write_rows(path, rows):
    header = [line for line in path.read_text().splitlines() if line.startswith("#")]
    with path.open("w", newline="") as handle:
        for line in header:
            handle.write(line + "\n")
        writer = csv.DictWriter(handle, fieldnames=COLUMNS, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        for row in rows.values():
            writer.writerow(row)


# The reset synchronizers of dbk_ctrl take presetn_i and core_rst_async_ni,
# which are asynchronous ports and false paths, straight into their stage
# flops (two stages each of u_apb_reset_sync, u_apb_reset_to_core and
# u_core_reset_to_apb), so those six reset pins have no timed path.
ASYNC_SYNCHRONIZER_PINS = {"dbk_ctrl": 6}


# Slacks are written to 0.1 ps, so a slack just below zero reads -0.0
def negative(text):
    return text.strip().startswith("-") or float(text) < 0


def misses(row):
    found = []
    if int(row["routed_nets"]) != int(row["nets"]):
        found.append("unrouted nets")
    if int(row["drc"]) != 0:
        found.append("DRC")
    for corner in ("wc", "bc"):
        if negative(row[f"setup_{corner}"]):
            found.append(f"setup {corner.upper()}")
        if negative(row[f"hold_{corner}"]):
            found.append(f"hold {corner.upper()}")
    if NOT_RECORDED in (row["reset_pins"], row["reset_checked"]):
        found.append("reset checks not recorded")
        return found
    unchecked = int(row["reset_pins"]) - int(row["reset_checked"])
    unchecked -= ASYNC_SYNCHRONIZER_PINS.get(row["block"], 0)
    if unchecked > 0:
        found.append(f"{unchecked} reset pins unchecked")
    for corner in ("wc", "bc"):
        for check in ("recovery", "removal"):
            value = row[f"{check}_{corner}"]
            if value == "none" and int(row["reset_pins"]) == 0:
                continue
            if value in ("none", NOT_RECORDED) or negative(value):
                found.append(f"{check} {corner.upper()}")
    return found


def judge(rows, found, blocks):
    verdicts = {}
    for block in blocks:
        row = rows.get(block)
        result = found[block]
        if isinstance(result, fingerprint.FingerprintError):
            verdicts[block] = f"FAIL: {result}"
        elif row is None:
            verdicts[block] = "no layout row"
        elif misses(row):
            verdicts[block] = "MISS: " + ", ".join(misses(row))
        elif row["fingerprint"] != result[0]:
            verdicts[block] = f"inputs changed (tree {result[0]})"
        else:
            verdicts[block] = "pass"
    return verdicts


# ----------------------------------------------------------------------------
# Fingerprints of the tree, kept for the steps of one make pnr
# ----------------------------------------------------------------------------
# make pnr fingerprints the tree once and keeps the result in a file, which
# the layouts and the closing check read. The file is trusted only while the
# layout inputs and the flow are byte for byte those it was made from.
def inputs_key(tree, build, inputs):
    digest = hashlib.sha256(build.encode() + b"\0")
    digest.update(json.dumps(fingerprint.tool_versions(), sort_keys=True).encode())
    for name in sorted(inputs):
        path = tree / name
        files = sorted(path.rglob("*")) if path.is_dir() else [path]
        for file in files:
            if file.is_file():
                digest.update(str(file.relative_to(tree)).encode() + b"\0" + file.read_bytes())
    return digest.hexdigest()


# An entry without the module names of its block is fingerprinted again
def read_kept(path, key):
    if not path.is_file():
        return {}
    kept = json.loads(path.read_text())
    if kept.get("inputs") != key:
        return {}
    return {block: (value["fingerprint"], value["inputs"], value["modules"])
            for block, value in kept["blocks"].items() if value.get("modules")}


# A block that could not be fingerprinted is tried again by the next step
def write_kept(path, key, found):
    blocks = {block: {"fingerprint": result[0], "inputs": result[1], "modules": result[2]}
              for block, result in found.items()
              if not isinstance(result, fingerprint.FingerprintError)}
    path.parent.mkdir(parents=True, exist_ok=True)
    path.write_text(json.dumps({"inputs": key, "blocks": blocks}, indent=1) + "\n")


def tree_fingerprints(blocks, build, jobs, keep=None, inputs=()):
    """Fingerprint of each block, from the kept file where it still holds."""
    tree = Path.cwd()
    if not keep:
        return fingerprint.fingerprints(tree, blocks, build, jobs)
    if not inputs:
        raise ReportError("a kept fingerprint file needs the layout inputs it stands for")
    try:
        key = inputs_key(tree, build, inputs)
    except fingerprint.FingerprintError as error:
        raise ReportError(str(error)) from None

    keep = Path(keep)
    kept = read_kept(keep, key)
    found = {block: kept[block] for block in blocks if block in kept}
    missing = [block for block in blocks if block not in found]
    if missing:
        found.update(fingerprint.fingerprints(tree, missing, build, jobs))
        write_kept(keep, key, {**kept, **found})
    return found


def tree_verdicts(args):
    """Rows, fingerprints and the verdict of each block on the tree."""
    rows = read_rows(Path(args.results))
    found = tree_fingerprints(args.blocks, args.build, args.jobs, args.keep, args.inputs.split())
    return rows, found, judge(rows, found, args.blocks)


# ----------------------------------------------------------------------------
# Coverage of dbk_top by the blocks
# ----------------------------------------------------------------------------
# Every module of dbk_top that holds logic of its own must be in the
# elaborated design of at least one block. Modules are matched by source
# name, so one laid-out instance stands for every instance of its module.
def coverage(logic, found, blocks):
    """Blocks holding each module of logic, and the reasons the check fails."""
    failures = []
    unread = [block for block in blocks
              if isinstance(found[block], fingerprint.FingerprintError) or not found[block][2]]
    if unread:
        failures.append(f"modules of {', '.join(unread)} not known")
    holders = {module: [block for block in blocks if block not in unread
                        and module in found[block][2]] for module in logic}
    missing = [module for module in sorted(logic) if not holders[module]]
    if missing:
        failures.append(f"{', '.join(missing)} in no block")
    return holders, failures


def print_coverage(logic, holders, failures):
    print()
    print("Coverage of dbk_top by the blocks")
    if isinstance(logic, fingerprint.FingerprintError):
        print(f"FAIL: {logic}")
        return
    header = f"{'Module':<24} {'Instances':>9}  Blocks"
    print(header)
    print("-" * len(header))
    for module in sorted(logic):
        held = ", ".join(holders[module]) or "none"
        print(f"{module:<24} {logic[module]:>9}  {held}")
    covered = sum(1 for module in logic if holders[module])
    result = "FAIL: " + "; ".join(failures) if failures else "pass"
    print(f"{covered} of {len(logic)} modules with logic of their own in a block: {result}")


# ----------------------------------------------------------------------------
# Commands
# ----------------------------------------------------------------------------
def start(args):
    found = tree_fingerprints([args.block], args.build, 1, args.keep,
                              args.inputs.split())[args.block]
    if isinstance(found, fingerprint.FingerprintError):
        raise ReportError(str(found))
    commit = subprocess.run(["git", "rev-parse", "--short", "HEAD"], capture_output=True,
                            text=True, check=True).stdout.strip()
    run = {"commit": commit, "fingerprint": found[0], **fingerprint.tool_versions()}
    folder = Path(args.pnr_dir) / args.block
    folder.mkdir(parents=True, exist_ok=True)
    (folder / RUN_FILE).write_text(json.dumps(run, indent=2) + "\n")
    print(f"{args.block}: commit {commit}, fingerprint {found[0]}")


def record(args):
    results = Path(args.results)
    rows = read_rows(results)
    row = run_row(Path(args.pnr_dir), args.build, args.block)
    rows[args.block] = row
    write_rows(results, rows)
    print(f"{args.block}: {'pass' if not misses(row) else 'MISS: ' + ', '.join(misses(row))}")
    sys.exit(1 if misses(row) else 0)


def brief(value):
    return "-" if value == NOT_RECORDED else value


def check(args):
    try:
        logic = fingerprint.logic_modules(Path.cwd(), args.build)
    except fingerprint.FingerprintError as error:
        logic = error
    rows, found, verdicts = tree_verdicts(args)

    header = (f"{'Block':<24} {'Commit':<8} {'Fingerprint':<17} {'Cells':>7} {'DRC':>4} "
              f"{'Setup WC':>9} {'Hold WC':>8} {'Setup BC':>9} {'Hold BC':>8} "
              f"{'Rec WC':>7} {'Rem WC':>7} {'Rec BC':>7} {'Rem BC':>7}  Result")
    print(header)
    print("-" * len(header))
    for block in args.blocks:
        row = rows.get(block)
        if row is None:
            print(f"{block:<24} {verdicts[block]}")
            continue
        print(f"{block:<24} {row['commit']:<8} {row['fingerprint']:<17} {row['cells']:>7} "
              f"{row['drc']:>4} {row['setup_wc']:>9} {row['hold_wc']:>8} {row['setup_bc']:>9} "
              f"{row['hold_bc']:>8} {brief(row['recovery_wc']):>7} {brief(row['removal_wc']):>7} "
              f"{brief(row['recovery_bc']):>7} {brief(row['removal_bc']):>7}  {verdicts[block]}")
    failed = [block for block in args.blocks if verdicts[block] != "pass"]
    print(f"{len(args.blocks) - len(failed)} passed, {len(failed)} failed")

    if isinstance(logic, fingerprint.FingerprintError):
        holders, failures = {}, [str(logic)]
    else:
        holders, failures = coverage(logic, found, args.blocks)
    print_coverage(logic, holders, failures)
    sys.exit(1 if failed or failures else 0)


def stale(args):
    _, _, verdicts = tree_verdicts(args)
    print(" ".join(block for block in args.blocks if verdicts[block] != "pass"))


def keep_options(command):
    command.add_argument("--keep", help="file of fingerprints kept across the steps of make pnr")
    command.add_argument("--inputs", default="", help="layout inputs that the kept file stands for")


def main():
    parser = argparse.ArgumentParser(description="Layout rows by block")
    commands = parser.add_subparsers(dest="command", required=True)

    command = commands.add_parser("start", help="record commit, fingerprint and versions")
    command.add_argument("pnr_dir")
    command.add_argument("build")
    command.add_argument("block")
    keep_options(command)
    command.set_defaults(run=start)

    command = commands.add_parser("record", help="write the row of a finished run")
    command.add_argument("pnr_dir")
    command.add_argument("build")
    command.add_argument("block")
    command.add_argument("results")
    command.set_defaults(run=record)

    for name, action in (("check", check), ("stale", stale)):
        command = commands.add_parser(name)
        command.add_argument("build")
        command.add_argument("results")
        command.add_argument("blocks", nargs="+")
        command.add_argument("--jobs", type=int, default=4)
        keep_options(command)
        command.set_defaults(run=action)

    args = parser.parse_args()
    try:
        args.run(args)
    except (ReportError, json.JSONDecodeError) as error:
        sys.exit(f"FAIL: {error}")


if __name__ == "__main__":
    main()
