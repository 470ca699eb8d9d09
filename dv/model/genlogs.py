#!/usr/bin/env python3
# ============================================================================
# genlogs.py : synthetic run logs for testing the checker
# ============================================================================

import argparse
import contextlib
import io
import os
import random
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from check import Checker
from config import DERAND_SLOTS, REC_BASE_WORDS, RECORD_WORDS, Build
from frames import make_link_frame
from logs import read_run
from readout import BUSY_FREE_SLOTS
from timing import Timeline

BUILDS = {
    "default": (16, 32, 9, 16),
    "small":   (4, 8, 7, 8),
    "mid":     (8, 16, 9, 12),
}

LATENCY      = 31
RELEASE      = 8
FIRST_STROBE = 40
APB_CYCLES   = 12
ORBIT_LENGTH = 64
EVENT_DELAY  = 60
TOWER_DELAY  = 8


class Generator:

    def __init__(self, args):
        self.args = args
        self.rng = random.Random(args.seed)
        self.build = Build(*BUILDS[args.build])
        self.cycle = 16
        self.apb = []

    # ------------------------------------------------------------------------
    # Register writes, one at a time
    # ------------------------------------------------------------------------
    def write(self, addr, data, err=0):
        setup = self.cycle
        self.cycle += APB_CYCLES
        self.apb.append(f"{self.cycle} W {addr:05x} {data:08x} f {err} 00000000 {setup}")
        self.cycle += 2

    def read(self, addr, data):
        setup = self.cycle
        self.cycle += APB_CYCLES
        self.apb.append(f"{self.cycle} R {addr:05x} {data:08x} 0 0 {setup}")
        self.cycle += 2

    def configure(self):
        rng = self.rng
        build = self.build
        self.write(0x0000C, ORBIT_LENGTH)
        self.write(0x01000, 3)
        self.write(0x01180, 40)
        self.write(0x01184, 1 | 1 << 2)
        self.write(0x01100, 12)
        self.write(0x010C0, 20)
        for column in range(build.core_phi):
            self.write(0x04000 + 8 * column, rng.randrange(4096))
            self.write(0x04004 + 8 * column, rng.randrange(4096))
        for tower in rng.sample(range(build.num_towers), 40):
            word = rng.randrange(4) | rng.randrange(40, 120) << 10 | rng.randrange(3) << 18
            self.write(0x02000 + 8 * tower + 4 * rng.randrange(2), word)
        self.read(0x00000, 0xDB4C0100)
        self.read(0x01180, 40)
        self.write(0x01180, 12, err=1)
        self.write(0x0020C, 0x15)
        self.read(0x0020C, 0x15)
        self.read(0x60004, 0)
        self.apb.append(f"{self.cycle} W 0020c 00000033 f A")
        self.cycle += 20
        self.write(0x00008, 1, err=1)
        self.write(0x00004, 2, err=1)

    # ------------------------------------------------------------------------
    # Towers and frames
    # ------------------------------------------------------------------------
    def towers(self):
        rng = self.rng
        build = self.build
        values = [[rng.choice((0, 0, 0, 1, 2, 3)), rng.choice((0, 0, 1, 2))]
                  for _ in range(build.num_lanes * 27)]
        for _ in range(rng.randrange(2, 8)):
            centre = rng.randrange(build.num_towers)
            spread = rng.randrange(20, 300)
            for step in (0, 1, -1, build.eta, -build.eta):
                index = centre + step
                if 0 <= index < build.num_towers:
                    values[index][0] = min(values[index][0] + spread // (2 if step else 1), 1022)
                    values[index][1] = min(values[index][1] + rng.randrange(0, spread // 4 + 1), 1022)
        if self.args.plateau:
            centre = rng.randrange(build.num_towers - 1)
            values[centre] = [64, 0]
            values[centre + 1] = [64, 0]
        if self.args.saturate and rng.random() < 0.2:
            values[rng.randrange(build.num_towers)][0] = 1023
        return values

    def links(self, crossings):
        rng = self.rng
        build = self.build
        skews = [rng.randrange(17) for _ in range(build.num_lanes)]
        skews[0] = 0
        skews[-1] = 16
        lines = []
        bad_crossing = len(crossings) // 2 if self.args.crc_error else -1
        starts = [c.cycle for c in crossings[1:]] + [None]
        for crossing, following in zip(crossings, starts):
            if following is not None and following - crossing.cycle < 9:
                continue
            values = self.towers()
            tag = crossing.data_bcn & 0xFF
            for lane in range(build.num_lanes):
                slots = values[27 * lane:27 * lane + 27]
                flip = 0x0100 if (crossing.index == bad_crossing and lane == 1) else 0
                if self.args.lane_loss and lane == 2 and 200 <= crossing.index < 220:
                    continue
                words = make_link_frame(slots, tag, crc_flip=flip)
                for index, word in enumerate(words):
                    lines.append((crossing.cycle + skews[lane] + index, lane, word))
        lines.sort()
        return [f"{c} {lane} {w:016x}" for c, lane, w in lines]

    # ------------------------------------------------------------------------
    # Whole run
    # ------------------------------------------------------------------------
    def run(self):
        args = self.args
        build = self.build
        os.makedirs(args.outdir, exist_ok=True)
        self.configure()
        start_write = self.cycle + 9 * ORBIT_LENGTH
        crossings = args.crossings
        end = FIRST_STROBE + 9 * crossings + 400

        timing = {}
        shift = 0
        for index in range(crossings):
            if args.phase_jump and index == crossings // 3:
                shift = 4
            cycle = FIRST_STROBE + 9 * index + shift
            marker = int(index % ORBIT_LENGTH == 5)
            if args.orbit_error and index == crossings // 4:
                marker = 1
            timing[cycle] = [1, marker, 0, 0]
        resets = ["0 core assert", "0 apb assert", f"{RELEASE} core release",
                  f"{RELEASE} apb release"]
        if args.reset_mid:
            assert_cycle = FIRST_STROBE + 9 * (2 * crossings // 3) + 3
            release = assert_cycle + 25
            resets += [f"{assert_cycle} core assert", f"{release} core release"]
            for cycle in list(timing):
                if release <= cycle < release + 17:
                    del timing[cycle]
        self.cycle = max(self.cycle, start_write)
        self.write(0x00004, 1)
        run_from = self.cycle + 9 * ORBIT_LENGTH * 2 + 90
        stop_before = FIRST_STROBE + 9 * (crossings - 300)
        reset_done = False
        for cycle in sorted(timing):
            if run_from <= cycle < stop_before and self.rng.random() < args.accept_rate:
                timing[cycle][2] = 1
            if cycle >= run_from + 9 * 20 and not reset_done:
                timing[cycle][3] = 1
                reset_done = True

        if args.stop:
            self.cycle = stop_before - 9 * 100
            self.write(0x00004, 2)
        meta = [f"test={args.name}", f"seed={args.seed}", f"CORE_ETA={build.core_eta}",
                f"CORE_PHI={build.core_phi}", f"JET_WINDOW={build.window}",
                f"NUM_OBJECTS={build.num_objects}", f"NUM_LANES={build.num_lanes}",
                f"end_cycle={end}"]
        self.put("meta.txt", meta)
        self.put("timing.log", [f"{c} {' '.join(map(str, v))}" for c, v in sorted(timing.items())])
        self.put("apb.log", self.apb)
        self.put("reset.log", resets)
        self.put("out.log", [])
        self.put("ro.log", [])
        self.put("links.log", [])

        # Crossing labels come from the model timeline, then the links are written
        logs = read_run(args.outdir)
        timeline = Timeline(build, logs)
        timeline.run()
        self.put("links.log", self.links([c for e in timeline.epochs for c in e.crossings]))

        # Expected outputs at a chosen latency, taken from the checker itself
        checker = Checker(args.outdir, latency_hint=LATENCY)
        checker.collect_towers = args.tower_log
        with contextlib.redirect_stdout(io.StringIO()):
            checker.run()
        # Read-back of labels and run state at a few cycles, values from the model run
        epoch = checker.timeline.epochs[-1]
        status_reads = []
        for crossing in epoch.crossings[100::250]:
            cycle = crossing.cycle + 2
            status = crossing.state
            status_reads.append(len(self.apb) + 3)
            if epoch.first_strobe is not None and epoch.first_strobe < cycle - 1:
                status |= 4
            if epoch.first_marker is not None and epoch.first_marker < cycle - 1:
                status |= 8
            for addr, value in ((0x00014, crossing.bcn), (0x00018, crossing.orbit),
                                (0x0001C, crossing.event_count), (0x00008, status)):
                self.apb.append(f"{cycle} R {addr:05x} {value:08x} 0 0 {cycle - 1}")
        self.put("apb.log", self.apb)

        frames = checker.expected_frames
        last = checker.logs.end_cycle - 8
        out = [f"{c} " + " ".join(f"{w:016x}" for w in frames[c])
               for c in sorted(frames) if c <= last]
        self.put("out.log", out)
        self.put("ro.log", self.events(checker))
        if args.tower_log:
            arrays = checker.tower_arrays
            self.put("towers.log", [f"{t0 + TOWER_DELAY} " + " ".join(f"{v:06x}" for v in
                                                                       arrays[t0].flat)
                                    for t0 in sorted(arrays)
                                    if t0 + TOWER_DELAY < checker.logs.end_cycle - 1])
            self.put("meta.txt", meta + ["tower_log=1"])

        # STATUS [4] follows the occupancy of the events just written
        again = Checker(args.outdir, latency_hint=LATENCY)
        with contextlib.redirect_stdout(io.StringIO()):
            again.run()
        steps = again.readout.occupancy(again.timeline.epochs[-1])
        for position in status_reads:
            fields = self.apb[position].split()
            cycle = int(fields[0])
            held = ([0] + [h for c, h in steps if c <= cycle - 1])[-1]
            if DERAND_SLOTS - held < BUSY_FREE_SLOTS:
                fields[3] = f"{int(fields[3], 16) | 16:08x}"
                self.apb[position] = " ".join(fields)
        self.put("apb.log", self.apb)

    def events(self, checker):
        lines = []
        for epoch in checker.timeline.epochs:
            lines += self.epoch_events(checker, epoch)
        return lines

    def epoch_events(self, checker, epoch):
        rng = self.rng
        crossings = epoch.crossings
        accepts = [c for c in crossings if c.accept]
        stall_until = accepts[0].cycle + self.args.stall if accepts else 0
        lines = []
        ends = []
        cycle = 0
        number = 0
        drops = 0
        for crossing in crossings:
            if crossing.ecr:
                number = 0
            if not crossing.accept:
                continue
            event_number = number
            number += 1
            if sum(1 for end in ends if end > crossing.cycle + 2) >= 16:
                drops += 1
                continue
            latency = crossing.physics.scalars["L1_LATENCY"]
            pre, post = crossing.physics.window()
            target = crossings[crossing.index - latency]
            words = [event_number | target.data_bcn << 32 | pre << 48 | post << 50 | drops << 52,
                     target.data_orbit | (target.index % 512) << 32]
            drops = 0
            for offset in range(-pre, post + 1):
                record = checker.records.get((epoch.number, target.index + offset),
                                             [0] * RECORD_WORDS)
                words += record if offset == 0 else record[:REC_BASE_WORDS]
            cycle = max(cycle + 1, crossing.cycle + EVENT_DELAY, stall_until)
            for index, word in enumerate(words):
                while rng.random() < 0.5:
                    cycle += 1
                lines.append(f"{cycle} {word:016x} {int(index == len(words) - 1)}")
                cycle += 1
            ends.append(cycle - 1)
        return lines

    def put(self, name, lines):
        with open(os.path.join(self.args.outdir, name), "w", encoding="ascii") as handle:
            handle.write("".join(line + "\n" for line in lines))


def main():
    parser = argparse.ArgumentParser(description="Write the logs of a synthetic run.")
    parser.add_argument("outdir")
    parser.add_argument("--name", default="model_loopback")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--build", choices=sorted(BUILDS), default="small")
    parser.add_argument("--crossings", type=int, default=400)
    parser.add_argument("--accept-rate", type=float, default=0.03)
    parser.add_argument("--plateau", action="store_true")
    parser.add_argument("--saturate", action="store_true")
    parser.add_argument("--crc-error", action="store_true")
    parser.add_argument("--lane-loss", action="store_true")
    parser.add_argument("--phase-jump", action="store_true")
    parser.add_argument("--orbit-error", action="store_true")
    parser.add_argument("--reset-mid", action="store_true")
    parser.add_argument("--stop", action="store_true", help="STOP while accepts arrive")
    parser.add_argument("--stall", type=int, default=0, help="sink stalled for this many cycles")
    parser.add_argument("--tower-log", action="store_true",
                        help="collected tower arrays at T0 + 8 in towers.log")
    Generator(parser.parse_args()).run()


if __name__ == "__main__":
    main()
