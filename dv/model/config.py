# ============================================================================
# config.py : build parameters and the register file
# ============================================================================

import numpy as np

# ----------------------------------------------------------------------------
# Fixed sizes
# ----------------------------------------------------------------------------
HALO             = 4
WORDS_PER_FRAME  = 9
TOWERS_PER_WORD  = 3
TOWERS_PER_LANE  = WORDS_PER_FRAME * TOWERS_PER_WORD
CROSSING_CYCLES  = 9
SEQ_MOD          = 512
ET_SAT           = 1023
OBJ_ET_MAX       = 0xFFFF
DERAND_SLOTS     = 16
REC_BASE_WORDS   = 20
REC_TAU_WORDS    = 8
RECORD_WORDS     = REC_BASE_WORDS + REC_TAU_WORDS
LATENCY_LIMIT    = 45

RUN_IDLE         = 0
RUN_STARTING     = 1
RUN_RUNNING      = 2
RUN_STOPPING     = 3
RUN_NAMES        = ("IDLE", "STARTING", "RUNNING", "STOPPING")


class Build:

    def __init__(self, core_eta=16, core_phi=32, jet_window=9, num_objects=16):
        self.core_eta = core_eta
        self.core_phi = core_phi
        self.window = jet_window
        self.half = (jet_window - 1) // 2
        self.num_objects = num_objects
        self.eta = core_eta + 2 * HALO
        self.phi = core_phi + 2 * HALO
        self.num_towers = self.eta * self.phi
        self.num_lanes = -(-self.num_towers // TOWERS_PER_LANE)
        self.jet_tiles_per_row = core_phi // 4
        self.eg_tiles_per_row = core_phi // 2

    @classmethod
    def from_meta(cls, meta):
        build = cls(int(meta.get("CORE_ETA", 16)), int(meta.get("CORE_PHI", 32)),
                    int(meta.get("JET_WINDOW", 9)), int(meta.get("NUM_OBJECTS", 16)))
        if "NUM_LANES" in meta and int(meta["NUM_LANES"]) != build.num_lanes:
            raise ValueError(f"meta NUM_LANES {meta['NUM_LANES']} differs from "
                             f"the derived {build.num_lanes}")
        return build


# ----------------------------------------------------------------------------
# Register map
# ----------------------------------------------------------------------------
ID_VALUE = 0xDB4C0100

# name: (address, field mask, low, high, reset)
SCALARS = {
    "BCN_OFFSET":         (0x01000, 0x00FFF, 0, 15, 0),
    "ALIGN_LATENCY":      (0x01040, 0x0003F, 28, 34, 30),
    "LANE_ENABLE0":       (0x01044, 0xFFFFFFFF, None, None, None),
    "LANE_ENABLE1":       (0x01048, 0x0000F, None, None, None),
    "LOCK_GOOD":          (0x0104C, 0x0000F, 1, 15, 3),
    "LOCK_BAD":           (0x01050, 0x0000F, 1, 15, 3),
    "BCN_ERR_LIMIT":      (0x01054, 0x0000F, 1, 15, 3),
    "EG_SEED_THRESHOLD":  (0x01080, 0x003FF, None, None, 8),
    "EG_HAD_FRACTION":    (0x01084, 0x000FF, None, None, 32),
    "EG_ISO_FRACTION":    (0x01088, 0x000FF, None, None, 32),
    "JET_SEED_THRESHOLD": (0x010C0, 0x07FFF, None, None, 16),
    "PU_THRESHOLD":       (0x01100, 0x007FF, None, None, 8),
    "HT_THRESHOLD":       (0x01140, 0x3FFFF, None, None, 30),
    "L1_LATENCY":         (0x01180, 0x001FF, 16, 500, 100),
    "READOUT_WINDOW":     (0x01184, 0x0000F, None, None, 0),
    "TAU_SEED_THRESHOLD": (0x011C0, 0x007FF, None, None, 8),
    "TAU_ISO_FRACTION":   (0x011C4, 0x000FF, None, None, 32),
}
SCALAR_BY_ADDR = {spec[0]: name for name, spec in SCALARS.items()}

CONTROL_ADDR        = 0x00004
STATUS_ADDR         = 0x00008
ORBIT_LENGTH_ADDR   = 0x0000C
STROBE_CONFIRM_ADDR = 0x00010
PLAYBACK_ADDR       = 0x00204
IN_SPY_CONFIG_ADDR  = 0x00208
OUT_SPY_CONFIG_ADDR = 0x0020C
SPY_CONTROL_ADDR    = 0x00200

READ_ONLY = {0x00000, 0x00008, 0x00014, 0x00018, 0x0001C, 0x00020, 0x00024,
             0x00100, 0x00104, 0x00108, 0x00210}

CONTROL_RW = {
    ORBIT_LENGTH_ADDR:   (0x00FFF, 16, 4095, 3564),
    STROBE_CONFIRM_ADDR: (0x0000F, 1, 15, 3),
    PLAYBACK_ADDR:       (0x00001, None, None, 0),
    IN_SPY_CONFIG_ADDR:  (0x0FFF00F7, None, None, 0),
    OUT_SPY_CONFIG_ADDR: (0x0FFF01F7, None, None, 0),
}

CAL_BASE      = 0x02000
CAL_WORD_MASK = 0x1FFFFFFF
CAL_RESET     = 64 << 10
TRIG_BASE     = 0x04000
TRIG_MASK     = 0xFFF
LANE_BASE     = 0x00800
LANE_STRIDE   = 0x20
LANE_OFFSETS  = (0x00, 0x04, 0x08, 0x0C, 0x10, 0x14)
IN_SPY_BASE   = 0x40000
OUT_SPY_BASE  = 0x60000


def strobe_mask(strb):
    mask = 0
    for byte in range(4):
        if strb >> byte & 1:
            mask |= 0xFF << (8 * byte)
    return mask


def sign12(value):
    return value - 0x1000 if value & 0x800 else value


class PhysicsSet:
    """One copy (shadow or active) of every physics register."""

    def __init__(self, build):
        self.build = build
        self.scalars = {}
        for name, (_, mask, _, _, reset) in SCALARS.items():
            self.scalars[name] = reset if reset is not None else mask
        lanes = build.num_lanes
        self.scalars["LANE_ENABLE0"] = (1 << min(lanes, 32)) - 1
        self.scalars["LANE_ENABLE1"] = (1 << max(lanes - 32, 0)) - 1
        self.cal = np.full((build.num_towers, 2), CAL_RESET, dtype=np.int64)
        self.trig = np.zeros((build.core_phi, 2), dtype=np.int64)

    def copy(self):
        other = PhysicsSet.__new__(PhysicsSet)
        other.build = self.build
        other.scalars = dict(self.scalars)
        other.cal = self.cal.copy()
        other.trig = self.trig.copy()
        return other

    def same_as(self, other):
        return (self.scalars == other.scalars and np.array_equal(self.cal, other.cal)
                and np.array_equal(self.trig, other.trig))

    def differences(self, other):
        names = [n for n in SCALARS if self.scalars[n] != other.scalars[n]]
        if not np.array_equal(self.cal, other.cal):
            names.append("calibration")
        if not np.array_equal(self.trig, other.trig):
            names.append("COS/SIN")
        return names

    # Derived views used by the algorithms
    def lane_enabled(self, lane):
        if lane < 32:
            return bool(self.scalars["LANE_ENABLE0"] >> lane & 1)
        return bool(self.scalars["LANE_ENABLE1"] >> (lane - 32) & 1)

    def cos(self):
        return np.array([sign12(int(v)) for v in self.trig[:, 0]], dtype=np.int64)

    def sin(self):
        return np.array([sign12(int(v)) for v in self.trig[:, 1]], dtype=np.int64)

    def window(self):
        value = self.scalars["READOUT_WINDOW"]
        return value & 3, value >> 2 & 3


# ----------------------------------------------------------------------------
# Address decode
# ----------------------------------------------------------------------------
def decode(build, addr):
    """Return (kind, key) for a register address, or (None, None) if unmapped."""
    addr &= ~3
    if addr == 0x00000:
        return "id", None
    if addr == CONTROL_ADDR:
        return "control", None
    if addr == SPY_CONTROL_ADDR:
        return "spy_control", None
    if addr in READ_ONLY:
        return "status", addr
    if addr in CONTROL_RW:
        return "control_rw", addr
    if addr in SCALAR_BY_ADDR:
        return "scalar", SCALAR_BY_ADDR[addr]
    if LANE_BASE <= addr < LANE_BASE + LANE_STRIDE * build.num_lanes:
        if (addr - LANE_BASE) % LANE_STRIDE in LANE_OFFSETS:
            return "status", addr
        return None, None
    if CAL_BASE <= addr < CAL_BASE + 8 * build.num_towers:
        offset = addr - CAL_BASE
        return "cal", (offset // 8, offset // 4 % 2)
    if TRIG_BASE <= addr < TRIG_BASE + 8 * build.core_phi:
        offset = addr - TRIG_BASE
        return "trig", (offset // 8, offset // 4 % 2)
    if IN_SPY_BASE <= addr < IN_SPY_BASE + 0x200 * 144:
        if (addr - IN_SPY_BASE) % 0x200 < 8 * build.num_lanes:
            return "spy_window", addr
        return None, None
    if OUT_SPY_BASE <= addr < OUT_SPY_BASE + 0x20 * 288:
        return "spy_window", addr
    return None, None


class RegisterFile:
    """Register state as seen from APB, with the shadow and active physics sets."""

    def __init__(self, build):
        self.build = build
        self.shadow = PhysicsSet(build)
        self.active = self.shadow.copy()
        self.control = {addr: spec[3] for addr, spec in CONTROL_RW.items()}

    @property
    def orbit_length(self):
        return self.control[ORBIT_LENGTH_ADDR]

    @property
    def strobe_confirm(self):
        return self.control[STROBE_CONFIRM_ADDR]

    @property
    def playback(self):
        return self.control[PLAYBACK_ADDR] & 1

    def commit(self):
        """Physics copy. Returns the names of the registers it changed."""
        if self.shadow.same_as(self.active):
            return []
        changed = self.shadow.differences(self.active)
        self.active = self.shadow.copy()
        return changed

    def read_value(self, addr):
        """Expected read data, or None when the model does not predict it."""
        kind, key = decode(self.build, addr)
        if kind == "id":
            return ID_VALUE
        if kind in ("control", "spy_control"):
            return 0
        if kind == "control_rw":
            return self.control[key]
        if kind == "scalar":
            return self.shadow.scalars[key]
        if kind == "cal":
            return int(self.shadow.cal[key])
        if kind == "trig":
            value = int(self.shadow.trig[key])
            return sign12(value) & 0xFFFFFFFF
        return None

    def _merge(self, old, data, strb, mask):
        bytes_mask = strobe_mask(strb)
        return ((old & ~bytes_mask) | (data & bytes_mask)) & mask

    def write_outcome(self, transfer, run_state):
        """Return (error, apply) for a write under one run state.

        apply is a callable that performs the write, or None when nothing changes.
        """
        kind, key = decode(self.build, transfer.addr)
        data = transfer.data
        strb = transfer.strb
        if kind is None or kind in ("id", "status"):
            return True, None
        if kind == "control":
            bits = data & strobe_mask(strb)
            start = bits & 1
            stop = bits >> 1 & 1
            if start and run_state != RUN_IDLE:
                return True, None
            if stop and run_state != RUN_RUNNING:
                return True, None
            return False, None
        if kind == "spy_control" or kind == "spy_window":
            return None, None
        if kind == "control_rw":
            mask, low, high, _ = CONTROL_RW[key]
            value = self._merge(self.control[key], data, strb, mask)
            if key in (ORBIT_LENGTH_ADDR, STROBE_CONFIRM_ADDR) and run_state != RUN_IDLE:
                return True, None
            if low is not None and not low <= value <= high:
                return True, None
            if key == PLAYBACK_ADDR and value:
                return None, lambda: self.control.__setitem__(key, value)
            return False, lambda: self.control.__setitem__(key, value)
        if run_state != RUN_IDLE:
            return True, None
        if kind == "scalar":
            _, mask, low, high, _ = SCALARS[key]
            if key == "LANE_ENABLE0":
                mask &= (1 << min(self.build.num_lanes, 32)) - 1
            if key == "LANE_ENABLE1":
                mask &= (1 << max(self.build.num_lanes - 32, 0)) - 1
            value = self._merge(self.shadow.scalars[key], data, strb, mask)
            if low is not None and not low <= value <= high:
                return True, None
            if key == "READOUT_WINDOW" and (value & 3) + (value >> 2 & 3) > 2:
                return True, None
            return False, lambda: self.shadow.scalars.__setitem__(key, value)
        if kind == "cal":
            value = self._merge(int(self.shadow.cal[key]), data, strb, CAL_WORD_MASK)
            return False, lambda: self.shadow.cal.__setitem__(key, value)
        if kind == "trig":
            value = self._merge(int(self.shadow.trig[key]), data, strb, TRIG_MASK)
            return False, lambda: self.shadow.trig.__setitem__(key, value)
        return None, None
