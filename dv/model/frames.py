# ============================================================================
# frames.py : CRC-16, link frames, output frames and records
# ============================================================================

import binascii

LINK_MARKER  = 0xA5C
OUT_MARKER   = 0x5CA
CRC_INIT     = 0xFFFF
MASK60       = (1 << 60) - 1
MASK64       = (1 << 64) - 1
NUM_OUT_LANES      = 4
OUT_SLOTS_PER_LANE = 14
OUT_JET_SLOT       = 0
OUT_EG_SLOT        = 16
OUT_SUM_SLOT       = 32
OUT_FAIL_SLOT      = 35
OUT_TAU_SLOT       = 37
MAX_OBJECTS        = 16
REC_FLAG_WORD      = 19
REC_TAU_WORD       = 20
REC_TAU_SAT_BIT    = 6


# ----------------------------------------------------------------------------
# CRC-16/CCITT, MSB first
# ----------------------------------------------------------------------------
def crc16_bits(value, nbits, crc=CRC_INIT):
    """Bit-serial reference, used by the self-test only."""
    for bit in range(nbits - 1, -1, -1):
        feedback = (crc >> 15 & 1) ^ (value >> bit & 1)
        crc = (crc << 1) & 0xFFFF
        if feedback:
            crc ^= 0x1021
    return crc


def link_crc_payload(words):
    value = 0
    for word in words[:5]:
        value = value << 64 | word
    for word in words[5:9]:
        value = value << 60 | (word & MASK60)
    return value


def link_crc(words):
    # 560 bits are exactly 70 bytes, and crc_hqx is CRC-16/CCITT without reflection
    return binascii.crc_hqx(link_crc_payload(words).to_bytes(70, "big"), CRC_INIT)


def nibble(word):
    return word >> 60 & 0xF


def frame_marker(words):
    return nibble(words[0]) << 8 | nibble(words[1]) << 4 | nibble(words[2])


def frame_tag(words):
    return nibble(words[3]) << 4 | nibble(words[4])


def frame_crc_field(words):
    return (nibble(words[5]) << 12 | nibble(words[6]) << 8 | nibble(words[7]) << 4
            | nibble(words[8]))


def make_link_frame(slots, tag, marker=LINK_MARKER, crc_flip=0):
    """Build nine link words from 27 (em, had) pairs."""
    overhead = [marker >> 8 & 0xF, marker >> 4 & 0xF, marker & 0xF, tag >> 4 & 0xF, tag & 0xF]
    words = []
    for word_index in range(9):
        payload = 0
        for slot in range(3):
            em, had = slots[3 * word_index + slot]
            payload |= ((had & 0x3FF) << 10 | (em & 0x3FF)) << (20 * slot)
        nib = overhead[word_index] if word_index < 5 else 0
        words.append(nib << 60 | payload)
    crc = link_crc(words) ^ crc_flip
    for index in range(4):
        words[5 + index] |= (crc >> (12 - 4 * index) & 0xF) << 60
    return words


# ----------------------------------------------------------------------------
# Objects, output frames and records
# ----------------------------------------------------------------------------
def object_word(obj):
    if obj is None:
        return 0
    return (obj.et | obj.phi << 16 | obj.eta << 21 | obj.sat << 25 | obj.iso << 26 | 1 << 27)


def object_slots(objects):
    words = [object_word(obj) for obj in objects]
    return words + [0] * (MAX_OBJECTS - len(words))


def sum_slots(sums):
    return [
        sums.et | sums.ht << 16,
        (sums.ex & 0xFFFF) | (sums.ey & 0xFFFF) << 16,
        sums.et_flag | sums.ht_flag << 1 | sums.ex_flag << 2 | sums.ey_flag << 3,
    ]


def any_saturation(result):
    flags = result.sums.et_flag | result.sums.ht_flag | result.sums.ex_flag | result.sums.ey_flag
    for obj in result.jets + result.clusters + result.taus:
        flags |= obj.sat
    return flags


def output_frame(result, data_bcn, data_orbit, failed_mask):
    """Return the 36 output words, lane 0 words 0..8 first."""
    slots = [0] * (NUM_OUT_LANES * OUT_SLOTS_PER_LANE)
    slots[OUT_JET_SLOT:OUT_JET_SLOT + MAX_OBJECTS] = object_slots(result.jets)
    slots[OUT_EG_SLOT:OUT_EG_SLOT + MAX_OBJECTS] = object_slots(result.clusters)
    slots[OUT_SUM_SLOT:OUT_SUM_SLOT + 3] = sum_slots(result.sums)
    slots[OUT_FAIL_SLOT] = failed_mask & 0xFFFFFFFF
    slots[OUT_FAIL_SLOT + 1] = failed_mask >> 32 & 0xF
    slots[OUT_TAU_SLOT:OUT_TAU_SLOT + MAX_OBJECTS] = object_slots(result.taus)

    header_flags = (1 if failed_mask else 0) << 5 | any_saturation(result) << 4
    words = []
    for lane in range(NUM_OUT_LANES):
        lane_words = [OUT_MARKER << 52 | lane << 50 | (data_bcn & 0xFFF) << 38
                      | (data_orbit & 0xFFFFFFFF) << 6 | header_flags]
        for word_index in range(1, 8):
            base = OUT_SLOTS_PER_LANE * lane + 2 * (word_index - 1)
            lane_words.append(slots[base] | slots[base + 1] << 32)
        payload = 0
        for word in lane_words:
            payload = payload << 64 | word
        crc = binascii.crc_hqx(payload.to_bytes(64, "big"), CRC_INIT)
        lane_words.append(crc << 48)
        words += lane_words
    return words


def frame_label(words):
    """Data BCN and orbit in the header of an output frame."""
    return words[0] >> 38 & 0xFFF, words[0] >> 6 & 0xFFFFFFFF


def frame_failed_mask(words):
    """Failed-lane mask carried by the 36 words of an output frame."""
    fail_lane, fail_word = divmod(OUT_FAIL_SLOT, OUT_SLOTS_PER_LANE)
    index = 9 * fail_lane + 1 + fail_word // 2
    return words[index] >> 32 | (words[index + 1] & 0xF) << 32


def record_words(result, data_bcn, data_orbit, seq, failed_mask):
    words = [(data_bcn & 0xFFF) | (data_orbit & 0xFFFFFFFF) << 12 | (seq & 0x1FF) << 44,
             failed_mask & ((1 << 36) - 1)]
    sums = result.sums
    words.append(sums.et | sums.ht << 16 | (sums.ex & 0xFFFF) << 32 | (sums.ey & 0xFFFF) << 48)
    jet_sat = int(any(obj.sat for obj in result.jets))
    eg_sat = int(any(obj.sat for obj in result.clusters))
    tau_sat = int(any(obj.sat for obj in result.taus))
    words += object_pairs(result.jets)
    words += object_pairs(result.clusters)
    words.append(sums.et_flag | sums.ht_flag << 1 | sums.ex_flag << 2 | sums.ey_flag << 3
                 | jet_sat << 4 | eg_sat << 5 | tau_sat << REC_TAU_SAT_BIT)
    words += object_pairs(result.taus)
    return words


def object_pairs(objects):
    slots = object_slots(objects)
    return [slots[2 * i] | slots[2 * i + 1] << 32 for i in range(MAX_OBJECTS // 2)]


# ----------------------------------------------------------------------------
# Field names for mismatch reports
# ----------------------------------------------------------------------------
def output_field(lane, word, xor):
    if word == 0:
        names = []
        if xor >> 52:
            names.append("marker")
        if xor >> 50 & 3:
            names.append("lane")
        if xor >> 38 & 0xFFF:
            names.append("data BCN")
        if xor >> 6 & 0xFFFFFFFF:
            names.append("data orbit")
        if xor >> 5 & 1:
            names.append("lane-failed flag")
        if xor >> 4 & 1:
            names.append("saturation flag")
        if xor & 0xF:
            names.append("reserved")
        return f"lane {lane} word 0 " + "/".join(names)
    if word == 8:
        return f"lane {lane} CRC"
    slots = []
    for half in range(2):
        if xor >> (32 * half) & 0xFFFFFFFF:
            slot = OUT_SLOTS_PER_LANE * lane + 2 * (word - 1) + half
            slots.append(slot_name(slot))
    return f"lane {lane} word {word} " + "/".join(slots)


def slot_name(slot):
    if slot < OUT_EG_SLOT:
        return f"jet {slot}"
    if slot < OUT_SUM_SLOT:
        return f"cluster {slot - OUT_EG_SLOT}"
    if OUT_TAU_SLOT <= slot < OUT_TAU_SLOT + MAX_OBJECTS:
        return f"tau {slot - OUT_TAU_SLOT}"
    return {32: "ET/HT", 33: "Ex/Ey", 34: "sum flags", 35: "failed mask 0-31",
            36: "failed mask 32-35"}.get(slot, f"slot {slot}")


def record_field(word):
    if word < 3:
        return ("header", "failed mask", "sums")[word]
    if word < 11:
        return f"jets {2 * (word - 3)}/{2 * (word - 3) + 1}"
    if word < REC_FLAG_WORD:
        return f"clusters {2 * (word - 11)}/{2 * (word - 11) + 1}"
    if word == REC_FLAG_WORD:
        return "flags"
    return f"taus {2 * (word - REC_TAU_WORD)}/{2 * (word - REC_TAU_WORD) + 1}"
