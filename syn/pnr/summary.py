#!/usr/bin/env python3
# ============================================================================
# summary.py : layout results per block from the flow reports
# ============================================================================

import json
import re
import sys
from pathlib import Path

BLOCK_KEYS = (
    "cells", "macros", "cell_area", "macro_area", "core_area", "utilization",
    "nets", "routed_nets", "setup_WC", "hold_WC", "setup_BC", "hold_BC",
)
ELAPSED = re.compile(r"^Elapsed time: (?:(\d+):)?(\d+):([\d.]+)\[h:\]min:sec\. .*"
                     r"Peak memory: (\d+)KB\.$")


class ReportError(Exception):
    pass


def read_block_report(path):
    if not path.is_file():
        raise ReportError(f"{path} missing")
    values = {}
    for line in path.read_text().splitlines():
        fields = line.split()
        if len(fields) != 2 or fields[0] not in BLOCK_KEYS:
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


# Every stage log ends with one line of elapsed time and peak memory.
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


def summarize(pnr_dir, build, block):
    folder = pnr_dir / block
    nickname = f"{block}_{build}"
    commit_file = folder / "commit.txt"
    if not commit_file.is_file():
        raise ReportError(f"{commit_file} missing")
    row = read_block_report(folder / "reports/asap7" / nickname / "base/6_block.rpt")
    log_dir = folder / "logs/asap7" / nickname / "base"
    row["drc"] = read_drc_count(log_dir / "5_2_route.json")
    row["seconds"], row["peak_kb"] = read_run_cost(log_dir)
    row["commit"] = commit_file.read_text().strip()
    return row


def misses(row):
    found = []
    if row["routed_nets"] != row["nets"]:
        found.append("unrouted nets")
    if row["drc"] != 0:
        found.append("DRC")
    for corner in ("WC", "BC"):
        if row[f"setup_{corner}"] < 0:
            found.append(f"setup {corner}")
        if row[f"hold_{corner}"] < 0:
            found.append(f"hold {corner}")
    return found


def main():
    if len(sys.argv) < 4:
        sys.exit("usage: summary.py <pnr folder> <build> <block>...")
    pnr_dir = Path(sys.argv[1])
    build = sys.argv[2]
    failed = False

    header = (f"{'Block':<20} {'Commit':<9} {'Cells':>7} {'Macros':>6} {'Area um2':>9} "
              f"{'Util %':>6} {'Routed/nets':>13} {'DRC':>4} {'Setup WC':>9} {'Hold WC':>8} "
              f"{'Setup BC':>9} {'Hold BC':>8} {'Run min':>7} {'Peak GB':>7}  Result")
    print(header)
    print("-" * len(header))
    for block in sys.argv[3:]:
        try:
            row = summarize(pnr_dir, build, block)
        except (ReportError, json.JSONDecodeError) as error:
            print(f"{block:<20} FAIL: {error}")
            failed = True
            continue
        found = misses(row)
        failed = failed or bool(found)
        routed = f"{int(row['routed_nets'])}/{int(row['nets'])}"
        area = row["cell_area"] + row["macro_area"]
        print(f"{block:<20} {row['commit']:<9} {int(row['cells']):>7} {int(row['macros']):>6} "
              f"{area:>9.0f} {row['utilization']:>6.1f} {routed:>13} {row['drc']:>4} "
              f"{row['setup_WC']:>9.1f} {row['hold_WC']:>8.1f} {row['setup_BC']:>9.1f} "
              f"{row['hold_BC']:>8.1f} {row['seconds'] / 60:>7.1f} "
              f"{row['peak_kb'] / 1048576:>7.1f}  {'MISS: ' + ', '.join(found) if found else 'pass'}")
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
