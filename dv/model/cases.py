# ============================================================================
# cases.py : directed tower cases against the compared frames
# ============================================================================

from bisect import bisect_right
from dataclasses import dataclass, field

import numpy as np

from config import ET_SAT, HALO, OBJ_ET_MAX, TOWERS_PER_LANE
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
    "one_tau":    "exactly one tau",
    "no_tau":     "no tau",
    "sat_tau":    "a tau of E_T 0xFFFF with its sat bit",
    "sat_tau_only": "exactly one tau, saturated, with no other sat bit or sum flag",
    "iso_equal":  "one tau with 128 * ring = fraction * cluster and iso 1",
    "iso_above":  "one tau with 128 * ring one ring count above fraction * cluster and iso 0",
    "tower_shared": "one tau and one cluster on the same tower",
    "tile_shared": "one tau and one cluster on different towers of one 2x2 tile",
    "tau_full":   "more tau candidates than reported slots, every slot filled",
    "every_tile": "a tau candidate in every 2x2 tile",
}

# Case parameters that a rule needs, given as name=value on the case line
PARAMETERS = {
    "iso_equal": ("fraction",),
    "iso_above": ("fraction",),
}
ISO_SCALE = 128


@dataclass
class DirectedCase:
    first: int
    last: int
    name: str
    rule: str
    towers: dict
    line: int
    parameters: dict = field(default_factory=dict)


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
            parameters = {}
            for token in fields[4:]:
                key, equals, value = token.partition("=")
                if equals:
                    if not key or not value.isdigit() or key in parameters:
                        raise LogError(f"{where}: parameter '{token}' is not name=number or "
                                       f"is repeated")
                    parameters[key] = int(value)
                    continue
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
            missing = [key for key in PARAMETERS.get(rule, ()) if key not in parameters]
            if missing:
                raise LogError(f"{where}: rule {rule} needs {', '.join(missing)}")
            cases.append(DirectedCase(first, last, name, rule, towers, number, parameters))
    return cases


def object_text(objects):
    return " ".join(f"{o.et}@{o.eta},{o.phi}{'s' if o.sat else ''}" for o in objects) or "-"


def model_taus(result):
    """Reported taus and all tau candidates of the model, which must give both."""
    taus = getattr(result, "taus", None)
    candidates = getattr(result, "tau_candidates", None)
    if taus is None or candidates is None:
        raise LogError("the reference model gives no taus or tau candidates")
    return taus, candidates


def tau_isolation(result, tau):
    """Cluster and ring of a tau from the model's calibrated towers, summed here."""
    total = result.em.astype(np.int64) + result.had.astype(np.int64)
    eta = tau.eta + HALO
    phi = tau.phi + HALO

    def box(half):
        rows = slice(max(eta - half, 0), eta + half + 1)
        columns = slice(max(phi - half, 0), phi + half + 1)
        return int(total[rows, columns].sum())

    squares = [int(total[eta + d_eta:eta + d_eta + 2, phi + d_phi:phi + d_phi + 2].sum())
               for d_eta in (-1, 0) for d_phi in (-1, 0)]
    return max(squares), box(2) - box(1)


def iso_margin(case, result, taus):
    """128 * ring - fraction * cluster of the only tau, or None."""
    if len(taus) != 1 or taus[0].sat:
        return None
    cluster, ring = tau_isolation(result, taus[0])
    if cluster != taus[0].et:
        return None
    return ISO_SCALE * ring - case.parameters["fraction"] * cluster


def tau_rule_met(case, result, build):
    rule = case.rule
    sums = result.sums
    taus, candidates = model_taus(result)
    clusters = result.clusters
    if rule == "one_tau":
        return len(taus) == 1
    if rule == "no_tau":
        return not taus
    if rule == "sat_tau":
        return any(o.sat and o.et == OBJ_ET_MAX for o in taus)
    if rule == "sat_tau_only":
        flags = sums.et_flag or sums.ht_flag or sums.ex_flag or sums.ey_flag
        others = any(o.sat for o in clusters + result.jets)
        return len(taus) == 1 and bool(taus[0].sat) and taus[0].et == OBJ_ET_MAX \
            and not others and not flags
    if rule == "iso_equal":
        return iso_margin(case, result, taus) == 0 and taus[0].iso == 1
    if rule == "iso_above":
        margin = iso_margin(case, result, taus)
        return margin is not None and 0 < margin <= ISO_SCALE and taus[0].iso == 0
    if rule in ("tower_shared", "tile_shared"):
        if len(taus) != 1 or len(clusters) != 1 or taus[0].tile != clusters[0].tile:
            return False
        same = (taus[0].eta, taus[0].phi) == (clusters[0].eta, clusters[0].phi)
        return same == (rule == "tower_shared")
    if rule == "tau_full":
        return len(candidates) > build.num_objects and len(taus) == build.num_objects
    tiles = build.core_eta * build.core_phi // 4
    return len(candidates) == tiles and len(taus) == min(tiles, build.num_objects)


def rule_met(case, result, build):
    rule = case.rule
    sums = result.sums
    if rule not in ("one_each", "no_cluster", "no_object", "sat_object", "sat_sums"):
        return tau_rule_met(case, result, build)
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
                try:
                    met = rule_met(case, result, self.build)
                except LogError as error:
                    self.failures.append(f"{where}: {error}")
                    continue
                if not met:
                    self.failures.append(f"{where}: {RULES[case.rule]} expected, the model "
                                         f"finds {self.objects(result)}")
            if not compared:
                self.lines.append(f"{case.name:<16} {len(crossings)} crossings, none compared")
                continue
            crossing, _, _, failed, result = compared[0]
            sums = result.sums
            flags = "".join(name for name, flag in (("E", sums.et_flag), ("H", sums.ht_flag),
                                                    ("x", sums.ex_flag), ("y", sums.ey_flag))
                            if flag) or "-"
            try:
                verdict = "met" if rule_met(case, result, self.build) else "NOT MET"
            except LogError:
                verdict = "NOT DECIDED"
            self.lines.append(
                f"{case.name:<16} BCN {crossing.data_bcn} orbit {crossing.data_orbit} cycle "
                f"{crossing.cycle}, {len(compared)} of {len(crossings)} compared, "
                f"{len(case.towers)} towers, failed lanes {failed:x}: {self.objects(result)}, "
                f"flags {flags}, {case.rule} {verdict}")

    @staticmethod
    def objects(result):
        text = f"clusters {object_text(result.clusters)}, jets {object_text(result.jets)}"
        taus = getattr(result, "taus", None)
        if taus is not None:
            text += f", taus {object_text(taus)}"
            if any(o.iso for o in taus):
                text += f" (isolated {object_text([o for o in taus if o.iso])})"
        return text
