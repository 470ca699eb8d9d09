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

- 36 input lanes of 64-bit words, one 576-bit frame per lane and crossing, with frame lock, CRC-16 and crossing-number checks and four tagged frame slots per lane that absorb 0 to 16 cycles of skew.
- Per-tower, per-layer calibration (pedestal, 8-bit gain, noise threshold, mask), double-buffered.
- Electron/photon finder with asymmetric 3x3 local maxima, 2x2 clusters, isolation ring and hadronic veto.
- Jet finder with 9x9 (or 7x7) sums from strip sums, seeds as separable maximum filters, and per-row pile-up densities from a reciprocal table.
- Feed-forward partial sorters for the 16 leading jets (of 32 tiles) and clusters (of 128 tiles).
- ET, HT, Ex and Ey with saturation flags.
- Four 64-bit output lanes with crossing number, orbit and CRC-16, at one fixed latency.
- 512-crossing latency buffer, 16-event derandomizer and AXI4-Stream readout with busy.
- Input and output spies, input playback.
- APB4 register port in its own clock domain, timing port with flywheels for strobe and orbit marker, run states with double-buffered physics registers.
- Build defines for the core size (4 to 16 by 4 to 32), the jet window (7 or 9) and the object count (8 to 16).

## Build and test

The tools are Verilator 5.052, slang, Yosys 0.69 with `read_slang`, and Python 3
with NumPy and SciPy.

| Command      | What it does                                                          |
|--------------|-----------------------------------------------------------------------|
| `make test`  | Unit tests, top-level tests against the reference model, model self-test |
| `make lint`  | Verilator `-Wall` and slang on every shipped build                    |
| `make elab`  | Yosys reads the whole design and checks for latches, loops and undriven or multiply driven nets |
| `make mutants` | Runs the mutants of the units that have joined (dv/mutants)         |

The test command is `make test`. CI runs `.ci/run`, which calls `make lint`,
`make elab`, `make test` and `make mutants`.

## Measured results

The figures below were measured at the default build (16 x 32 core, 9 x 9 jets,
16 objects) with `SEED=1`. Every top-level test compares every output frame,
readout event and record bit by bit with the reference model in `dv/model`.

| Target (requirement) | Measured | Make target |
|---|---|---|
| Latency at most 45 cycles from T0, the same for every crossing | 28 cycles on every crossing of every top-level test | `make top-smoke` and every `top-*` |
| A new crossing every nine cycles, none dropped | Frames nine cycles apart with an unbroken crossing-number sequence over 10,000 crossings | `make top-accuracy` |
| Readout: no lost accept and no busy at 1 in 40 accepts, at most 8 in 128, 3-crossing windows, sink ready half the cycles | 111 accepts in 4,200 crossings, 0 dropped, `busy_o` never asserted | `make top-readout` |
| Ex and Ey within 0.1% of ET plus one LSB of a float64 computation over 10,000 crossings | Worst case 92% of the allowance (Ey = -12 against -11.008 at ET = 78) | `make top-accuracy` |
| All other outputs bit-exact to the reference model | Every compared frame, event and record equal | every `top-*` |
| Derandomizer full | 20 accepts with the sink stalled: 16 taken, 4 dropped and reported in the next header | `make top-derand_full` |

Synthesis to ASAP7 (pre-layout, ideal clocks, slow corner for setup and fast
corner for hold, 2778 ps clock) has been run for the small build and for each
unit of the default build. The full default build has not been synthesized.
The figures and the flow are in `syn/README.rst`.

| Build | Cells (without macros) | Macros | Worst setup slack | Worst hold slack | Make target |
|---|---|---|---|---|---|
| Small (4 x 8 core, 7 x 7 jets, 8 objects) | 631,630 | 27 | -127.1 ps (lane CRC) | -1.9 ps (into a register-file macro) | `make synth-small` |
| Default, `dbk_link_rx` alone | 221,352 | 36 fakeregfile_64x64 | -162.0 ps (lane CRC) | -1.9 ps | `make synth-unit SYN_CONFIG=default UNIT=dbk_link_rx` |
| Default, every other unit alone | 5,057 to 1,172,640 per unit | 21 fakeram7_256x256, 5 fakeram7_64x256 | 305.3 ps or more | 0.0 ps or more | `make synth-unit SYN_CONFIG=default UNIT=<module>` |

## Known issues

- Coverage, formal proofs and the mutants beyond the 30 drawn are not yet in CI, although every unit now runs at the top level.
- Place and route (`make pnr`) has not been run, and the gate-level simulation of the routed netlist has not been done. Timing at 360 MHz is therefore not signed off.
- Timing misses 360 MHz in the lane receiver by 162 ps at the slow corner (`make synth-unit SYN_CONFIG=default UNIT=dbk_link_rx`). Its CRC is written as 64 chained one-bit steps and synthesis keeps a chain of about 54 XOR levels. A parallel CRC matrix is the fix and has not been made yet.
- Hold slack is -1.9 ps at the fast corner from a flip-flop straight into a register-file macro, before any hold repair.
- The full default build has not been synthesized (`make synth`), and paths between units are untimed. The units of the default build add up to 2,613,726 cells without the jet sorter, about twice the architecture's estimate of 1.0 to 1.3 million. `dbk_tower_cal` alone is 1,172,640 cells, 740,322 of them in its calibration-table register block. The small build is 631,630 cells, far past the size at which layout must go unit by unit, so the layout plan needs revisiting.
- `dbk_ctrl` drives the crossing tag through a combinational path with a 12-bit add into `dbk_link_rx`. This path between units has not been timed.
- The jet sorter of the default build was not synthesized, because `synth-unit` cannot set module parameters. The cluster sorter meets timing alone before layout.
- Spy recording and playback are tested in the spy unit test only. No top-level test enables playback, and the reference model does not model it.
- A real strobe or orbit-marker phase change after STROBE_CONFIRM is tested in the control unit test only, not at the top level.
- The unit testbenches of the control and spy units were written by the designer of those units. Their expected values come from the specification but are not an independent implementation.
- A jet seed at the core edge uses zero towers beyond the array in its 3x3 comparisons four towers into the halo, so it can differ from the decision of the neighbouring chip. This is the specified behaviour.
- Of the 30 drawn mutants (deliberate test bugs, `dv/mutants/mutants.tsv`), 19 are caught by their unit tests and 2 are waived as equivalent (rows 10 and 23). The other 9 survive. They are listed in `dv/known_issues.txt` with the reason each is not caught, and `make mutants` reports them without failing. Most change the reset value of a register that is loaded before use, and none has an equivalence proof yet.
- No test fails. The list of known failing tests in `dv/known_issues.txt` is empty.

## Documents

- `doc/interface.rst`: ports, frames, timing and registers.
- `doc/microarchitecture.rst`: units, internal buses, latency budget.
- `doc/design_review.rst`: review findings and the tests that cover them.
- `sw/dbk_regs.h`: register addresses for software.
