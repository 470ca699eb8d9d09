# ============================================================================
# cases.py : directed tower cases against the compared frames
# ============================================================================

from bisect import bisect_right
from dataclasses import dataclass

import numpy as np

from config import ET_SAT, TOWERS_PER_LANE
from logs import LogError
from trigger import unpack_lanes

CASE_LOG = "cases.log"
CASE_META = "cases"

# Rules on the objects and flags that the model finds for a case
RULES = {
    "one_each":   "exactly one cluster and one jet",
    "no_cluster": "no cluster",
    "no_object":  "no cluster and no jet",
    "sat_object": "an object with its sat bit",
    "sat_sums":   "ET, Ex and Ey flags set",
}


@dataclass
class DirectedCase:
    first: int
    last: int
    name: str
    rule: str
    towers: dict
    line: int


def read_cases(path, build):
    """Cases in log order, each with its crossing window and {(eta, phi): (em, had)}."""
    cases = []
    with open(path, encoding="ascii") as handle:
        for number, text in enumerate(handle, start=1):
            fields = text.split()
            if not fields:
                continue
            where = f"{CASE_LOG}:{number}"
            if len(fields) < 4 or not fields[0].isdigit() or not fields[1].isdigit():
                raise LogError(f"{where}: expected 'first last name rule towers...'")
            first, last, name, rule = int(fields[0]), int(fields[1]), fields[2], fields[3]
            if rule not in RULES:
                raise LogError(f"{where}: unknown rule '{rule}'")
            if last < first or (cases and first <= cases[-1].last):
                raise LogError(f"{where}: window {first}..{last} is empty or overlaps the one "
                               f"before")
            towers = {}
            for token in fields[4:]:
                parts = token.split(":")
                if len(parts) != 4 or not all(part.isdigit() for part in parts):
                    raise LogError(f"{where}: tower '{token}' is not eta:phi:em:had")
                eta, phi, em, had = (int(part) for part in parts)
                if eta >= build.eta or phi >= build.phi or em > ET_SAT or had > ET_SAT \
                        or (eta, phi) in towers:
                    raise LogError(f"{where}: tower '{token}' is outside the array, out of "
                                   f"range or repeated")
                towers[(eta, phi)] = (em, had)
            if not towers:
                raise LogError(f"{where}: case {name} has no tower")
            cases.append(DirectedCase(first, last, name, rule, towers, number))
    return cases


def object_text(objects):
    return " ".join(f"{o.et}@{o.eta},{o.phi}{'s' if o.sat else ''}" for o in objects) or "-"


def rule_met(rule, result):
    sums = result.sums
    if rule == "one_each":
        return len(result.clusters) == 1 and len(result.jets) == 1
    if rule == "no_cluster":
        return not result.clusters
    if rule == "no_object":
        return not result.clusters and not result.jets
    if rule == "sat_object":
        return any(o.sat for o in result.clusters + result.jets)
    return bool(sums.et_flag and sums.ex_flag and sums.ey_flag)


class CaseCheck:
    """Every crossing inside the window of a case must be compared, carry exactly
    the case's towers on live lanes, and give objects that meet the case's rule."""

    def __init__(self, build, cases):
        self.build = build
        self.cases = cases
        self.starts = [case.first for case in cases]
        self.seen = {}
        self.lines = []
        self.failures = []

    def find(self, cycle):
        index = bisect_right(self.starts, cycle) - 1
        if index >= 0 and cycle <= self.cases[index].last:
            return self.cases[index]
        return None

    def record(self, crossing, words, failed, result):
        """Raw towers of the live lanes and the model result of one compared crossing."""
        if self.find(crossing.cycle) is None:
            return
        live = [None if failed >> lane & 1 else frame for lane, frame in enumerate(words)]
        em, had = unpack_lanes(self.build, live)
        shape = (self.build.phi, self.build.eta)
        self.seen[crossing.cycle] = (crossing, em.reshape(shape).T, had.reshape(shape).T,
                                     failed, result)

    def towers_differ(self, case, em, had, failed):
        """First directed tower that is missing or changed, or other tower that is not 0."""
        for (eta, phi), (want_em, want_had) in sorted(case.towers.items()):
            lane = (phi * self.build.eta + eta) // TOWERS_PER_LANE
            if failed >> lane & 1:
                return f"tower eta {eta} phi {phi} is on lane {lane}, which failed"
            if (em[eta, phi], had[eta, phi]) != (want_em, want_had):
                return (f"tower eta {eta} phi {phi} is {em[eta, phi]}/{had[eta, phi]}, "
                        f"{want_em}/{want_had} expected")
        pattern = np.zeros(em.shape, dtype=bool)
        for eta, phi in case.towers:
            pattern[eta, phi] = True
        stray = np.argwhere(~pattern & ((em != 0) | (had != 0)))
        if len(stray):
            eta, phi = (int(index) for index in stray[0])
            return f"tower eta {eta} phi {phi} outside the case is {em[eta, phi]}/{had[eta, phi]}"
        return None

    def check(self, epochs):
        for case in self.cases:
            crossings = [c for epoch in epochs for c in epoch.crossings
                         if case.first <= c.cycle <= case.last]
            label = f"case {case.name}"
            if not crossings:
                self.failures.append(f"{label}: no crossing starts in cycles {case.first} to "
                                     f"{case.last}")
                self.lines.append(f"{case.name:<16} no crossing")
                continue
            missing = [c.cycle for c in crossings if c.cycle not in self.seen]
            if missing:
                self.failures.append(f"{label}: crossings at cycles "
                                     f"{', '.join(map(str, missing))} were not compared")
            compared = [self.seen[c.cycle] for c in crossings if c.cycle in self.seen]
            for crossing, em, had, failed, result in compared:
                where = f"{label}, crossing at cycle {crossing.cycle}"
                differ = self.towers_differ(case, em, had, failed)
                if differ is not None:
                    self.failures.append(f"{where}: {differ}")
                if not rule_met(case.rule, result):
                    self.failures.append(f"{where}: {RULES[case.rule]} expected, the model "
                                         f"finds clusters {object_text(result.clusters)}, jets "
                                         f"{object_text(result.jets)}")
            if not compared:
                self.lines.append(f"{case.name:<16} {len(crossings)} crossings, none compared")
                continue
            crossing, _, _, failed, result = compared[0]
            sums = result.sums
            flags = "".join(name for name, flag in (("E", sums.et_flag), ("H", sums.ht_flag),
                                                    ("x", sums.ex_flag), ("y", sums.ey_flag))
                            if flag) or "-"
            self.lines.append(
                f"{case.name:<16} BCN {crossing.data_bcn} orbit {crossing.data_orbit} cycle "
                f"{crossing.cycle}, {len(compared)} of {len(crossings)} compared, "
                f"{len(case.towers)} towers, failed lanes {failed:x}: clusters "
                f"{object_text(result.clusters)}, jets {object_text(result.jets)}, flags {flags}, "
                f"{case.rule} {'met' if rule_met(case.rule, result) else 'NOT MET'}")
