# ============================================================================
# logs.py : readers for the top-level run logs
# ============================================================================

import os
from array import array
from dataclasses import dataclass, field

import numpy as np

LOG_FILES = ("meta.txt", "timing.log", "links.log", "apb.log", "reset.log",
             "out.log", "ro.log")

OUT_WORDS = 36

# Without a setup cycle in apb.log, an access is taken to reach the core at most
# this long before PREADY: eight pclk cycles plus the bridge synchronizers.
APB_WINDOW      = 64
APB_PCLK_CYCLES = 8
APB_CORE_CYCLES = 32


class LogError(Exception):
    pass


@dataclass
class Transfer:
    cycle: int
    write: bool
    addr: int
    data: int
    strb: int
    err: str
    setup: int
    line: int
    rdata: int = None
    setup_logged: bool = False


@dataclass
class RunLogs:
    meta: dict = field(default_factory=dict)
    timing: dict = field(default_factory=dict)
    link_cycles: np.ndarray = None
    link_lanes: np.ndarray = None
    link_words: list = None
    apb: list = field(default_factory=list)
    resets: list = field(default_factory=list)
    out_cycles: list = field(default_factory=list)
    out_frames: list = field(default_factory=list)
    ro_words: list = field(default_factory=list)
    end_cycle: int = 0
    end_known: bool = False


def _lines(path):
    with open(path, encoding="ascii") as handle:
        for number, text in enumerate(handle, start=1):
            text = text.strip()
            if text:
                yield number, text


def _hex(token, digits, where):
    if len(token) != digits:
        raise LogError(f"{where}: expected {digits} hex digits, got '{token}'")
    return int(token, 16)


def _dec(token, where):
    if not token.isdigit():
        raise LogError(f"{where}: expected a decimal number, got '{token}'")
    return int(token)


# ----------------------------------------------------------------------------
# Individual files
# ----------------------------------------------------------------------------
def read_meta(path):
    meta = {}
    for number, text in _lines(path):
        if "=" not in text:
            raise LogError(f"meta.txt:{number}: no '=' in '{text}'")
        key, value = text.split("=", 1)
        meta[key.strip()] = value.strip()
    return meta


def read_timing(path):
    timing = {}
    for number, text in _lines(path):
        where = f"timing.log:{number}"
        tokens = text.split()
        if len(tokens) != 5 or any(t not in "01" for t in tokens[1:]):
            raise LogError(f"{where}: cannot parse '{text}'")
        cycle = _dec(tokens[0], where)
        if cycle in timing:
            raise LogError(f"{where}: cycle {cycle} listed twice")
        timing[cycle] = tuple(int(t) for t in tokens[1:])
    return timing


def read_links(path):
    cycles = array("q")
    lanes = array("q")
    words = []
    with open(path, encoding="ascii") as handle:
        for number, text in enumerate(handle, start=1):
            tokens = text.split()
            if not tokens:
                continue
            if len(tokens) != 3 or len(tokens[2]) != 16:
                raise LogError(f"links.log:{number}: cannot parse '{text.strip()}'")
            try:
                cycles.append(int(tokens[0]))
                lanes.append(int(tokens[1]))
                words.append(int(tokens[2], 16))
            except ValueError as error:
                raise LogError(f"links.log:{number}: {error}") from error
    return np.frombuffer(cycles, dtype=np.int64), np.frombuffer(lanes, dtype=np.int64), words


def read_apb(path, default_window):
    """A completed write carries the PRDATA seen with PREADY after its error field."""
    transfers = []
    for number, text in _lines(path):
        where = f"apb.log:{number}"
        tokens = text.split()
        if len(tokens) < 6 or tokens[1] not in ("R", "W"):
            raise LogError(f"{where}: cannot parse '{text}'")
        if tokens[5] not in ("0", "1", "A"):
            raise LogError(f"{where}: error field '{tokens[5]}' is not 0, 1 or A")
        write = tokens[1] == "W"
        fields = 7 if write and tokens[5] != "A" else 6
        if len(tokens) not in (fields, fields + 1):
            raise LogError(f"{where}: cannot parse '{text}'")
        cycle = _dec(tokens[0], where)
        data = _hex(tokens[3], 8, where)
        rdata = None
        if fields == 7:
            rdata = _hex(tokens[6], 8, where)
        elif not write and tokens[5] != "A":
            rdata = data
        setup_logged = len(tokens) == fields + 1
        if setup_logged:
            setup = _dec(tokens[fields], where)
        else:
            setup = max(0, cycle - default_window)
        transfers.append(
            Transfer(cycle=cycle,
                     write=write,
                     addr=_hex(tokens[2], 5, where),
                     data=data,
                     strb=_hex(tokens[4], 1, where),
                     err=tokens[5],
                     setup=min(setup, cycle),
                     line=number,
                     rdata=rdata,
                     setup_logged=setup_logged))
    return transfers


def read_resets(path):
    events = []
    for number, text in _lines(path):
        where = f"reset.log:{number}"
        tokens = text.split()
        if (len(tokens) != 3 or tokens[1] not in ("core", "apb")
                or tokens[2] not in ("assert", "release")):
            raise LogError(f"{where}: cannot parse '{text}'")
        events.append((_dec(tokens[0], where), tokens[1], tokens[2]))
    return events


def read_out(path):
    cycles = []
    frames = []
    for number, text in _lines(path):
        where = f"out.log:{number}"
        tokens = text.split()
        if len(tokens) != OUT_WORDS + 1:
            raise LogError(f"{where}: {len(tokens) - 1} words instead of {OUT_WORDS}")
        cycles.append(_dec(tokens[0], where))
        frames.append([_hex(t, 16, where) for t in tokens[1:]])
    return cycles, frames


def read_ro(path):
    words = []
    for number, text in _lines(path):
        where = f"ro.log:{number}"
        tokens = text.split()
        if len(tokens) != 3 or tokens[2] not in ("0", "1"):
            raise LogError(f"{where}: cannot parse '{text}'")
        words.append((_dec(tokens[0], where), _hex(tokens[1], 16, where), tokens[2] == "1"))
    return words


def default_apb_window(meta):
    """Core cycles from PSEL to PREADY that an access can take at most."""
    if "apb_window" in meta:
        return int(meta["apb_window"])
    try:
        ratio = int(meta["pclk_period_ps"]) / int(meta["clk_period_ps"])
    except (KeyError, ValueError, ZeroDivisionError):
        return APB_WINDOW
    return max(APB_WINDOW, int(APB_PCLK_CYCLES * ratio) + APB_CORE_CYCLES)


# ----------------------------------------------------------------------------
# Whole run
# ----------------------------------------------------------------------------
def read_run(rundir):
    missing = [name for name in LOG_FILES if not os.path.isfile(os.path.join(rundir, name))]
    if missing:
        raise LogError("missing log files: " + ", ".join(missing))

    def path(name):
        return os.path.join(rundir, name)

    logs = RunLogs()
    logs.meta = read_meta(path("meta.txt"))
    window = default_apb_window(logs.meta)
    logs.timing = read_timing(path("timing.log"))
    logs.link_cycles, logs.link_lanes, logs.link_words = read_links(path("links.log"))
    logs.apb = read_apb(path("apb.log"), window)
    logs.resets = read_resets(path("reset.log"))
    logs.out_cycles, logs.out_frames = read_out(path("out.log"))
    logs.ro_words = read_ro(path("ro.log"))

    if "end_cycle" in logs.meta:
        logs.end_cycle = int(logs.meta["end_cycle"])
        logs.end_known = True
    else:
        seen = [0]
        seen += [max(logs.timing)] if logs.timing else []
        seen += [int(logs.link_cycles[-1])] if len(logs.link_cycles) else []
        seen += [t.cycle for t in logs.apb[-1:]]
        seen += [c + 8 for c in logs.out_cycles[-1:]]
        seen += [w[0] for w in logs.ro_words[-1:]]
        logs.end_cycle = max(seen)
    return logs
