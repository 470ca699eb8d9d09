#!/usr/bin/env python3
# ============================================================================
# memory_budget.py : start heavy jobs within a shared memory budget
# ============================================================================
"""Run a command once its memory share fits into the budget.

    memory_budget.py GB command [argument ...]

Every heavy job of a run (model builds, proofs, mutant checks) names the
memory that it needs at most. The jobs of one build folder share the ledger in
MEMORY_POOL, and a job starts when the shares of the running jobs and its own
add up to no more than MEMORY_BUDGET gigabytes (12 unless set). The command takes over the
process, so its share is released when it exits, however it ends.

Jobs start in the order in which they asked, but a later job that fits may
start ahead of an earlier one that does not. Once a job has waited for
BACKFILL_SECONDS, no later job starts ahead of it, so that a large job cannot
be held back for good by a stream of small ones. A job larger than the whole
budget starts when nothing else runs.

A step that runs beside others in the background can leave part of the
budget to the rest: the jobs of its group (MEMORY_GROUP) start only while
their shares together stay MEMORY_GROUP_RESERVE gigabytes below the budget.
A job that waits long holds back only later jobs of its own group and those
of no group, so that the background cannot hold back the foreground.
"""

import contextlib
import fcntl
import itertools
import os
import sys
import time
from pathlib import Path

# Twelve gigabytes of shares leave room for the tests, make and the scripts
# beside them on a machine of 24 GB that other work shares
DEFAULT_BUDGET = 12
POLL_SECONDS = 0.5
BACKFILL_SECONDS = 120
HELD = "MEMORY_HELD"
_tokens = itertools.count(1)


def start_time(pid):
    """Start time of a process, which tells a reused process id apart."""
    try:
        text = Path(f"/proc/{pid}/stat").read_text()
    except OSError:
        return None
    return text[text.rfind(")") + 2:].split()[19]


def gigabytes_of(name, default):
    value = os.environ.get(name) or str(default)
    try:
        gigabytes = float(value)
    except ValueError:
        sys.exit(f"memory_budget: {name} must give gigabytes, not '{value}'")
    if gigabytes < 0:
        sys.exit(f"memory_budget: {name} must not be negative")
    return gigabytes


def limits():
    """Budget, group and the group's part of the budget."""
    total = gigabytes_of("MEMORY_BUDGET", DEFAULT_BUDGET)
    if total == 0:
        sys.exit("memory_budget: MEMORY_BUDGET must be positive")
    group = os.environ.get("MEMORY_GROUP") or "-"
    reserve = gigabytes_of("MEMORY_GROUP_RESERVE", 0) if group != "-" else 0
    return total, group, total - reserve


def pool():
    folder = os.environ.get("MEMORY_POOL")
    if not folder:
        sys.exit("memory_budget: MEMORY_POOL must name the ledger folder")
    path = Path(folder)
    path.mkdir(parents=True, exist_ok=True)
    return path


# ----------------------------------------------------------------------------
# Ledger
# ----------------------------------------------------------------------------
# One line per job: process id, its start time, token, gigabytes, state, the
# time at which it asked and its group. Lines of processes that have exited are dropped
# on every read.
def read_ledger(path):
    entries = []
    if path.exists():
        for line in path.read_text().splitlines():
            fields = line.split()
            if len(fields) != 7:
                continue
            pid, started, token, gigabytes, state, asked, group = fields
            if start_time(pid) != started:
                continue
            entries.append({"pid": pid, "started": started, "token": token,
                            "gigabytes": float(gigabytes), "state": state,
                            "asked": float(asked), "group": group})
    return entries


def write_ledger(path, entries):
    lines = [f"{entry['pid']} {entry['started']} {entry['token']} {entry['gigabytes']:g} "
             f"{entry['state']} {entry['asked']:.3f} {entry['group']}" for entry in entries]
    temporary = path.with_suffix(".new")
    temporary.write_text("".join(line + "\n" for line in lines))
    temporary.replace(path)


@contextlib.contextmanager
def locked(folder):
    with open(folder / "lock", "w") as handle:
        fcntl.flock(handle, fcntl.LOCK_EX)
        try:
            yield folder / "ledger"
        finally:
            fcntl.flock(handle, fcntl.LOCK_UN)


def acquire(gigabytes, folder):
    """Queue a share for this process and wait until it runs. Returns its token."""
    total, group, part = limits()
    pid = str(os.getpid())
    token = f"{pid}.{next(_tokens)}"
    request = {"pid": pid, "started": start_time(pid), "token": token,
               "gigabytes": gigabytes, "state": "waiting", "asked": time.time(),
               "group": group}
    while True:
        with locked(folder) as ledger:
            entries = read_ledger(ledger)
            mine = next((entry for entry in entries if entry["token"] == token), None)
            if mine is None:
                mine = dict(request)
                entries.append(mine)
            running = [entry for entry in entries if entry["state"] == "running"]
            used = sum(entry["gigabytes"] for entry in running)
            grouped = sum(entry["gigabytes"] for entry in running
                          if group != "-" and entry["group"] == group)
            earlier = [entry for entry in entries
                       if entry["state"] == "waiting" and entry["asked"] < mine["asked"]]
            held_back = any(time.time() - entry["asked"] > BACKFILL_SECONDS
                            for entry in earlier if entry["group"] in ("-", group))
            fits = (used + gigabytes <= total or (not running and not earlier)) \
                and (grouped + gigabytes <= part or grouped == 0)
            if fits and not held_back:
                mine["state"] = "running"
                write_ledger(ledger, entries)
                return token
            write_ledger(ledger, entries)
        time.sleep(POLL_SECONDS)


def release(token, folder):
    with locked(folder) as ledger:
        entries = [entry for entry in read_ledger(ledger) if entry["token"] != token]
        write_ledger(ledger, entries)


@contextlib.contextmanager
def reserve(gigabytes):
    """Hold a share while the block runs."""
    if os.environ.get(HELD):
        yield
        return
    folder = pool()
    token = acquire(gigabytes, folder)
    try:
        yield
    finally:
        release(token, folder)


# ----------------------------------------------------------------------------
# Command line
# ----------------------------------------------------------------------------
def main():
    if len(sys.argv) < 3:
        sys.exit("usage: memory_budget.py GB command [argument ...]")
    try:
        gigabytes = float(sys.argv[1])
    except ValueError:
        sys.exit(f"memory_budget: '{sys.argv[1]}' is not a size in gigabytes")
    command = sys.argv[2:]

    # A command inside a held share runs at once, so that nested jobs cannot
    # wait on their own parent
    if not os.environ.get(HELD):
        acquire(gigabytes, pool())
        os.environ[HELD] = "1"
    try:
        os.execvp(command[0], command)
    except OSError as error:
        sys.exit(f"memory_budget: cannot run {command[0]}: {error}")


if __name__ == "__main__":
    main()
