# Dubreka-CJT

Dubreka-CJT is a Level-1 calorimeter trigger processor block in SystemVerilog.
Every bunch crossing (nine cycles of one 360 MHz clock) it takes 960 towers over
36 input lanes, finds electron/photon clusters, isolated tau candidates and
pile-up-subtracted jets in a 16 x 32-tower core, sorts the 16 leading objects of
each kind, computes energy sums and sends them on four output lanes at one fixed latency. A latency buffer
and a derandomizer read out accepted crossings on a 64-bit AXI4-Stream port, and
an APB4 port in its own clock domain reaches every register.

```
 link_data_i[36] ──► dbk_link_rx ──► dbk_tower_cal ──► dbk_tower_stream ──┬─► dbk_egamma ──► dbk_sorter (clusters) ──┐
  (64 b per lane)    lock, CRC,      pedestal, gain,   six row groups     ├─► dbk_egamma ──► dbk_sorter (taus) ──────┤
        ▲            4 frame slots   threshold, mask   + flush group      ├─► dbk_pileup ─┐                          │
        │                 │                                               ├─► dbk_jet ◄───┘──► dbk_sorter (jets) ────┤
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
- Per-tower, per-layer calibration (pedestal, 8-bit gain, noise threshold, mask), double-buffered. The table is built from banks of 32 towers on gated clocks (one integrated clock gate per written word, one per bank for the copy into the active set), so no table flip-flop has a load multiplexer.
- Electron/photon finder with asymmetric 3x3 local maxima, 2x2 clusters, isolation ring and hadronic veto.
- Tau finder with isolation: the same pipeline modules with one parameter that moves the seeds and clusters to the tower total and leaves out the hadronic sums and veto, with registers of its own (TAU_SEED_THRESHOLD, TAU_ISO_FRACTION).
- Jet finder with 9x9 (or 7x7) sums from strip sums, seeds as separable maximum filters, and per-row pile-up densities from a reciprocal table.
- Feed-forward sorters: one pruned Batcher odd-even merge network per sorter sorts the batches of a crossing, and a pipelined tree of bitonic top-K merges combines them. 16 leading jets of 32 tiles (131 comparators, 8 cycles), and 16 clusters and 16 taus of 128 tiles each (318 comparators, 13 cycles).
- ET, HT, Ex and Ey with saturation flags. The row sums accumulate in carry-save form, so no carry-propagate add closes a loop.
- Four 64-bit output lanes with crossing number, orbit and CRC-16, at one fixed latency.
- 512-crossing latency buffer of 28-word records, 16-event derandomizer and AXI4-Stream readout with busy. The tau words are sent with the record of the triggered crossing only, and the serializer sends the segments of an event, and consecutive events, with no idle cycle between them.
- Input and output spies, input playback.
- APB4 register port in its own clock domain, timing port with flywheels for strobe and orbit marker, run states with double-buffered physics registers. The scalar physics registers of the finders and sums share one register block.
- Build defines for the core size (4 to 16 by 4 to 32), the jet window (7 or 9) and the object count (8 to 16).

## Build and test

The tools are Verilator 5.052, slang, Yosys 0.69 with `read_slang`, SymbiYosys
with Yices and Bitwuzla, and Python 3 with NumPy and SciPy. Synthesis and
layout use OpenSTA and the OpenROAD flow with the ASAP7 platform. The make
targets are listed below.

| Command | What it does |
|---|---|
| `make test` | Builds every simulation model once (the top-level and unit models with line, branch and user coverage, the swept models without), then runs the unit tests, the top-level tests against the reference model, one top-level test of each swept build, the model self-test and the register map check, `JOBS` at a time |
| `make lint` | Verilator `-Wall` and slang on the shipped and swept builds |
| `make elab` | Yosys reads the default, small and swept builds and checks for latches, loops and undriven or multiply driven nets, and slang checks the parameters that the layout configuration types for the formatter and the jet sorter against the elaborated `dbk_top` |
| `make coverage` | Merges the coverage data of `make test` (running what is missing), fails below 90% of RTL lines or branches or on a cover point of the test plan that was never hit |
| `make formal` | SymbiYosys proofs of the readout order, the register bridge, the crossing flywheel, the lane frame slots, the sorter and the clock-gate wrapper (Formal Proofs, section 2) |
| `make mutants` | Plants each drawn mutant of `dv/mutants/mutants.tsv` in a copy and runs its test or equivalence proof |
| `make mutants-all` | The same for every row of the table, drawn or placed by hand (outside CI, before a release and after a change to a unit or to the test of one of its rows) |
| `make sweep` | Lint, elab and a top-level test of each swept build one after another (Parameter Sweep, section 1) |
| `make top-soak` | Readout soak of 100,000 crossings at the readout target's accept rules (outside CI, about 20 minutes and 5.4 GB) |
| `make synth`, `make synth-small` | Bottom-up synthesis of the default (small) build and timing of the whole at both corners (outside CI). Fails below 556 ps of setup slack at the slow corner (a fifth of the period, for wires) or below 0 at the fast corner, and reports hold only, because hold is closed after clock tree synthesis and signed off by `make pnr` |
| `make synth-unit UNIT=<u> SYN_CONFIG=<b>` | One unit of `dbk_top` synthesized and timed alone (outside CI) |
| `make pnr` | Layout of the small build block by block, for every block whose layout row does not stand for the tree, then `make pnr-summary` (outside CI, Layout, section 2) |
| `make pnr-<block>`, `make pnr-summary` | One block laid out and its row written with the layout-input fingerprint of its commit; every row checked against the fingerprints of the tree, and every module of `dbk_top` with logic of its own found in a block (outside CI) |
| `make gate-reset`, `make gate-top` | Gate-level checks of the small build netlist (outside CI) |

The test command is `make test`. CI runs `.ci/run`, which calls `make lint`,
`make elab`, `make test`, `make coverage`, `make formal` and `make mutants`.
The last two need no simulation model. With four or more jobs `.ci/run` starts
them first at low priority beside the others, and with fewer it runs them after
`make coverage`, so that no more than `JOBS` heavy processes run at once. Their
output always follows that of `make coverage`.

Every heavy job (a model build, lint, an elab run, the proofs, the build or
proof of a mutant) also waits until its memory share fits into a budget of
12 GB (`MEMORY_BUDGET`) beside the shares of the jobs already running. A share
is the peak measured for its job with at least a fifth added, and the Makefile
gives each figure beside its job. The background steps of `.ci/run` hold at
most the budget less the share of the default top model, so that this model
never waits for them. Note that a share is a measured figure and not an enforced limit. A
job that grows past its share is not stopped, so the shares must be measured
again when the models grow.

## Measured results

The figures below were measured at the default build (16 x 32 core, 9 x 9 jets,
16 objects) with `SEED=1`. Every top-level test compares every output frame,
readout event and record bit by bit with the reference model in `dv/model`,
taus included. Commit b7c37f1 holds the tau finder, and its figures come from
`.ci/run` on a clean clone with an empty HOME unless the row says otherwise.
Commit e58c62c is release 1.0 (section Release).

| Target (requirement) | Measured | Commit | Make target |
|---|---|---|---|
| Latency at most 45 cycles from T0, the same for every crossing | 32 cycles on every compared frame of every default-build test (22 at the small build), with the taus | b7c37f1 | `make top-smoke` and every `top-*` |
| A new crossing every nine cycles, none dropped | Frames nine cycles apart with an unbroken crossing-number sequence over 10,295 compared crossings | b7c37f1 | `make top-accuracy` |
| Readout: no lost accept and no busy at 1 in 40 accepts, at most 8 in 128, 3-crossing windows, sink ready half the cycles | 111 accepts, 111 taken, 0 dropped, 111 events of 70 words with 333 records equal to the model, `busy_o` never asserted | b7c37f1 | `make top-readout` |
| Ex and Ey within 0.1% of ET plus one LSB of a float64 computation over 10,000 crossings | 10,295 crossings, worst case 92.0% of the allowance (Ey = -12 against -11.008 at ET = 78) | b7c37f1 | `make top-accuracy` |
| All other outputs bit-exact to the reference model | Every compared frame, event and record equal, and every tau list equal to the SciPy recomputation | b7c37f1 | every `top-*` |
| Readout soak at the same accept rules, windows and sink | 100,000 crossings, 2,514 accepts (densest 8 in 128), 2,514 events of 70 words with 7,542 records in accept order and equal to the model, RO_LOST 0, `busy_o` never asserted, peak occupancy 5 slots (testbench count and model, 18,469 RO_STATUS reads checked), sink ready in 50.1% of cycles, latency 32 cycles on every frame, 1,609,648 taus compared with SciPy. Outside CI, on shared cores | b7e1435 | `make top-soak` |
| Densest accept pattern (8 accepts in consecutive crossings every 128), L1_LATENCY 500, same windows and sink | 261 accepts, 261 events of 70 words with 783 records in accept order and equal to the model, 0 lost, `busy_o` never asserted, peak occupancy 8 slots (testbench count, 747 RO_STATUS reads and the model) | b7c37f1 | `make top-soak_dense` |
| Burst pattern of design review finding T1 (8 accepts in consecutive crossings at crossings 128k for k = 0 to 7, then none until crossing 2,560), L1_LATENCY 16, same windows and sink | 64 accepts, 64 events of 70 words with 192 records equal to the model, `busy_o` never asserted, RO_LOST 0, peak occupancy 8 slots (testbench count and 469 RO_STATUS reads), longest burst 1,162 cycles from its first accept to its last word, sink ready in 50.4% of cycles | b7c37f1 | `make top-tau_burst` |
| Readout back to back | With the sink always ready, events of 30, 50 and 70 words (windows of 1, 2 and 3 crossings) leave in 30, 50 and 70 cycles, with no idle cycle between queued events | fbb61d4 | `make unit-readout` |
| Derandomizer full | 21 accepts with the sink stalled: 17 taken, 4 dropped and reported in the next header, peak 16 slots held | b7c37f1 | `make top-derand_full` |
| Parameters across their range | Ten builds cover CORE_ETA 4, 8, 12 and 16, CORE_PHI 4, 12, 20, 24, 28 and 32, JET_WINDOW 7 and 9 and NUM_OBJECTS 8, 12, 13 and 16. The six builds at the ends of the range hold every pairing of the three, and each build is linted, elaborated and passes a random top-level test against the reference model, with at least one tau compared. Six more top-level tests run on the builds at core heights 8 and 12 (lane faults at ALIGN_LATENCY copies, relock, the Ex and Ey clamps, a spy triggered by a lane failure, lanes and corners). Ten unit tests at CORE_ETA 8 and 12 (the e/gamma pipeline at both layers) and at sorter batches that are not powers of two pass against their testbench references | b7c37f1 | `make lint`, `make elab`, `make test` (`sweep-top-*`, `unit-*_e*p*`) |
| Coverage, at least 90% of RTL lines and branches | 95.8% of lines and 97.3% of branches; all 80 cover points of the test plan hit | 5bb083a | `make coverage` |
| Mutants (deliberate test bugs of `dv/mutants/mutants.tsv`), none surviving | CI runs the 38 drawn rows: 25 killed, 11 proved equivalent, rows 10 and 84 waived as equivalent. `make mutants-all` at commit 7d88207, with hand rows 94 to 101 on the tau finder: all 96 rows then in the table, 82 killed, 12 proved equivalent, rows 10 and 84 waived, none surviving (Mutants, section 4). Hand row 102 was added later and is killed by `unit-ctrl` | 5bb083a, 7d88207 | `make mutants`, `make mutants-all` |
| CI under 30 minutes on eight cores and under 90 on two | `.ci/run` on a clean clone with an empty HOME. The memory of a run is the summed resident set of its processes, read from /proc every 2 s. On two cores (`taskset -c 0,1`, `JOBS=2`, memory budget 12 GB, commit fb2fce5, with the tau finder) it passed in 83.5 minutes with at most 9.9 GB in use: model builds 32.5 minutes, 109 tests in 12.2 minutes, then coverage, proofs and the 38 drawn mutants. Another `.ci/run` of commit 5bb083a ran on the other six cores for most of that time (`taskset -c 2-7`, `JOBS=6`, budget 10 GB) and passed in 40.7 minutes with at most 8.1 GB, so neither time is of an idle machine. The last eight-core runs are the `.ci/run` of commit ea8168d on a clean checkout (28.6 minutes) and that of commit 7d88207 (`JOBS=8`, budget 12 GB, nothing else running, 26.2 minutes, at most 9.9 GB) | fb2fce5, 5bb083a, ea8168d, 7d88207 | `.ci/run` |

Synthesis to ASAP7 (pre-layout, ideal clocks, 2778 ps clock) is described in
Synthesis and Timing, section 4. `make synth` passes when setup slack is at
least 556 ps at the slow corner, a fifth of the period left for wires, and
positive at the fast corner. Hold slack is only reported there, because hold
is closed after clock tree synthesis and signed off in `make pnr`. The default
build was synthesized at commit b0bad2d, with the staged latency buffer and
the readout copy block, and the small build at commit 2f60003, before them, as
listed below. The paths into and out of the falling-edge stage of the latency
buffer, across `dbk_out_fmt` and `dbk_readout_copy`, are among those timed in
the default build.

| Build | Cells (without macros) | Macros | Worst setup slack (slow) | Worst hold slack (fast) | Commit | Make target |
|---|---|---|---|---|---|---|
| Default, synthesized bottom up and timed as one design | 2,843,938 | 68 | +994.9 ps (HT accumulator in `dbk_esums`), 36 % of the period | -6.4 ps (serializer register straight to `ro_tdata_o`, signed off in layout) | b0bad2d | `make synth` |
| Small, synthesized bottom up and timed as one design | 684,309 | 33 | +1186.2 ps (pile-up densities in `dbk_pileup`) | -6.4 ps (the same output path) | 2f60003 | `make synth-small` |

Layout (`make pnr`) takes the small build (4 x 8 core, 7 x 7 jets, 8 objects)
unit by unit, in 45 blocks from one configuration and one constraint file.
Units below about 40,000 cells are laid out whole (nine blocks), and the
calibration, link receiver, e/gamma and tau finders, jet finder and readout,
which hold only instances and wiring, are laid out as 36 sub-blocks (Layout,
section 3, maps every module to its block). `make pnr-summary` elaborates
`dbk_top` and fails, naming the module, when a module that holds logic of its
own is in no block (Layout, section 2.2). Port delays are taken from the clock
at one of the block's own registers. The latency buffer macros are clocked
later than any register, so the buffer takes its request on the falling edge
and the request changes half a cycle away from the macros' sampling edge
(Layout, section 4.1). The readout, whose 21 RAM macros need a die too large
for one router run here, is laid out as its register block, job control and
slot accounting, serializer and two RAM blocks.

A unit's `rst_ni`, which the core reset synchronizer drives, is budgeted like
any other input, the output minimum delay is -50 ps against an input minimum
of 50 ps, and recovery and removal are checked from placement on (Layout,
sections 1 and 1.1). Plain `make pnr` on a clean clone of commit 451b814 laid
out the one block whose fingerprint had changed (`dbk_readout_copy`) and then
passed `make pnr-summary`: 45 passed and 0 failed, and 52 of 52 modules with
logic of their own in a block. Every block has a row
whose layout-input fingerprint equals that of the tree, with every net routed,
no DRC violation and no negative setup, hold, recovery or removal slack at
either corner. The rows come from commits fab0860, 8cad738, b4e3e68, 56b0308,
ea8168d, c290bdf and 451b814, because the layouts take hours of this machine, so `make pnr`
lays out only the blocks whose fingerprint has changed (Layout, sections 2.1
and 4.3). The constraints bound every path between `pclk_i` and `clk_i` to one
core period. In the routed `dbk_ctrl` the bridge crossings take at most
139.7 ps from `pclk_i` to `clk_i` (8,334 ps allowed) and 170.4 ps from `clk_i`
to `pclk_i` (11,112 ps allowed) at WC, measured by
`syn/pnr/crossing_report.tcl` outside make (Layout, section 4.4). The rows are
listed below.

| Block (small build) | Cells | Setup WC / BC | Hold WC / BC | Recovery WC / BC | Removal WC / BC | Commit of the row | Make target |
|---|---|---|---|---|---|---|---|
| `dbk_tower_cal_port` (request and response of the calibration table) | 1,451 | 1712.3 / 1997.0 ps | 55.6 / 3.5 ps | 2068.7 / 2157.9 ps | 55.6 / 51.5 ps | fab0860 | `make pnr-dbk_tower_cal_port` |
| `dbk_tower_cal_ctrl` (calibration control pipeline) | 1,110 | 1908.7 / 2074.2 ps | 40.0 / 5.4 ps | 1908.7 / 2074.2 ps | 47.7 / 55.4 ps | fab0860 | `make pnr-dbk_tower_cal_ctrl` |
| `dbk_link_select` (link or playback select) | 2,613 | 1082.1 / 1407.0 ps | 66.4 / 32.9 ps | no reset pins | no reset pins | fab0860 | `make pnr-dbk_link_select` |
| `dbk_link_rx_regs` (link registers) | 2,491 | 1723.8 / 1995.5 ps | 61.2 / 6.4 ps | 1986.1 / 2112.8 ps | 61.2 / 56.6 ps | fab0860 | `make pnr-dbk_link_rx_regs` |
| `dbk_jet_seed_flag` (jet seed flags) | 4,907 | 1826.2 / 2042.2 ps | 66.4 / 9.3 ps | no reset pins | no reset pins | fab0860 | `make pnr-dbk_jet_seed_flag` |
| `dbk_jet_batch` (jet batch control) | 142 | 2078.8 / 2159.3 ps | 41.5 / 5.0 ps | 2097.4 / 2173.4 ps | 41.5 / 46.3 ps | fab0860 | `make pnr-dbk_jet_batch` |
| `dbk_jet_tile` (jet tile select) | 1,344 | 1892.2 / 2061.3 ps | 72.5 / 8.3 ps | no reset pins | no reset pins | fab0860 | `make pnr-dbk_jet_tile` |
| `dbk_jet_cand` (pile-up subtraction and jet candidates) | 643 | 1585.8 / 1629.0 ps | 43.0 / 9.3 ps | no reset pins | no reset pins | fab0860 | `make pnr-dbk_jet_cand` |
| `dbk_sorter`, jet instance | 626 | 1646.9 / 1966.8 ps | 20.9 / 8.1 ps | 2206.7 / 2214.9 ps | 20.9 / 35.7 ps | fab0860 | `make pnr-dbk_sorter_jet` |
| `dbk_tower_cal_layer` (one layer of one tower slot) | 670 | 1652.1 / 1961.9 ps | 38.5 / 10.0 ps | no reset pins | no reset pins | fab0860 | `make pnr-dbk_tower_cal_layer` |
| `dbk_sorter`, cluster instance | 6,858 | 870.6 / 1623.8 ps | 32.2 / 4.2 ps | 2186.4 / 2207.0 ps | 32.2 / 39.0 ps | fab0860 | `make pnr-dbk_sorter_eg` |
| `dbk_spy` (with its four RAM macros) | 9,141 | 1162.3 / 1672.5 ps | 40.6 / 5.3 ps | 1862.4 / 2029.4 ps | 40.6 / 40.9 ps | b4e3e68 | `make pnr-dbk_spy` |
| `dbk_tower_stream` | 17,011 | 1297.1 / 1781.1 ps | 38.3 / 4.2 ps | 1650.6 / 1928.7 ps | 38.3 / 39.0 ps | fab0860 | `make pnr-dbk_tower_stream` |
| `dbk_egamma_window` (line buffer and window of the e/gamma finder) | 17,905 | 1541.4 / 1603.0 ps | 29.9 / 7.0 ps | 2205.5 / 2210.0 ps | 29.9 / 35.4 ps | 8cad738 | `make pnr-dbk_egamma_window` |
| `dbk_pileup` | 20,012 | 1300.9 / 1794.1 ps | 55.3 / 1.8 ps | 2024.1 / 2137.4 ps | 55.3 / 45.0 ps | 56b0308 | `make pnr-dbk_pileup` |
| `dbk_jet_sum` (jet window sums) | 33,246 | 884.3 / 1597.9 ps | 65.4 / 4.8 ps | no reset pins | no reset pins | b4e3e68 | `make pnr-dbk_jet_sum` |
| `dbk_top_glue` (accept register and register-bus mux) | 662 | 1482.7 / 1584.4 ps | 0.0 / 0.0 ps | 2066.6 / 2157.1 ps | 47.3 / 48.5 ps | fab0860 | `make pnr-dbk_top_glue` |
| `dbk_esums` | 25,672 | 1278.3 / 1785.5 ps | 21.9 / 10.7 ps | 1526.1 / 1874.5 ps | 52.2 / 55.6 ps | 8cad738 | `make pnr-dbk_esums` |
| `dbk_out_fmt` (output frame formatter) | 13,295 | 1584.6 / 1908.5 ps | 41.6 / 4.6 ps | 1824.6 / 2014.1 ps | 44.2 / 44.3 ps | 56b0308 | `make pnr-dbk_out_fmt` |
| `dbk_egamma_cut` (e/gamma hadronic veto, isolation and candidates) | 10,807 | 964.6 / 1630.0 ps | 29.7 / 6.9 ps | 2206.9 / 2212.4 ps | 29.7 / 33.9 ps | 8cad738 | `make pnr-dbk_egamma_cut` |
| `dbk_egamma_row` (e/gamma quantities of one array row) | 6,788 | 1101.9 / 1707.5 ps | 70.3 / 6.9 ps | no reset pins | no reset pins | 56b0308 | `make pnr-dbk_egamma_row` |
| `dbk_ctrl` (timing, run states, APB bridge and register bus) | 4,060 | 1343.8 / 1823.9 ps | 38.4 / 4.5 ps | 1871.5 / 2047.2 ps | 50.3 / 34.1 ps | 56b0308 | `make pnr-dbk_ctrl` |
| `dbk_lane_rx` (one lane receiver with its register-file macro) | 4,103 | 1401.5 / 1848.6 ps | 38.9 / 14.6 ps | 1890.3 / 2048.3 ps | 38.9 / 41.5 ps | fab0860 | `make pnr-dbk_lane_rx` |
| `dbk_tower_cal_assemble` (assembly buffer and stream register of a lane) | 3,591 | 1549.6 / 1884.3 ps | 44.1 / 6.5 ps | 2064.9 / 2154.4 ps | 44.1 / 43.2 ps | 56b0308 | `make pnr-dbk_tower_cal_assemble` |
| `dbk_tower_cal_select` (capture, table select and layer slices of a lane) | 6,297 | 1487.9 / 1887.3 ps | 27.9 / 13.8 ps | 2199.3 / 2211.0 ps | 33.9 / 36.0 ps | 8cad738 | `make pnr-dbk_tower_cal_select` |
| `dbk_egamma_tile` (e/gamma tile seed select and cluster energy) | 5,687 | 1070.9 / 1684.5 ps | 25.2 / 5.0 ps | 2217.6 / 2216.9 ps | 25.2 / 34.4 ps | fab0860 | `make pnr-dbk_egamma_tile` |
| `dbk_link_align` (crossing tags, read decision and aligned output) | 3,814 | 1455.3 / 1875.9 ps | 39.6 / 5.1 ps | 2018.4 / 2116.8 ps | 49.2 / 47.5 ps | fab0860 | `make pnr-dbk_link_align` |
| `dbk_jet_seed_vmax` (vertical maximum filter of the jet seed) | 15,092 | 1133.6 / 1730.1 ps | 66.7 / 5.9 ps | no reset pins | no reset pins | 8cad738 | `make pnr-dbk_jet_seed_vmax` |
| `dbk_jet_seed_hmax` (horizontal maximum filter and seed eligibility) | 15,499 | 982.7 / 1665.7 ps | 47.9 / 8.6 ps | no reset pins | no reset pins | 8cad738 | `make pnr-dbk_jet_seed_hmax` |
| `dbk_jet_seed_frame` (3x3 seed sums and their row frame) | 24,234 | 1216.7 / 1751.2 ps | 57.3 / 8.1 ps | no reset pins | no reset pins | 56b0308 | `make pnr-dbk_jet_seed_frame` |
| `dbk_egamma_sums` (cluster, hadronic and ring sums of the e/gamma finder) | 18,059 | 1136.0 / 1717.7 ps | 50.8 / 4.8 ps | no reset pins | no reset pins | 56b0308 | `make pnr-dbk_egamma_sums` |
| `dbk_egamma_maxima` (local maxima of the e/gamma finder) | 3,611 | 1627.2 / 1941.7 ps | 29.7 / 4.9 ps | 2223.0 / 2219.8 ps | 29.7 / 37.7 ps | 56b0308 | `make pnr-dbk_egamma_maxima` |
| `dbk_tower_cal_bank` (one bank of 32 towers of the calibration table, with its 65 clock gates) | 18,908 | 457.5 / 1011.8 ps | 46.1 / 3.6 ps | 1312.5 / 1782.3 ps | 72.8 / 57.2 ps | 56b0308 | `make pnr-dbk_tower_cal_bank` |
| `dbk_jet_feed` (tower totals, row taps and window frame of the jet finder) | 13,153 | 1731.1 / 1979.0 ps | 21.2 / 6.7 ps | 2216.6 / 2215.0 ps | 21.2 / 31.7 ps | 56b0308 | `make pnr-dbk_jet_feed` |
| `dbk_tau_cut` (tau isolation and candidates) | 6,433 | 1058.4 / 1681.3 ps | 28.1 / 5.8 ps | 2207.1 / 2213.6 ps | 28.1 / 32.7 ps | 8cad738 | `make pnr-dbk_tau_cut` |
| `dbk_tau_row` (tau quantities of one array row) | 5,726 | 1058.9 / 1688.8 ps | 70.9 / 7.6 ps | no reset pins | no reset pins | fab0860 | `make pnr-dbk_tau_row` |
| `dbk_tau_tile` (tau tile seed select and cluster energy) | 5,072 | 1012.6 / 1682.2 ps | 24.1 / 4.9 ps | 2214.8 / 2216.4 ps | 24.1 / 35.1 ps | fab0860 | `make pnr-dbk_tau_tile` |
| `dbk_tau_maxima` (local maxima of the tau finder) | 4,340 | 1632.2 / 1934.7 ps | 29.9 / 4.9 ps | 2222.8 / 2219.7 ps | 29.9 / 37.8 ps | 56b0308 | `make pnr-dbk_tau_maxima` |
| `dbk_tau_sums` (cluster and ring sums of the tau finder) | 12,859 | 1178.4 / 1732.0 ps | 62.8 / 2.6 ps | no reset pins | no reset pins | 56b0308 | `make pnr-dbk_tau_sums` |
| `dbk_tau_window` (line buffer and window of the tau finder) | 15,957 | 1531.8 / 1599.4 ps | 29.6 / 8.2 ps | 2205.6 / 2211.0 ps | 29.6 / 34.1 ps | ea8168d | `make pnr-dbk_tau_window` |
| `dbk_readout_regs` (readout registers) | 885 | 1728.3 / 1998.4 ps | 49.0 / 2.8 ps | 1983.4 / 2114.3 ps | 49.0 / 44.6 ps | fab0860 | `make pnr-dbk_readout_regs` |
| `dbk_readout_derand` (derandomizer, with its 7 RAM macros) | 5,968 | 1629.5 / 1895.7 ps | 54.3 / 31.8 ps | no reset pins | no reset pins | 56b0308 | `make pnr-dbk_readout_derand` |
| `dbk_readout_ser` (event serializer with its record buffer) | 24,746 | 1139.2 / 1571.8 ps | 39.3 / 13.2 ps | 2063.7 / 2141.2 ps | 39.3 / 38.6 ps | 56b0308 | `make pnr-dbk_readout_ser` |
| `dbk_readout_copy` (job control and slot accounting of the readout) | 1,158 | 1443.0 / 1565.2 ps | 35.5 / 8.2 ps | 2073.7 / 2163.1 ps | 35.5 / 42.2 ps | 451b814 | `make pnr-dbk_readout_copy` |
| `dbk_readout_buffer` (latency buffer, falling-edge request stage and 14 RAM macros) | 11,367 | 541.5 / 725.0 ps | 146.3 / 121.3 ps | 854.3 / 837.5 ps | 1375.4 / 1403.2 ps | c290bdf | `make pnr-dbk_readout_buffer` |

The synthesized small-build netlist of commit 2f60003 (`make synth-small`,
684,309 cells, with the tau finder and 390 clock gates), started from X in
Icarus, left reset with every control output known (`make gate-reset`). In
Verilator, at zero delay, it passed the small top-level test and
`spy_word_write` against the reference model at seed 1 (`make gate-top`): 592
and 26,846 frames, 15 readout events with 45 records, 143 and 8,064 APB
transfers and 5,591 spy words compared, no mismatch. Both checks use RAM macro
models that, like the platform's, give unknown read data without an enabled
read. The routed `dbk_ctrl` netlist of commit a0eb303 passed the control unit
test (`make gate-ctrl`, 45,300 checks), and the routed netlist of its present
row was not checked (Layout, section 4.2).

## Release

Release 1.0 is commit e58c62c. At that commit:

- `make pnr-summary` passes: each of the 35 blocks of the small build has a
  layout row with every net routed, no DRC violation and positive setup and
  hold slack at both corners, and the layout-input fingerprint of every row
  equals that of the release tree (Layout, sections 2.1 and 4.3).
- `.ci/run` passes on a clean clone with an empty HOME, on eight cores at that
  commit and on two cores at commit 451e35a, whose RTL and tests are those of
  the release.
- `make mutants-all` ran every row of the mutant table with none surviving and
  one waived.

Release 1.0 contains faults found after it (Design Review, rows E1 to E7). A
lane with clean frames never stays locked at BCN_ERR_LIMIT 1 (E1), a STOP that
meets an orbit boundary ends the run one orbit late (E2), and a spy window
write on the ASAP7 macros writes the rest of its row back unknown (E3, data
corruption). Its layouts declared every `rst_ni` false and held outputs to
20 ps only (E4, E5), so the release of the core reset was not timed. The fixes
(commits 577e87b, 8477809, 8b0bbf6, 7ff0445 and later) are in the tree and not
in a release.

The tau finder with isolation, the first item of the later work, came after
release 1.0 and is in no release. Its RTL, reference model and tests are in the
tree, with the synthesis, layout and gate-level results above.

## Known issues

- The request into the falling-edge stage of the latency buffer has half a cycle (1389 ps) from the rising edge. Each layout block meets its own port budgets, but the sum of the record path from `dbk_out_fmt` through `dbk_readout_copy` into the stage is timed only in `make synth` (met at commit b0bad2d) and `make synth-small` (not run since the stage was added), and the readout proofs replace the stage by a stand-in, so the stage itself is exercised in simulation only (Formal Proofs, section 1).
- The derandomizer (`dbk_readout_derand`) still takes its request and write data straight from its ports. It passes hold because its port delays are taken from a macro clock pin, as it has no register; beside rising-edge registers clocked ahead of its macros, as in the latency buffer, those paths could miss hold.
- The coverage check of `make pnr-summary` matches modules by name, so one laid-out instance stands for every instance of its module, including the core reset synchronizer of `dbk_top` (laid out inside `dbk_ctrl`) and instances with other parameters.
- The core reset synchronizer of `dbk_top` and the reset tree from it to the `rst_ni` port of every unit belong to no layout block and are timed nowhere (Layout, section 1.1).
- Port hold between blocks composes with no margin for clock skew between them, and a path from an input port straight to an output port, as in `dbk_top_glue`, has about 0 ps of hold slack by construction (Layout, section 5).
- Of the ten mutant rows drawn over the lines changed for the tau finder, five are equivalent faults: rows 85, 87, 88 and 93 are proved equivalent and row 84 is waived, which brings the waived rows to two (rows 10 and 84). The draw cannot tell a branch of the other finder layer, or an elaboration check, from live logic, so hand rows 94 to 101 were added on tau-only lines of the total layer, the formatter, the serializer and the register decode (each killed by its unit test at seed 1). The ring sum and the isolation compare are shared by both layers and have no tau-only row, and the tau wiring of `dbk_top` has none, because the table's checks are unit tests and proofs. Row 90 is caught only by the assertion `slots_balance_a`, because `queued_o` of the serializer feeds that assertion alone.
- The e/gamma instance keeps its layout rows because the finder-layer parameter leaves its elaborated design unchanged. Generate blocks, unused functions and conditional operators that select between layers change the elaborated names or cells, so a later edit of these six modules must check the design hashes again (`syn/pnr/fingerprint.py --design`). The tau layer keeps one constant bit for each hadronic field (a packed struct member cannot be empty), which synthesis removes, and the cover point `had_veto_c` of `dbk_egamma_cut` cannot be hit in the tau instance.
- The small build has 8 tau tiles and N = 8, so its tau sorter never drops a candidate, and truncation of the tau list is tested at the default and swept builds only. `top-tau_burst` drains each burst of eight events within about 1 % of the 1,152-cycle burst period with the sink ready in half the cycles (1,028 to 1,162 cycles from the first accept to the last word), so one event of a burst can still be queued when the next burst starts. A sink slower than that is not tested.
- The serializer holds a 28-word record buffer and a header register (about 1,900 flip-flops), and when the port is idle the first word of an event leaves one cycle later than it would without that buffer. The readout proof checks back-to-back events by induction only, because events of 30 or more words do not finish within its bound of 16 steps, and the event length and the place of the tau words are checked in simulation only.
- The layout rows are made from several commits, several blocks at a time, because the layouts take hours at two to eight threads and up to 14.1 GB (`dbk_spy` at eight threads). Each row stands for the tree by its layout-input fingerprint (Layout, section 4.3), and records the versions of the flow and its tools. `dbk_spy` (14.1 GB), `dbk_jet_sum` (10.6), `dbk_jet_feed` (9.8), `dbk_readout_ser` (9.6) and `dbk_egamma_window` (8.6) run alone.
- `make synth` reports hold slack of -6.4 ps at the fast corner, from the serializer's output register straight to the `ro_tdata_o` ports (0 levels), which are held to 50 ps after the clock. Hold is signed off after clock tree synthesis in `make pnr`, where the laid-out serializer closes hold at +13.2 ps at BC (Synthesis and Timing, section 5).
- The default build is 2,843,938 cells before layout (`make synth`, commit b0bad2d, with the tau finder), more than twice the architecture's estimate. The calibration table on gated clocks is 531,839 cells (739,745 with a load multiplexer per bit, commit 034de3c), of which most are its 112,282 flip-flops and the inverters and buffers around them.
- The gate-level checks run at zero delay without SDF. `make gate-top` needs 6 to 7.4 GB for its Verilator build. The clock-gate cell has a model of its own for the Verilator netlist builds. The platform model was given in its place by hand (`GATE_ICG`, a copy of the one cell) and gave identical logs, but no make target does that. The STOP tests read the run control through the hierarchy, which a netlist does not keep, so the gate-level build fails them, and `make gate-top` runs `small` and `spy_word_write` only.
- The bridge proofs are bounded (43 and 32 steps), so `bridge` checks a successful response only at the last step of its bound. `bridge_ready` bounds an access without a core reset to 22 wait states at 50 steps, which reaches the first access after reset only, and assumes that units answer within three cycles and that `pclk_i` is no faster than `clk_i`. An access with the core in reset throughout is proved to end with PSLVERR within eight wait states. An access during which the core reset pulses is bounded only in simulation (256 cycles). Each bounded proof has a cover run that must reach the last step of its bound with every assumption in force. The sorter proof is bounded at 14 steps with E_T limited to its low three bits. The readout and lane-slot proofs replace the RAMs with free data, so record contents are not proved. No proof contains the calibration table. The clock-gate wrapper has a proof of its own (`clock_gate` in `make formal`, k-induction at depth 8), in which the test enable changes only at rising clock edges. Its register properties have no concurrent twin and are checked in simulation only by `unit-clock_gate_icarus`, which needs Icarus Verilog 13 because the Debian package (12.0) cannot read the wrapper.
- Mutant proofs start registers that have no reset at 0 in both copies, and the row-5 miter uses a RAM model of its own (Mutants, section 2). Row 29 follows its line into the horizontal maximum of the jet seed with the renamed signals of that module. Some rows are first stopped by an assertion of the design or of a reference checker bound into the unit. At commit 0fd0b4d, before the reference checkers moved out of the RTL, every row was run once more with the design assertions off (`scripts/mutants.py run --no-design-asserts`, which now empties the checkers of `dv/checkers` too), and the test's own checks failed every copy that the first run killed. That run was not repeated on the release commit. The row-5 miter reads the emptied assertion header of its copy in that mode and proves the row equivalent as in the first run. Row 9 is then caught only by the testbench's limit on an APB transfer, because the faulty bridge never answers. For rows 59 and 61 the first failure is then a sorter property that the testbench binds in, and a rerun with a higher error limit showed the comparison with the reference failing too. Row 80 is caught by two cases of `unit-link_rx`, a candidate read across a lock drop and a link slip after a candidate, and each catches it alone. Both need a new marker matched within two cycles of the read, so a change to the timing of the read could hide it. For a crossing in flight at an ALIGN_LATENCY copy, `unit-link_rx` accepts the old or the new latency, because the specification leaves that open. No lane error, playback or disabled lane occurs in its ALIGN_LATENCY phase, and the top-level tests `top-align_faults` and `top-align_playback` cover those. No one-line fault flips the vertical tie order of the jet seed alone, so that order has no row of its own.
- `top-stop_boundary` and `top-stop_boundary_async` read the cycle in which a STOP and an orbit boundary reach the run control through the hierarchy (`stop_i` and `boundary_i` of the run control), because no port shows it, and they require the boundary there in cycle c + 1 of a crossing whose phase-0 cycle is c. That cycle is derived from the specification (the copy and the boundary crossing's accept act in the cycle after it), which does not state it. The reference model takes the STOP's crossing freely within the transfer.
- The timing proof lets ORBIT_LENGTH change in any cycle, but its base case of 24 steps never reaches the drop of an orbit-move candidate at a wrap, so the drop is checked there by the induction step only. The cover `timing_drop` reaches it with the phase held and ORBIT_LENGTH at 16 or 17, and `unit-ctrl`, `top-orbit_length_move` and `top-orbit_length_move_short` cover it in simulation. STROBE_CONFIRM stays constant in the proof. The timing checker follows the design's one-cycle delay of STROBE_CONFIRM and ORBIT_LENGTH, which the specification allows because it gives no delay from an APB write to its register beyond the transfer.
- `top-lock_limit` writes each STOP two crossings after an orbit boundary and requires its transfer to stay a crossing away from the boundaries on either side, so each STOP has one outcome (STOPPING up to the next boundary, then IDLE, with the accepts in between ignored), which the test and the reference model check. That placement is enforced by the testbench, and the model only counts a STOP near a boundary. STOPs that meet a boundary are tested in `top-stop_boundary` and `top-stop_boundary_async` only.
- At the top level the APB bridge spaces spy window accesses about 21 core cycles apart, so `top-spy_word_write` cannot bring two word writes closer to the spy's read-modify-write than that. Closer writes are tested in `unit-spy` only. The specification leaves open what a core reset does to the spy memories and in which cycle a window write becomes visible to playback.
- The RAM wrappers give a changing pseudo-random word as read data outside a valid read in simulation. Each instance starts from a hash of its instance path and of the test seed (`SEED`, passed as `+verilator+seed+`), so different seeds show different words and a run at one seed repeats them. The 64-bit word repeats in every column of a wide RAM. The gate-level macro models give X, which Verilator (`make gate-top`) turns into one value at start-up, so only Icarus (`make gate-reset`) sees an unknown there. Row 19 of the mutant table (a spy RAM enabled while idle) is caught only by the spy's RAM enable assertions, because the extra reads change no defined output.
- Toggle coverage is not collected.
- The X checks of the design assertions (`DBK_ASSERT_KNOWN`) cannot fire in Verilator, which simulates two states, so they only act in a four-state simulator. Some assertions of the reference checkers that the simulation builds bind into the units (`dv/checkers`) rest on assumptions of their own. `copy_reads_window_a` of the readout checker numbers crossings without wrap from the record sequence numbers and assumes that an accept comes within 256 crossings of the last record. `density_is_row_mean_a` and `recip_entry_rounded_a` of the pile-up checker take the row sum and count from the design's adder tree, so an error in that tree is left to the unit and top-level tests. The batch checks of the energy-sum checker (`batch_count_restarts_a`, `run_follows_crossing_a`) assume that the batches of a crossing come on consecutive cycles, that batch runs are separated by an idle cycle and that the delay from the rows to the jets of a crossing is fixed. The checkers of the calibration layer and the jet seed frame take the depths of their pipelines as constants, so a change of depth in the unit makes them fire rather than follow it. The formal harness of the readout keeps a reference of its own beside the readout checker, because it is read with `-D SYNTHESIS`, where the checker's assertions are empty.
- `top-relock_verify` writes LOCK_GOOD while three lanes verify, and the reference model follows each lane with the old and the new value through the frames that the specification leaves free around the copy, then keeps the history that the compared frames agree with. Three to five compared frames tell the two allowed histories of lane 3 apart, because a copy that changes only LOCK_GOOD or LOCK_BAD excludes no crossing, and the test passes at seeds 1 to 12. Where the APB transfer of a LOCK_GOOD write spans an orbit boundary, the model follows the lanes across the later copy only, so the test writes 10 crossings after a boundary. `top-relock_lower` lowers LOCK_GOOD from 15 to 5 while four lanes verify, and a lane whose count has already reached the new value locks at its next good frame, as the specification requires (seeds 1 to 12, lanes 3 and 5 locked at their 12th and 6th good frames). Its lane 1 locks under the old value before the copy, so `top-relock_lower_counts` judges each lane on its own. It lowers LOCK_GOOD while four lanes hold counts of 10, 8, 5 and 2, and a lane that took the new value one copy late would fail alone. At seeds 1 to 12 the lanes lock on good frames 11, 9, 6 and 5, which shows the rule above, at and below the new value. Because the specification lets each lane switch on any frame of its window, a lane that took the new value early but locked later inside the window cannot be told from one that switched later. `top-phase_move_run` spaces its eight moves 66 crossings apart, and the reference model requires at least 50 compared frames, an orbit boundary and a frame with HT above 0 after each cut, and the same after each change in `top-align_latency_change`, which lowers and raises ALIGN_LATENCY in IDLE while crossings flow. `top-align_latency_counters` checks the lane counters exactly in the testbench. At an ALIGN_LATENCY or LANE_ENABLE copy the reference model compares every crossing in flight (phase 0 from 100 cycles before to 9 after the copy) read at the old or the new value, requires a raise to read old then new values with no gap and a lower to leave at most one crossing without a frame, and tries that crossing as read at the old value or not read. It makes this choice crossing by crossing, so a mix of old and new lane enables, or of lane states, that no single history has is accepted, and the lane counters are lenient on those few crossings. `top-align_faults` and `top-align_playback` put CRC errors, a lost and relocked lane, a disabled lane and playback on the crossings around each copy (seeds 1 to 4), with copies at one orbit position only. The earlier HUNT episodes of the test are still shorter than a status read on lanes 1 and 4, so only lane 6 shows HUNT in LANE_STATUS.
- The reference model keeps each spy memory across captures and window writes and compares every read-back word whose value the specification gives. Input spy words of a lane that is disabled, unlocked or without a complete frame of the expected crossing are undefined and not compared. The specification does not say what a core reset leaves in the spy memory, so rows not written since the last core reset are not compared either. `make top-<test>` prints the count of words not compared with each reason. At seeds 1 and 2 the only such word in the six spy and playback tests of the small build is one output spy word in `top-playback`. After a spy is armed again before its stop is seen, the model compares none of that spy's words until the next capture.
- When playback is cleared, the playback model keeps only the early cut of the played words, because both cuts agree at the first read. The crossings around that point are excluded from the comparison.
- For a command or accept trigger the model accepts either of two adjacent crossings, as the specification allows. Input spy words of a lane with a marker error or a CRC error are compared as received. Playback across a core reset, a capture over rows written by APB, a CRC-error or marker-error lane in the input spy, arming and accept triggers and the PRDATA rule are tested on the small build only. The testbench checks PRDATA in `top-prdata` and `top-playback_reset`, and the reference model checks it on every completed write and every refused read of every top-level test.
- The specification gives no delay from an APB write to its register, so `top-orbit_length_phase` accepts any crossing start inside the transfer as the first with the new ORBIT_LENGTH and cannot tell a change that acts one crossing late. `unit-ctrl` checks the exact crossing with the change landing at every cycle of a crossing. The corner test reads its lane counters hundreds of crossings after the last lane episode for the same reason.
- Builds with CORE_ETA of 8 or 12 run end to end at four sizes (8 x 20, 12 x 12, 8 x 28 and 12 x 24). `make test` runs the `small` test on each and six more tests on them: lane faults at ALIGN_LATENCY copies and relock at core height 8, the Ex and Ey clamps and a spy triggered by a lane failure at core height 12. The other tests of Parameter Sweep, section 3, were run on them by hand at seed 1 and are not in CI. `make test` also runs `lanes` at 12 x 12 and `corners` at 12 x 24, and both passed on all four sizes at seed 1 (Parameter Sweep, section 3.3). The `accuracy` test sends crossings until 10,000 of them, with a margin, have unclamped Ex and Ey by the testbench's own sums, so at 12 x 24 and seed 1, where its random SIN table clamps Ey in 486 crossings, it compares 10,309 crossings with float64 and passes (98.2 % of the allowance). The 8 x 20, 12 x 12 and 8 x 28 builds were not run again with this scenario.
- The energy sums count jet batches from reset rather than from the first-batch marker that the sorter receives, so a lost batch would misalign HT until the next core reset. No batch is lost in normal operation. In simulation `run_follows_crossing_a` pairs the k-th batch run since reset with the k-th crossing of rows and fires when the delay between them changes, so a lost batch is seen while two crossings are in flight together, but no check acts in the chip. A count restarted by the marker was tried and is not in the design, because the row sums wait in a queue of their own and must be dropped with the lost crossing to stay paired with HT, and even then a build with one core group stays misaligned.
- The corner test disables a lane that carries none of its directed towers, chosen from the tower map at each build. At the small build, at 12 x 12 and at 16 x 4 no such lane carries core towers, so a halo-only lane is disabled there and the test removes no core tower. The reference model checks every directed pattern in its compared frames by counts and flags (exactly one cluster and one jet on a plateau, none for a halo maximum, a saturated object), and the bit-exact frame comparison checks positions and energies. The array of saturated towers (pattern 14) yields no cluster or jet at any build, because its winning position lies in the halo corner, so it flags ET, Ex and Ey but neither flags nor clamps HT. At the small build the saturated tower of pattern 13 falls in the halo row and yields a saturated jet but no cluster.
- The reset tests assert `rst_ni` just after a clock edge, never in mid-cycle, and only the APB reset is asserted and released between clock edges. The reference model places a core-reset release two or three cycles after `rst_ni` rises and tries both where a strobe or a link word falls in the third cycle, but accepts a different choice for the strobe and for each lane. Only `top-spec_reset_core` keeps strobes and link words running across releases (its second and third), one and three cycles before a strobe, and the third-cycle strobe is covered by the model's self-test only. Whether a write abandoned by an APB reset reached the core is seen only in its register, so the model decides it only for a reset in the setup phase and accepts the old or the new value otherwise. Every access refused during a core reset takes exactly the eight wait states that the specification allows.
- A jet seed at the core edge uses zero towers beyond the array in its 3x3 comparisons four towers into the halo, so it can differ from the decision of the neighbouring chip. This is the specified behaviour.
- The tests that draw random physics thresholds take TAU_SEED_THRESHOLD from 0 to 600 only, because the random tower arrays hold few larger totals and the random test of every swept build must compare at least one tau. Thresholds from 601 to 2047 are run in the directed cases of `top-tau_thresholds_small` (2046 and 2047) alone. Tests that write no physics threshold, among them `accuracy`, `readout`, the soaks and `tau_burst`, run the tau finder at the reset values of its registers.
- `top-relock_limit` draws its fault plan from the seed, but parts of it stay fixed. The watched lane loses 14 frames, so its HUNT always starts in the gap, and a HUNT that starts inside a returning frame is checked by failed-lane bits and counters only, never by a LANE_STATUS read. Lane 7 of the small build carries only three towers, none of them in word 1, whose EM value the link model moves to make a CRC marker-safe, so that lane never skips a returning frame. At LOCK_GOOD 3 a LANE_STATUS read falls inside VERIFY only because the watched lane loses 8 to 10 frames after its candidate, and an unbroken VERIFY span of three frames is not read. One of the two ALIGN_LATENCY values is always 30 or above, which a relock with two pre-lock reads needs. LOCK_BAD is 2 in the even steps of the drawn order and 3 in the odd ones, so it is not drawn apart from the order of the settings.
- `make mutants-all` last ran every row at commit 7d88207 (82 killed, 12 proved equivalent, rows 10 and 84 waived), before the fixes of Design Review rows E1 to E7. Hand row 102 (the STOP fault of the run control) was run alone and is killed by `unit-ctrl`, and the drawn rows run in every `.ci/run`.

## Documents

The documents are cited in this page by their titles.

- Interface (`doc/interface.rst`): ports, frames, timing and registers.
- Microarchitecture (`doc/microarchitecture.rst`): units, internal buses, sorter networks, unit boundaries, latency budget.
- Design Review (`doc/design_review.rst`): review findings and the tests that cover them.
- Test Plan (`doc/test_plan.rst`): cover points and the tests that hit them.
- Formal Proofs (`doc/formal.rst`): formal proofs, their modes and depths.
- Link Receive and Alignment Unit (`doc/link_rx.rst`): the lane receiver and alignment in detail.
- Synthesis and Timing (`syn/README.rst`) and Layout (`syn/pnr/README.rst`): synthesis, timing, layout and the layout rows.
- Mutants (`dv/mutants/README.rst`), Parameter Sweep (`dv/sweep/README.rst`), Reference Model (`dv/model/README.rst`) and Top-Level Testbench (`dv/top/README.rst`).
- `sw/dbk_regs.h`: register addresses for software.
