# ============================================================================
# independent.py : SciPy window checks and the Ex/Ey accuracy target
# ============================================================================

import numpy as np

from config import HALO

try:
    from scipy import ndimage
    SCIPY_ERROR = None
except ImportError as error:
    ndimage = None
    SCIPY_ERROR = str(error)

KEY_SCALE = 1 << 20
ACCURACY_RUN_CROSSINGS = 10000
ACCURACY_FRACTION = 0.001
ACCURACY_LSB = 1.0

# Object word fields and payload slots (Dubreka-CJT Interface, sections 6.9 and 7.1)
OBJECT_SATURATED = 0xFFFF
OBJECT_VALID = 1 << 27
TAU_SLOT = 37
TAU_SLOTS = 16


def decode_objects(slots, count):
    objects = []
    for word in slots[:count]:
        if word >> 27 & 1:
            objects.append({"et": word & 0xFFFF, "phi": word >> 16 & 0x1F,
                            "eta": word >> 21 & 0xF, "sat": word >> 25 & 1,
                            "iso": word >> 26 & 1})
    return objects


def frame_slots(frame):
    slots = []
    for lane in range(4):
        for word in range(1, 8):
            value = frame[9 * lane + word]
            slots += [value & 0xFFFFFFFF, value >> 32]
    return slots


def signed16(value):
    return value - 0x10000 if value & 0x8000 else value


class IndependentCheck:

    def __init__(self, build):
        self.build = build
        self.crossings = 0
        self.skipped_saturated = 0
        self.window_compares = 0
        self.objects_checked = 0
        self.tau_crossings = 0
        self.taus_checked = 0
        self.tau_seed_count = 0
        self.cases = []
        self.failures = 0
        self.accuracy_crossings = 0
        self.accuracy_skipped = 0
        self.worst = None
        self.accuracy_failures = 0

        # Fixed arrays of the build
        eta = np.arange(build.eta)[:, None]
        phi = np.arange(build.phi)[None, :]
        self.raster = eta * build.phi + phi
        self.core = np.zeros((build.eta, build.phi), dtype=bool)
        self.core[HALO:HALO + build.core_eta, HALO:HALO + build.core_phi] = True
        self.box3 = np.ones((3, 3), dtype=np.int64)
        self.box5 = np.ones((5, 5), dtype=np.int64)
        self.box_window = np.ones((build.window, build.window), dtype=np.int64)

    def fail(self, crossing, field, expected, seen):
        self.failures += 1
        if len(self.cases) < 8:
            self.cases.append((crossing, field, expected, seen))

    # ------------------------------------------------------------------------
    # Window sums and maxima
    # ------------------------------------------------------------------------
    def windows(self, crossing, result, frame):
        build = self.build
        em = result.em.astype(np.int64)
        had = result.had.astype(np.int64)
        total = em + had
        raster = self.raster
        core = self.core
        scalars = crossing.physics.scalars
        floor = np.iinfo(np.int64).min

        # Sums by correlation with zero padding
        sum3 = ndimage.correlate(total, self.box3, mode="constant", cval=0)
        width = build.window
        sum_w = ndimage.correlate(total, self.box_window, mode="constant", cval=0)
        self.window_compares += 1
        if not np.array_equal(sum3, result.seed_sum):
            self.fail(crossing, "3x3 sum (scipy vs model)", "equal", "differs")
        if not np.array_equal(sum_w[core], result.jet_sum[core]):
            self.fail(crossing, f"{width}x{width} sum (scipy vs model)", "equal", "differs")

        # Window maxima on {value, inverted raster index}
        jet_key = sum3 * KEY_SCALE - raster
        jet_max = ndimage.maximum_filter(jet_key, size=width, mode="constant", cval=floor)
        jet_seeds = (core & (jet_key == jet_max) & (sum3 >= scalars["JET_SEED_THRESHOLD"])
                     & (sum3 > 0))
        if not np.array_equal(jet_seeds, result.jet_seeds):
            self.fail(crossing, "jet seeds (scipy vs model)", int(jet_seeds.sum()),
                      int(result.jet_seeds.sum()))
        em_key = em * KEY_SCALE - raster
        em_max = ndimage.maximum_filter(em_key, size=3, mode="constant", cval=floor)
        eg_seeds = (core & (em_key == em_max) & (em >= scalars["EG_SEED_THRESHOLD"]) & (em > 0))
        if not np.array_equal(eg_seeds, result.eg_seeds):
            self.fail(crossing, "e/gamma seeds (scipy vs model)", int(eg_seeds.sum()),
                      int(result.eg_seeds.sum()))

        self.taus(crossing, result, frame, total, sum3)

        # Tile invariants of the model candidates
        for objects, size, name in ((result.jet_candidates, 4, "jet"),
                                    (result.eg_candidates, 2, "cluster")):
            tiles = [(o.eta // size, o.phi // size) for o in objects]
            if len(tiles) != len(set(tiles)):
                self.fail(crossing, f"model {name}s per {size}x{size} tile", "at most 1", "2 or more")

        if frame is None:
            return
        if result.tower_sat.any():
            self.skipped_saturated += 1
            return
        self.crossings += 1

        # Pile-up densities, recomputed from the rows
        below = result.valid & (total < scalars["PU_THRESHOLD"])
        counts = below.sum(axis=1)
        energies = np.where(below, total, 0).sum(axis=1)
        recips = np.where(counts > 0, np.rint(65536.0 / np.maximum(counts, 1)), 0).astype(np.int64)
        rho = (energies * recips) >> 8
        half = build.half
        padded = np.concatenate([np.zeros(half, np.int64), rho, np.zeros(half, np.int64)])
        rho_sum = np.convolve(padded, np.ones(width, dtype=np.int64), mode="valid")
        pileup = (width * rho_sum + 128) >> 8

        quads = ndimage.correlate(em, np.ones((2, 2), dtype=np.int64), mode="constant", cval=0,
                                  origin=(-1, -1))
        slots = frame_slots(frame)
        count = build.num_objects
        jets = decode_objects(slots[0:16], count)
        clusters = decode_objects(slots[16:32], count)

        for kind, objects, size in (("jet", jets, 4), ("cluster", clusters, 2)):
            tiles = [(o["eta"] // size, o["phi"] // size) for o in objects]
            if len(tiles) != len(set(tiles)):
                self.fail(crossing, f"output {kind}s per {size}x{size} tile", "at most 1",
                          "2 or more")

        for obj in jets:
            row = obj["eta"] + HALO
            col = obj["phi"] + HALO
            self.objects_checked += 1
            if not jet_seeds[row, col]:
                self.fail(crossing, f"jet at ({obj['eta']},{obj['phi']})", "scipy seed", "no seed")
                continue
            energy = int(sum_w[row, col]) - int(pileup[row])
            if obj["sat"] or energy <= 0 or energy > 0xFFFF:
                continue
            if obj["et"] != energy:
                self.fail(crossing, f"jet E_T at ({obj['eta']},{obj['phi']})", energy, obj["et"])

        for obj in clusters:
            row = obj["eta"] + HALO
            col = obj["phi"] + HALO
            self.objects_checked += 1
            if not eg_seeds[row, col]:
                self.fail(crossing, f"cluster at ({obj['eta']},{obj['phi']})", "scipy seed",
                          "no seed")
                continue
            best = max(int(quads[row - a, col - b]) for a in (0, 1) for b in (0, 1))
            if not obj["sat"] and obj["et"] != best:
                self.fail(crossing, f"cluster E_T at ({obj['eta']},{obj['phi']})", best, obj["et"])

    # ------------------------------------------------------------------------
    # Tau finder
    # ------------------------------------------------------------------------
    def taus(self, crossing, result, frame, total, sum3):
        build = self.build
        scalars = crossing.physics.scalars
        floor = np.iinfo(np.int64).min

        # Seeds: 3x3 maxima of {total, inverted raster index}
        key = total * KEY_SCALE - self.raster
        window_max = ndimage.maximum_filter(key, size=3, mode="constant", cval=floor)
        seeds = (self.core & (key == window_max) & (total >= scalars["TAU_SEED_THRESHOLD"])
                 & (total > 0))
        self.tau_seed_count += int(seeds.sum())
        if not np.array_equal(seeds, result.tau_seeds):
            self.fail(crossing, "tau seeds (scipy vs model)", int(seeds.sum()),
                      int(result.tau_seeds.sum()))

        # Cluster, ring, isolation and saturation of every seed
        quads = ndimage.correlate(total, np.ones((2, 2), dtype=np.int64), mode="constant", cval=0,
                                  origin=(-1, -1))
        sum5 = ndimage.correlate(total, self.box5, mode="constant", cval=0)
        saturated = (result.em == 1023) | (result.had == 1023)
        sat3 = ndimage.maximum_filter(saturated.astype(np.int64), size=3, mode="constant", cval=0)
        rows, cols = np.nonzero(seeds)
        energy = []
        words = []
        tiles = []
        for row, col in zip(rows.tolist(), cols.tolist()):
            cluster = max(int(quads[row - a, col - b]) for a in (0, 1) for b in (0, 1))
            ring = int(sum5[row, col]) - int(sum3[row, col])
            iso = int(128 * ring <= scalars["TAU_ISO_FRACTION"] * cluster)
            sat = int(sat3[row, col])
            eta = row - HALO
            phi = col - HALO
            et = OBJECT_SATURATED if sat else cluster
            energy.append(et)
            tiles.append((eta // 2) * (build.core_phi // 2) + phi // 2)
            words.append(et | phi << 16 | eta << 21 | sat << 25 | iso << 26 | OBJECT_VALID)
        if len(set(tiles)) != len(tiles):
            self.fail(crossing, "tau seeds per 2x2 tile (scipy)", "at most 1", "2 or more")

        # The N leading taus, E_T descending, then the smaller tile index
        order = np.lexsort((np.array(tiles, dtype=np.int64), -np.array(energy, dtype=np.int64)))
        expected = [words[i] for i in order[:build.num_objects]]
        expected += [0] * (TAU_SLOTS - len(expected))
        model = [tau.et | tau.phi << 16 | tau.eta << 21 | tau.sat << 25 | tau.iso << 26
                 | OBJECT_VALID for tau in result.taus]
        model += [0] * (TAU_SLOTS - len(model))
        if model != expected:
            index = next(i for i in range(TAU_SLOTS) if model[i] != expected[i])
            self.fail(crossing, f"tau {index} (scipy vs model)", f"{expected[index]:08x}",
                      f"{model[index]:08x}")
        if frame is None:
            return
        self.tau_crossings += 1
        self.taus_checked += sum(1 for word in expected if word)
        slots = frame_slots(frame)
        seen = slots[TAU_SLOT:TAU_SLOT + TAU_SLOTS]
        if seen != expected:
            index = next(i for i in range(TAU_SLOTS) if seen[i] != expected[i])
            self.fail(crossing, f"output tau {index} (scipy)", f"{expected[index]:08x}",
                      f"{seen[index]:08x}")
        if any(slots[TAU_SLOT + TAU_SLOTS:]):
            self.fail(crossing, "output slots 53 to 55 (scipy)", 0, "set")

    # ------------------------------------------------------------------------
    # Ex and Ey against float64
    # ------------------------------------------------------------------------
    def accuracy(self, crossing, result, frame):
        build = self.build
        # A clamped sum has no float64 counterpart, and its value is compared bit-exactly
        sums = result.sums
        if not (-32768 <= sums.ex_full <= 32767 and -32768 <= sums.ey_full <= 32767):
            self.accuracy_skipped += 1
            return
        slots = frame_slots(frame)
        rows = slice(HALO, HALO + build.core_eta)
        cols = slice(HALO, HALO + build.core_phi)
        total = (result.em + result.had)[rows, cols].astype(np.float64)
        columns = total.sum(axis=0)
        cos = crossing.physics.cos().astype(np.float64) / 2048.0
        sin = crossing.physics.sin().astype(np.float64) / 2048.0
        scalar = float(total.sum())
        reference = (float(np.sum(cos * columns)), float(np.sum(sin * columns)))
        value = slots[33]
        seen = (signed16(value & 0xFFFF), signed16(value >> 16 & 0xFFFF))
        limit = ACCURACY_FRACTION * scalar + ACCURACY_LSB
        self.accuracy_crossings += 1
        for name, want, got in (("Ex", reference[0], seen[0]), ("Ey", reference[1], seen[1])):
            error = abs(got - want)
            margin = error / limit
            if self.worst is None or margin > self.worst[0]:
                self.worst = (margin, name, crossing, got, want, scalar, limit)
            if error > limit:
                self.accuracy_failures += 1
                self.fail(crossing, f"{name} accuracy", f"{want:.3f} +- {limit:.3f}", got)
