# Dubreka-CJT

Dubreka-CJT is a Level-1 calorimeter trigger processor block in SystemVerilog.
Every bunch crossing (nine cycles of one 360 MHz clock) it takes 960 towers over
36 input lanes, finds electron/photon clusters and pile-up-subtracted jets in a
16 x 32-tower core, sorts the 16 leading objects of each kind, computes energy
sums and sends them on four output lanes at one fixed latency. A latency buffer
and a derandomizer read out accepted crossings on a 64-bit AXI4-Stream port, and
an APB4 port in its own clock domain reaches every register.

```
 link_data_i[36] ──► dbk_link_rx ──► dbk_tower_cal ──► dbk_tower_stream ──┬─► dbk_egamma ──► dbk_sorter (clusters) ──┐
  (64 b per lane)    lock, CRC,      pedestal, gain,   six row groups     ├─► dbk_pileup ─┐                          │
        ▲            4 frame slots   threshold, mask   + flush group      ├─► dbk_jet ◄───┘──► dbk_sorter (jets) ────┤
        │                 │                                               └─► dbk_esums ◄── jet E_T ─────────────────┤
   dbk_spy ◄──────────────┘ (input spy, playback)                                                                    ▼
        ▲                                                                      out_data_o[4] ◄── dbk_out_fmt ◄───────┘
        └────────────────── output spy ◄──────────────────────────────────────────────────────────┤ record
 bc_strobe_i, orbit_i,  ──► dbk_ctrl (timing, run states, APB4 bridge, register bus)               ▼
 l1a_i, ecr_i               ▲ pclk_i / APB4                               ro_t*_o ◄── dbk_readout (latency buffer,
                                                                                       derandomizer, AXI4-Stream)
```

## Features

- 36 input lanes of 64-bit words, one 576-bit frame per lane and crossing, with frame lock, CRC-16 and crossing-number checks and four tagged frame slots per lane that absorb 0 to 16 cycles of skew. Every CRC-16 is one parallel tap matrix built from the polynomial.
- Per-tower, per-layer calibration (pedestal, 8-bit gain, noise threshold, mask), double-buffered.
- Electron/photon finder with asymmetric 3x3 local maxima, 2x2 clusters, isolation ring and hadronic veto.
- Jet finder with 9x9 (or 7x7) sums from strip sums, seeds as separable maximum filters, and per-row pile-up densities from a reciprocal table.
- Feed-forward sorters: one pruned Batcher odd-even merge network per sorter sorts the batches of a crossing, and a pipelined tree of bitonic top-K merges combines them. 16 leading jets of 32 tiles (131 comparators, 8 cycles) and 16 clusters of 128 tiles (318 comparators, 13 cycles).
- ET, HT, Ex and Ey with saturation flags.
- Four 64-bit output lanes with crossing number, orbit and CRC-16, at one fixed latency.
- 512-crossing latency buffer, 16-event derandomizer and AXI4-Stream readout with busy.
- Input and output spies, input playback.
- APB4 register port in its own clock domain, timing port with flywheels for strobe and orbit marker, run states with double-buffered physics registers. The scalar physics registers of the finders and sums share one register block.
- Build defines for the core size (4 to 16 by 4 to 32), the jet window (7 or 9) and the object count (8 to 16).

## Build and test

The tools are Verilator 5.052, slang, Yosys 0.69 with `read_slang`, SymbiYosys
with Yices and Bitwuzla, and Python 3 with NumPy and SciPy. Synthesis and
layout use OpenSTA and the OpenROAD flow with the ASAP7 platform.

| Command | What it does |
|---|---|
| `make test` | Builds every simulation model once (with line, branch and user coverage), then runs the unit tests, the top-level tests against the reference model, one top-level test of each swept build, the model self-test and the register map check, `JOBS` at a time |
| `make lint` | Verilator `-Wall` and slang on the shipped and swept builds |
| `make elab` | Yosys reads the default, small and swept builds and checks for latches, loops and undriven or multiply driven nets |
| `make coverage` | Merges the coverage data of `make test` (running what is missing), fails below 90% of RTL lines or branches or on a cover point of the test plan that was never hit |
| `make formal` | SymbiYosys proofs of the readout order, the register bridge, the crossing flywheel, the lane frame slots and the sorter (`doc/formal.rst`) |
| `make mutants` | Plants each mutant of `dv/mutants/mutants.tsv` in a copy and runs its test or equivalence proof |
| `make sweep` | Lint, elab and a top-level test of each swept build one after another (`dv/sweep/README.rst`) |
| `make synth` | Bottom-up synthesis of the default build and timing of the whole at both corners (outside CI) |
| `make pnr` | Layout of the small build unit by unit (outside CI, `syn/pnr/README.rst`) |
| `make gate-reset`, `make gate-top` | Gate-level checks of the small build netlist (outside CI) |

The test command is `make test`. CI runs `.ci/run`, which calls `make lint`,
`make elab`, `make test`, `make coverage`, `make formal` and `make mutants`.

## Measured results

The figures below were measured at the default build (16 x 32 core, 9 x 9 jets,
16 objects) with `SEED=1`. Every top-level test compares every output frame,
readout event and record bit by bit with the reference model in `dv/model`.

| Target (requirement) | Measured | Make target |
|---|---|---|
| Latency at most 45 cycles from T0, the same for every crossing | 32 cycles on every crossing of every default-build test (22 at the small build) | `make top-smoke` and every `top-*` |
| A new crossing every nine cycles, none dropped | Frames nine cycles apart with an unbroken crossing-number sequence over 10,000 crossings | `make top-accuracy` |
| Readout: no lost accept and no busy at 1 in 40 accepts, at most 8 in 128, 3-crossing windows, sink ready half the cycles | 111 accepts in 4,200 crossings, 0 dropped, `busy_o` never asserted | `make top-readout` |
| Ex and Ey within 0.1% of ET plus one LSB of a float64 computation over 10,000 crossings | Worst case 92% of the allowance (Ey = -12 against -11.008 at ET = 78) | `make top-accuracy` |
| All other outputs bit-exact to the reference model | Every compared frame, event and record equal | every `top-*` |
| Readout soak at the same accept rules, windows and sink | 100,000 crossings, 2,488 accepts (densest 8 in 128), 2,488 events in accept order and equal to the model, RO_LOST 0 on every read, `busy_o` never asserted, peak occupancy 5 slots (testbench count, 20,152 RO_STATUS reads and the model), sink ready in 49.95% of cycles; on a loaded machine the simulation took 43 minutes and the model check 29 minutes and 5.4 GB | `make top-soak` |
| Densest accept pattern (8 accepts in consecutive crossings every 128), L1_LATENCY 500, same windows and sink | 4,096 crossings, 260 accepts, 260 events in accept order and equal to the model, 0 lost, `busy_o` never asserted, peak occupancy 8 slots (testbench count, 839 RO_STATUS reads and the model); 2 minutes | `make top-soak_dense` | `make top-soak_dense` |
| Derandomizer full | 20 accepts with the sink stalled: 16 taken, 4 dropped and reported in the next header | `make top-derand_full` |
| Parameters across their range | Six builds cover CORE_ETA 4 and 16, CORE_PHI 4 and 32, JET_WINDOW 7 and 9, NUM_OBJECTS 8, 12 and 16 and every pairing of the three; each is linted, elaborated and passes a random top-level test | `make lint`, `make elab`, `make test` (`sweep-top-*`) |
| Coverage, at least 90% of RTL lines and branches | 96.9% of lines and 97.4% of branches; all 50 cover points of the test plan hit (before the six halo-maximum points were added, which `top-small` and `top-corners` hit) | `make coverage` |

Synthesis to ASAP7 (pre-layout, ideal clocks, slow corner for setup and fast
corner for hold, 2778 ps clock) is described in `syn/README.rst`.

| Build | Cells (without macros) | Macros | Worst setup slack (slow) | Worst hold slack (fast) | Make target |
|---|---|---|---|---|---|
| Default, synthesized bottom up and timed as one design | 2,662,784 | 62 | +337.0 ps (Ex accumulator in `dbk_esums`) | -1.9 ps (flip-flop straight into a register-file macro) | `make synth` |
| Small, synthesized bottom up and timed as one design | 633,283 | 27 | +768.2 ps (Ey accumulator in `dbk_esums`) | -1.9 ps (the same macro path) | `make synth-small` |

Layout (`make pnr`) goes unit by unit at the small build (4 x 8 core, 7 x 7 jets,
8 objects), because the small build is 633,283 cells before layout. Port delays
are taken from the clock at one of the block's own registers, so no input fails
hold after clock tree synthesis. Six blocks are laid out with every net
routed, no DRC violation and positive setup and hold slack at both corners. The
other blocks are listed under known issues.

| Block (small build) | Cells | Setup WC / BC | Hold WC / BC | Make target |
|---|---|---|---|---|
| `dbk_ctrl` | 3,925 | 1249.0 / 1782.1 ps | 40.1 / 27.8 ps | `make pnr-dbk_ctrl` |
| `dbk_tower_cal_layer` (one layer of one tower slot) | 670 | 1658.6 / 1962.0 ps | 38.9 / 36.8 ps | `make pnr-dbk_tower_cal_layer` |
| `dbk_sorter`, jet instance | 626 | 1646.9 / 1966.8 ps | 79.1 / 51.7 ps | `make pnr-dbk_sorter_jet` |
| `dbk_sorter`, cluster instance | 6,858 | 870.6 / 1623.8 ps | 42.3 / 31.2 ps | `make pnr-dbk_sorter_eg` |
| `dbk_out_fmt` | 10,543 | 1653.2 / 1949.8 ps | 50.6 / 24.7 ps | `make pnr-dbk_out_fmt` |
| `dbk_lane_rx` (one lane receiver with its register-file macro) | 4,108 | 1381.1 / 1846.3 ps | 50.6 / 16.6 ps | `make pnr-dbk_lane_rx` |

The synthesized small-build netlist, started from X in Icarus, leaves reset with
every control output known (`make gate-reset`), and it passes the small
top-level test against the reference model with every frame, readout event and
APB transfer equal (`make gate-top`, seeds 1 and 2, zero delay).

## Known issues

- `make synth` and `make synth-small` fail on hold only: -1.9 ps at the fast corner, from a lane receiver's input register straight into its register-file macro (0 levels). The macro model exists for one corner only. No RTL fix is planned, because hold repair fixes it in layout: the laid-out lane receiver meets hold at the fast corner with +16.6 ps, with a hold-repair margin of 20 ps for that block. Setup is met with +337.0 ps and +768.2 ps. The synthesis and layout figures are those of the RTL before a clean-up that renamed registers and replaced literals by named constants, which was not synthesized again.
- The default build is 2,662,784 cells before layout (`make synth`), about twice the architecture's estimate. `dbk_tower_cal` is 1,172,012 of them, most in the calibration table's register block (one load mux per bit of the shadow and active copies). Merging the byte strobes once and decoding one entry made that block larger (158,239 against 149,266 cells at the small build, `make synth-unit SYN_CONFIG=small UNIT=dbk_tower_cal`), so the per-entry write path was kept. A clock-gate wrapper would remove most of the muxes and is not yet built.
- `make pnr` fails. `dbk_ctrl`, `dbk_out_fmt`, `dbk_tower_cal_layer`, both sorters and `dbk_lane_rx` have a complete layout. `dbk_spy` did not route in two attempts (the second, with its macros in fixed stacks, left 2,871 router violations at 90 % of the first pass and was stopped by the system at 7.1 GB). `dbk_readout` (macros in fixed stacks) reached global routing with positive setup slack and no hold violation, and `dbk_esums` reached detailed placement, but none finished on the shared machine. `dbk_tower_stream` was started late, and `dbk_pileup`, `dbk_jet_seed` and `dbk_jet_sum` were not started. No block has missed after two attempts. `dbk_egamma` has no sub-block modules and the calibration has no lane-slice module, so neither can be laid out in parts (`syn/pnr/README.rst`).
- Both gate-level checks run at zero delay without SDF, on the netlist before the naming clean-up. `make gate-top` needs 7.4 GB for its Verilator build. `make gate-ctrl` was not run again.
- The first output word leaves 32 cycles after T0, one cycle past the architecture's budget row (T0+31), because the formatter needs its results three cycles before word 0. The jet sorter finishes at T0+27 against a budget of T0+26. Both are within the 45-cycle limit.
- The bridge proofs are bounded (40 and 32 steps), and that every access ends is checked only in simulation. The sorter proof is bounded at 14 steps with E_T limited to its low three bits. The readout and lane-slot proofs replace the RAMs with free data, so record contents are not proved (`doc/formal.rst`).
- Of the 30 drawn mutants (deliberate test bugs, `dv/mutants/mutants.tsv`), 20 are caught by tests or a property check and 7 are proved equivalent by k-induction in `make mutants`. Rows 10 and 31 are waived as equivalent (row 31 changes a latency function at an argument that no call uses). Row 5 survives: it is equivalent up to a rotation of a lane's four frame slots, which the register-matching proof cannot show. The proofs start registers that have no reset at 0 in both copies and run the calibration and spy at the small build (`dv/mutants/README.rst`).
- Toggle coverage is not collected.
- `make top-prdata` fails. A successful write to a calibration word returns PRDATA 0x00010000 (the reset value of the word) where the register access rules require 0. It was seen with `SEED=1` on the small build at 0x02000, 0x02004 and 0x025FC in IDLE. Every other write of the test, every refused write and every refused read returned 0.
- For a command or accept trigger the model accepts either of two adjacent crossings, as the specification allows. The input spy words of a lane with a marker error are not compared, because the specification gives the recorded words for a CRC error only. Playback across a core reset, a capture over rows written by APB, a CRC-error lane in the input spy, arming and accept triggers, and the PRDATA rule are tested on the small build only. The reference model checks PRDATA on refused reads, but PRDATA on writes is checked only by the testbench in `top-prdata` and `top-playback_reset`.
- Toggle coverage is not collected.
- The `make top-soak` figures come from a run whose testbench compared each RO_STATUS read with its own occupancy count taken without the delays of the specification (a slot shown three cycles after the accept, freed one cycle after the last word). That comparison failed on one read (0 slots held at cycle 664,608, two cycles after a last word and three before the next accept), which the specification allows, and the run reported TEST FAILED for it alone. The reference model passed the same run, including all 20,152 RO_STATUS reads. The count now follows the specification's timing, and the reference model checks every RO_STATUS read with that timing. The full 100,000-crossing run has not been repeated with the corrected testbench.
- CI is still slower than its half-hour aim here. The scenario tasks of the top-level testbench are methods of a class, so Verilator compiles each as its own function, and the default top-level model builds in about 10 minutes with two jobs on a loaded machine (down from about 50). A full `.ci/run` on a clean clone with `JOBS=4` took 62 minutes beside four layout runs (model builds 28 minutes, tests 4.4 minutes), so it was not timed on an idle or a two-core machine. The swept models are still built without optimization.
- In the corner test, the late lane's alignment-error count is checked against a range of about five crossings, because the specification gives no delay from a crossing's read to the counter register. Its relock crossing assumes that the receiver finds no false marker in the three word windows after the lock drop, which has a small data-dependent chance. Its crossing-number and unlock counts, and the crossing-number count of lane 13, are checked as at least one.
- `dbk_top` derives the output start delay from the sorter latency function but from fixed latencies of the finders and sums, so a pipeline change in `dbk_egamma`, `dbk_jet` or `dbk_esums` is caught only by the formatter's in-time assertions. Register-map range ends are literals in several register blocks rather than names of the register package.
- A jet seed at the core edge uses zero towers beyond the array in its 3x3 comparisons four towers into the halo, so it can differ from the decision of the neighbouring chip. This is the specified behaviour.

## Documents

- `doc/interface.rst`: ports, frames, timing and registers.
- `doc/microarchitecture.rst`: units, internal buses, sorter networks, unit boundaries, latency budget.
- `doc/design_review.rst`: review findings and the tests that cover them.
- `doc/test_plan.rst`: cover points and the tests that hit them.
- `doc/formal.rst`: formal proofs, their modes and depths.
- `syn/README.rst`, `syn/pnr/README.rst`: synthesis, timing and layout.
- `sw/dbk_regs.h`: register addresses for software.
