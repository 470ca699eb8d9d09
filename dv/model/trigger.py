# ============================================================================
# trigger.py : calibration, finders, pile-up, sorting and sums
# ============================================================================

from dataclasses import dataclass, field

import numpy as np

from config import ET_SAT, HALO, OBJ_ET_MAX, TOWERS_PER_LANE, WORDS_PER_FRAME

KEY_SCALE = 1 << 20
RECIP_ONE = 1 << 16


def recip(count):
    """round(2^16 / n) in integers, RECIP[0] = 0. No n up to 40 ends in exactly .5.

    Takes one count or an array of counts.
    """
    count = np.asarray(count, dtype=np.int64)
    return np.where(count > 0, (2 * RECIP_ONE + count) // (2 * np.maximum(count, 1)), 0)


@dataclass
class TriggerObject:
    et: int
    eta: int
    phi: int
    sat: int
    iso: int
    tile: int
    energy: int = 0


@dataclass
class Sums:
    et: int = 0
    ht: int = 0
    ex: int = 0
    ey: int = 0
    et_flag: int = 0
    ht_flag: int = 0
    ex_flag: int = 0
    ey_flag: int = 0
    et_full: int = 0
    ex_full: int = 0
    ey_full: int = 0
    ht_full: int = 0


@dataclass
class Result:
    em: np.ndarray = None
    had: np.ndarray = None
    valid: np.ndarray = None
    tower_sat: np.ndarray = None
    rho: np.ndarray = None
    seed_sum: np.ndarray = None
    jet_sum: np.ndarray = None
    jet_seeds: np.ndarray = None
    eg_seeds: np.ndarray = None
    tau_seeds: np.ndarray = None
    jet_candidates: list = field(default_factory=list)
    eg_candidates: list = field(default_factory=list)
    tau_candidates: list = field(default_factory=list)
    jets: list = field(default_factory=list)
    clusters: list = field(default_factory=list)
    taus: list = field(default_factory=list)
    sums: Sums = None


# ----------------------------------------------------------------------------
# Window helpers
# ----------------------------------------------------------------------------
def box_sum(values, top, bottom, left, right):
    """Sum over rows i-top..i+bottom and columns j-left..j+right, zero outside."""
    rows, cols = values.shape
    height = top + bottom + 1
    width = left + right + 1
    padded = np.zeros((rows + top + bottom, cols + left + right), dtype=np.int64)
    padded[top:top + rows, left:left + cols] = values
    integral = np.zeros((padded.shape[0] + 1, padded.shape[1] + 1), dtype=np.int64)
    integral[1:, 1:] = padded.cumsum(axis=0).cumsum(axis=1)
    return (integral[height:height + rows, width:width + cols]
            - integral[0:rows, width:width + cols]
            - integral[height:height + rows, 0:cols]
            + integral[0:rows, 0:cols])


def local_maximum(values, half):
    """True where the {value, raster index} key beats every other key of the window.

    The window is narrower than a row, so no two of its keys are equal, and the
    centre beats the rest exactly where it equals the window maximum. That maximum
    is taken over columns first, then over rows.
    """
    rows, cols = values.shape
    eta = np.arange(-half, rows + half)[:, None]
    phi = np.arange(-half, cols + half)[None, :]
    key = -(eta * cols + phi)
    padded = np.zeros((rows + 2 * half, cols + 2 * half), dtype=np.int64)
    padded[half:half + rows, half:half + cols] = values
    key = key + padded * KEY_SCALE
    centre = key[half:half + rows, half:half + cols]
    column_max = key[0:rows]
    for d_eta in range(1, 2 * half + 1):
        column_max = np.maximum(column_max, key[d_eta:d_eta + rows])
    window_max = column_max[:, 0:cols]
    for d_phi in range(1, 2 * half + 1):
        window_max = np.maximum(window_max, column_max[:, d_phi:d_phi + cols])
    return centre == window_max


# ----------------------------------------------------------------------------
# Calibration
# ----------------------------------------------------------------------------
def unpack_lanes(build, lane_words):
    """Raw (em, had) per tower index from the delivered words (None = failed lane)."""
    words = np.zeros((build.num_lanes, WORDS_PER_FRAME), dtype=np.uint64)
    for lane, frame in enumerate(lane_words):
        if frame is not None:
            words[lane] = np.array(frame, dtype=np.uint64)
    shifts = np.array([0, 20, 40], dtype=np.uint64)
    slots = (words[:, :, None] >> shifts) & np.uint64(0xFFFFF)
    slots = slots.reshape(build.num_lanes * TOWERS_PER_LANE)[:build.num_towers].astype(np.int64)
    return slots & 0x3FF, slots >> 10 & 0x3FF


def calibrate_layer(raw, cal):
    pedestal = cal & 0x3FF
    gain = cal >> 10 & 0xFF
    noise = cal >> 18 & 0x3FF
    masked = (cal >> 28 & 1).astype(bool)
    energy = np.maximum(raw - pedestal, 0)
    energy = np.minimum((energy * gain + 32) >> 6, ET_SAT)
    energy = np.where(energy < noise, 0, energy)
    energy = np.where(raw == ET_SAT, ET_SAT, energy)
    return np.where(masked, 0, energy), masked


def calibrate(build, physics, lane_words, failed):
    em_raw, had_raw = unpack_lanes(build, lane_words)
    em, em_masked = calibrate_layer(em_raw, physics.cal[:, 0])
    had, had_masked = calibrate_layer(had_raw, physics.cal[:, 1])

    lane_of_tower = np.arange(build.num_towers) // TOWERS_PER_LANE
    tower_failed = np.array([bool(failed >> lane & 1) for lane in range(build.num_lanes)])
    tower_failed = tower_failed[lane_of_tower]
    em = np.where(tower_failed, 0, em)
    had = np.where(tower_failed, 0, had)
    valid = ~tower_failed & ~(em_masked & had_masked)

    # Tower t sits at eta = t mod ETA, phi = t div ETA
    def grid(values):
        return values.reshape(build.phi, build.eta).T.copy()

    return grid(em), grid(had), grid(valid)


# ----------------------------------------------------------------------------
# Finders
# ----------------------------------------------------------------------------
def core_slices(build):
    return slice(HALO, HALO + build.core_eta), slice(HALO, HALO + build.core_phi)


def largest_square(values):
    """Largest of the four 2x2 sums that contain each position, zero outside."""
    rows, cols = values.shape
    padded = np.zeros((rows + 1, cols + 1), dtype=np.int64)
    padded[1:, 1:] = values
    square = box_sum(padded, 0, 1, 0, 1)
    return np.maximum.reduce([square[0:rows, 0:cols], square[0:rows, 1:cols + 1],
                              square[1:rows + 1, 0:cols], square[1:rows + 1, 1:cols + 1]])


def core_seeds(build, values, threshold):
    seeds = local_maximum(values, 1)
    seeds &= (values >= threshold) & (values > 0)
    core = np.zeros_like(seeds)
    core[core_slices(build)] = True
    return seeds & core


def tile_candidates(build, kept, cluster, isolated, sat_near):
    candidates = []
    for eta, phi in zip(*np.nonzero(kept)):
        core_eta = int(eta) - HALO
        core_phi = int(phi) - HALO
        sat = int(sat_near[eta, phi])
        candidates.append(TriggerObject(
            et=OBJ_ET_MAX if sat else int(cluster[eta, phi]),
            eta=core_eta, phi=core_phi, sat=sat, iso=int(isolated[eta, phi]),
            tile=(core_eta // 2) * build.eg_tiles_per_row + core_phi // 2,
            energy=int(cluster[eta, phi])))
    return candidates


def find_clusters(build, physics, em, had, total):
    scalars = physics.scalars
    seeds = core_seeds(build, em, scalars["EG_SEED_THRESHOLD"])
    cluster = largest_square(em)
    had3 = box_sum(had, 1, 1, 1, 1)
    ring = box_sum(total, 2, 2, 2, 2) - box_sum(total, 1, 1, 1, 1)
    em_sat = box_sum((em == ET_SAT).astype(np.int64), 1, 1, 1, 1) > 0

    kept = seeds & ~(128 * had3 > scalars["EG_HAD_FRACTION"] * cluster)
    isolated = 128 * ring <= scalars["EG_ISO_FRACTION"] * cluster
    return seeds, kept, tile_candidates(build, kept, cluster, isolated, em_sat)


def find_taus(build, physics, total, tower_sat):
    scalars = physics.scalars
    seeds = core_seeds(build, total, scalars["TAU_SEED_THRESHOLD"])
    cluster = largest_square(total)
    ring = box_sum(total, 2, 2, 2, 2) - box_sum(total, 1, 1, 1, 1)
    sat_near = box_sum(tower_sat.astype(np.int64), 1, 1, 1, 1) > 0
    isolated = 128 * ring <= scalars["TAU_ISO_FRACTION"] * cluster
    return seeds, tile_candidates(build, seeds, cluster, isolated, sat_near)


def pileup_density(build, physics, total, valid):
    threshold = physics.scalars["PU_THRESHOLD"]
    below = valid & (total < threshold)
    counts = below.sum(axis=1).astype(np.int64)
    energies = np.where(below, total, 0).sum(axis=1).astype(np.int64)
    return energies * recip(counts) >> 8


def find_jets(build, physics, total, tower_sat, rho):
    scalars = physics.scalars
    half = build.half
    seed_sum = box_sum(total, 1, 1, 1, 1)
    seeds = local_maximum(seed_sum, half)
    seeds &= (seed_sum >= scalars["JET_SEED_THRESHOLD"]) & (seed_sum > 0)
    core = np.zeros_like(seeds)
    core[core_slices(build)] = True
    seeds &= core

    # Column strips first, then rows of strips
    strips = box_sum(total, half, half, 0, 0)
    jet_sum = box_sum(strips, 0, 0, half, half)
    jet_sat = box_sum(tower_sat.astype(np.int64), half, half, half, half) > 0

    candidates = []
    for eta, phi in zip(*np.nonzero(seeds)):
        eta = int(eta)
        phi = int(phi)
        rows = range(max(eta - half, 0), min(eta + half, build.eta - 1) + 1)
        pileup = (build.window * int(sum(int(rho[r]) for r in rows)) + 128) >> 8
        energy = max(int(jet_sum[eta, phi]) - pileup, 0)
        sat = int(jet_sat[eta, phi]) | int(energy > OBJ_ET_MAX)
        core_eta = eta - HALO
        core_phi = phi - HALO
        candidates.append(TriggerObject(
            et=OBJ_ET_MAX if sat else energy,
            eta=core_eta, phi=core_phi, sat=sat, iso=0,
            tile=(core_eta // 4) * build.jet_tiles_per_row + core_phi // 4,
            energy=energy))
    return seed_sum, jet_sum, seeds, candidates


def leading(candidates, count):
    return sorted(candidates, key=lambda obj: (-obj.et, obj.tile))[:count]


# ----------------------------------------------------------------------------
# Energy sums
# ----------------------------------------------------------------------------
def clamp(value, low, high):
    return min(max(value, low), high), int(value < low or value > high)


def energy_sums(build, physics, total, tower_sat, jet_candidates):
    rows, cols = core_slices(build)
    core_total = total[rows, cols]
    core_sat = int(tower_sat[rows, cols].any())
    columns = [int(v) for v in core_total.sum(axis=0)]
    cos = physics.cos()
    sin = physics.sin()

    sums = Sums()
    sums.et_full = int(core_total.sum())
    sums.ex_full = sum(int(cos[j]) * columns[j] for j in range(build.core_phi)) >> 11
    sums.ey_full = sum(int(sin[j]) * columns[j] for j in range(build.core_phi)) >> 11

    threshold = physics.scalars["HT_THRESHOLD"]
    contributing = [jet for jet in jet_candidates if jet.energy >= threshold]
    sums.ht_full = sum(jet.energy for jet in contributing)
    ht_sat = int(any(jet.sat for jet in contributing))

    sums.et, clamped = clamp(sums.et_full, 0, OBJ_ET_MAX)
    sums.et_flag = clamped | core_sat
    sums.ex, clamped = clamp(sums.ex_full, -32768, 32767)
    sums.ex_flag = clamped | core_sat
    sums.ey, clamped = clamp(sums.ey_full, -32768, 32767)
    sums.ey_flag = clamped | core_sat
    sums.ht, clamped = clamp(sums.ht_full, 0, OBJ_ET_MAX)
    sums.ht_flag = clamped | ht_sat
    return sums


# ----------------------------------------------------------------------------
# One crossing
# ----------------------------------------------------------------------------
def process_crossing(build, physics, lane_words, failed):
    result = Result()
    em, had, valid = calibrate(build, physics, lane_words, failed)
    total = em + had
    tower_sat = (em == ET_SAT) | (had == ET_SAT)
    result.em = em
    result.had = had
    result.valid = valid
    result.tower_sat = tower_sat

    result.eg_seeds, _, result.eg_candidates = find_clusters(build, physics, em, had, total)
    result.tau_seeds, result.tau_candidates = find_taus(build, physics, total, tower_sat)
    result.rho = pileup_density(build, physics, total, valid)
    result.seed_sum, result.jet_sum, result.jet_seeds, result.jet_candidates = find_jets(
        build, physics, total, tower_sat, result.rho)
    result.jets = leading(result.jet_candidates, build.num_objects)
    result.clusters = leading(result.eg_candidates, build.num_objects)
    result.taus = leading(result.tau_candidates, build.num_objects)
    result.sums = energy_sums(build, physics, total, tower_sat, result.jet_candidates)
    return result
