# ============================================================================
# readout.py : derandomizer and event stream comparison
# ============================================================================

from config import (CROSSING_CYCLES, DERAND_SLOTS, REC_BASE_WORDS, REC_TAU_WORDS, RECORD_WORDS,
                    SEQ_MOD, STATUS_ADDR)
from frames import record_field

RO_STATUS_ADDR = 0x00100
STATUS_BUSY_BIT = 4
BUSY_FREE_SLOTS = 4

HEADER_WORDS = 2
DROP_COUNT_MAX = 4095
EVENT_MOD      = 1 << 32

# A slot freed by a last word in cycle x serves an accept of phase-0 cycle c when x <= c + 2
FREE_LEAD = 2

# RO_STATUS shows a slot taken by an accept of phase-0 cycle c from c + 3
TAKEN_SHOWN = 3


def event_length(pre, post):
    """Base words of every crossing of the window and the tau words of t."""
    return HEADER_WORDS + REC_BASE_WORDS * (pre + post + 1) + REC_TAU_WORDS


def record_position(pre, offset):
    """First word and word count of the record of crossing t + offset in an event."""
    first = HEADER_WORDS + REC_BASE_WORDS * (offset + pre) + (REC_TAU_WORDS if offset > 0 else 0)
    return first, RECORD_WORDS if offset == 0 else REC_BASE_WORDS


def split_events(ro_words):
    events = []
    current = []
    for cycle, data, last in ro_words:
        current.append((cycle, data))
        if last:
            events.append(current)
            current = []
    return events, current


class ReadoutCheck:

    def __init__(self, records):
        self.records = records
        self.cases = []
        self.failures = 0
        self.accepts = 0
        self.taken = 0
        self.dropped = 0
        self.dropped_close = 0
        self.events_compared = 0
        self.records_compared = 0
        self.tau_records = 0
        self.records_skipped = {}
        self.lost_at_reset = 0
        self.cut_at_reset = 0
        self.optional = 0
        self.optional_taken = 0
        self.drop_cycles = {}
        self.sent_cycles = {}
        self.held = {}
        self.peak = 0
        self.status_checked = 0
        self.failure_cycles = []

    def fail(self, crossing, field, expected, seen, at=None):
        self.failures += 1
        self.failure_cycles.append(at if crossing is None else crossing.cycle)
        if len(self.cases) < 8:
            self.cases.append((crossing, field, expected, seen))

    def skip(self, reason):
        self.records_skipped[reason] = self.records_skipped.get(reason, 0) + 1

    def run(self, epochs, ro_words):
        placed = 0
        for epoch in epochs:
            words = [w for w in ro_words if epoch.release <= w[0] < epoch.stop]
            placed += len(words)
            events, partial = split_events(words)
            if partial and epoch.stop_is_reset:
                self.cut_at_reset += 1
            elif partial:
                self.fail(None, "readout", "TLAST", f"{len(partial)} words after the last event")
            self.run_epoch(epoch, events)
        if placed != len(ro_words):
            self.fail(None, "readout", "no word", f"{len(ro_words) - placed} words while the "
                      "core is in reset")

    # ------------------------------------------------------------------------
    # One core reset epoch
    # ------------------------------------------------------------------------
    def run_epoch(self, epoch, events):
        self.sent_cycles[epoch.number] = [event[-1][0] for event in events]
        freed = []
        pointer = 0
        drops = 0
        number = 0
        last_taken = None

        for crossing in epoch.crossings:
            if crossing.ecr:
                number = 0
            if not crossing.l1a or not (crossing.accept or crossing.optional):
                continue

            # An accept while the run state is undecided counts only if the next event is it
            if crossing.optional:
                self.optional += 1
                if not (pointer < len(events) and events[pointer][0][1] & 0xFFFFFFFF == number):
                    continue
                self.optional_taken += 1
            crossing.event = number
            number = (number + 1) % EVENT_MOD
            self.accepts += 1

            # No free slot, or less than a crossing after the last accept taken (phase move)
            busy = sum(1 for f in freed if f is None or f > crossing.cycle + FREE_LEAD)
            close = last_taken is not None and crossing.cycle - last_taken < CROSSING_CYCLES
            if busy >= DERAND_SLOTS or close:
                self.dropped += 1
                self.dropped_close += close
                drops += 1
                self.drop_cycles.setdefault(epoch.number, []).append(crossing.cycle)
                continue

            self.taken += 1
            last_taken = crossing.cycle
            self.held.setdefault(epoch.number, []).append(crossing.cycle + TAKEN_SHOWN)
            if pointer >= len(events):
                freed.append(None)
                if epoch.stop_is_reset:
                    self.lost_at_reset += 1
                else:
                    self.fail(crossing, "event", f"event {crossing.event}", "none (accept lost)")
                continue
            event = events[pointer]
            pointer += 1
            freed.append(event[-1][0])

            # Accepts dropped since the previous taken accept
            seen_drops = event[0][1] >> 52 & 0xFFF
            if seen_drops != min(drops, DROP_COUNT_MAX):
                self.fail(crossing, "header dropped count", min(drops, DROP_COUNT_MAX), seen_drops)
            drops = 0
            self.compare(epoch, crossing, event)

        for event in events[pointer:]:
            self.fail(None, f"event at cycle {event[0][0]}", "no event",
                      f"event {event[0][1] & 0xFFFFFFFF} with no accept", at=event[0][0])
        self.held[epoch.number] = sorted(
            [(cycle, 1) for cycle in self.held.get(epoch.number, [])] +
            [(f + 1, -1) for f in freed if f is not None])

        # EVENT_COUNT after each crossing
        count = 0
        for crossing in epoch.crossings:
            if crossing.ecr:
                count = 0
            if crossing.event >= 0:
                count = (crossing.event + 1) % EVENT_MOD
            crossing.event_count = count

    # ------------------------------------------------------------------------
    # Derandomizer occupancy and RO_STATUS reads
    # ------------------------------------------------------------------------
    def occupancy(self, epoch):
        """Slots held from each change on, as (cycle, held) in cycle order."""
        steps = []
        held = 0
        for cycle, change in self.held.get(epoch.number, []):
            held += change
            if steps and steps[-1][0] == cycle:
                steps[-1] = (cycle, held)
            else:
                steps.append((cycle, held))
        return steps

    def check_status(self, epochs, transfers):
        for epoch in epochs:
            steps = self.occupancy(epoch)
            self.peak = max([self.peak] + [held for _, held in steps])
            reads = [t for t in transfers if not t.write and t.err == "0"
                     and t.addr & ~3 in (RO_STATUS_ADDR, STATUS_ADDR)
                     and epoch.release <= t.setup and t.cycle < epoch.stop]
            index = 0
            before = 0
            for transfer in sorted(reads, key=lambda t: t.setup):
                while index < len(steps) and steps[index][0] <= transfer.setup:
                    before = steps[index][1]
                    index += 1
                values = {before}
                ahead = index
                while ahead < len(steps) and steps[ahead][0] <= transfer.cycle:
                    values.add(steps[ahead][1])
                    ahead += 1
                self.status_checked += 1
                if transfer.addr & ~3 == STATUS_ADDR:
                    busy = transfer.data >> STATUS_BUSY_BIT & 1
                    allowed = {int(DERAND_SLOTS - v < BUSY_FREE_SLOTS) for v in values}
                    if busy not in allowed:
                        self.fail(None, f"apb.log line {transfer.line} STATUS busy",
                                  "/".join(str(b) for b in sorted(allowed)), f"{transfer.data:08x}",
                                  at=transfer.cycle)
                    continue
                free = transfer.data & 0x1F
                busy = transfer.data >> 5 & 1
                if (DERAND_SLOTS - free not in values or transfer.data >> 6
                        or busy != (free < BUSY_FREE_SLOTS)):
                    self.fail(None, f"apb.log line {transfer.line} RO_STATUS",
                              "/".join(f"{DERAND_SLOTS - v} free" for v in sorted(values)),
                              f"{transfer.data:08x}", at=transfer.cycle)

    def compare(self, epoch, crossing, event):
        physics = crossing.physics
        latency = physics.scalars["L1_LATENCY"]
        pre, post = physics.window()
        words = [data for _, data in event]
        self.events_compared += 1
        length = event_length(pre, post)
        if len(words) != length:
            self.fail(crossing, "event length", length, len(words))
            return

        target = crossing.index - latency
        header = words[0]
        if header & 0xFFFFFFFF != crossing.event:
            self.fail(crossing, "event number", crossing.event, header & 0xFFFFFFFF)
        if header >> 44 & 0xF or words[1] >> 41:
            self.fail(crossing, "header reserved bits", 0, "set")
        if (header >> 48 & 3, header >> 50 & 3) != (pre, post):
            self.fail(crossing, "PRE/POST", (pre, post), (header >> 48 & 3, header >> 50 & 3))
        # The labels of t come from its row, which a crossing cut short by a
        # phase move never writes (section 3.1)
        if target >= 0 and epoch.crossings[target].cut:
            self.skip("header labels of a crossing cut short by a phase move")
        elif target >= 0 and epoch.crossings[target].unread:
            self.skip("header labels of a crossing left unread at a lowered ALIGN_LATENCY")
        elif words[1] >> 32 & 0x1FF != target % SEQ_MOD:
            self.fail(crossing, "sequence number t", target % SEQ_MOD, words[1] >> 32 & 0x1FF)
        if target >= 0 and not epoch.crossings[target].cut and not epoch.crossings[target].unread:
            triggered = epoch.crossings[target]
            if header >> 32 & 0xFFF != triggered.data_bcn:
                self.fail(crossing, "data BCN of t", triggered.data_bcn, header >> 32 & 0xFFF)
            if words[1] & 0xFFFFFFFF != triggered.data_orbit:
                self.fail(crossing, "data orbit of t", triggered.data_orbit, words[1] & 0xFFFFFFFF)

        for offset in range(-pre, post + 1):
            index = target + offset
            base, count = record_position(pre, offset)
            if index < 0:
                self.skip("window before the first crossing after reset")
                continue
            source = epoch.crossings[index]
            if source.cut:
                self.skip("row of a crossing cut short by a phase move, never written")
                continue
            if source.unread:
                self.skip("row of a crossing left unread at a lowered ALIGN_LATENCY")
                continue
            expected = self.records.get((epoch.number, index))
            if expected is None:
                self.skip(f"crossing excluded ({source.excluded})")
                continue
            self.records_compared += 1
            if offset == 0 and any(expected[REC_BASE_WORDS:RECORD_WORDS]):
                self.tau_records += 1
            for word in range(count):
                if words[base + word] != expected[word]:
                    self.fail(source, f"record of accept {crossing.event} word {word} "
                              f"({record_field(word)})", f"{expected[word]:016x}",
                              f"{words[base + word]:016x}")
                    break
