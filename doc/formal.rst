..
   ==========================================================================
   formal.rst : formal proofs and their assertions
   ==========================================================================

#########################
Dubreka-CJT Formal Proofs
#########################

1. Design
=========

``make formal`` runs SymbiYosys proofs of the properties that simulation
reaches least easily: the order and count of readout events, the register
bridge across resets of either clock domain and the time it takes for an
access, the crossing flywheel, the frame slot choice of a lane, the result
of the sorter and the clock-gate model. Each proof has its own harness under
``dv/formal``, except the clock-gate proof, whose harness and sby file are
placed with the calibration table tests in ``dv/unit/tower_cal_regs/formal``.
``run_proofs.sh`` runs every proof in the folder of its sby file. The harness
drives the module under proof from free inputs within the rules of its ports,
keeps a small reference of the property and states it as immediate
assertions. Yosys reads the RTL with ``read_slang`` as it is shipped.

Every property is written a second time as a concurrent assertion with the
macros of ``dbk_assert.svh``, so the unit and top-level tests check it in
simulation. These are placed at the end of the RTL module, in a checker under
``dv/checkers`` that is bound into the module, or in a bind module under
``dv/formal`` where the property spans a whole unit. Concurrent assertions use
a small reference of their own, built only outside synthesis. Four references
are shared with the proofs instead. The timing harness and ``dbk_timing_chk``
instantiate one reference of the ORBIT_LENGTH in use, the crossing number and
the orbit candidate (``dbk_timing_ref``). The lane harness reads the lane
checker (``dbk_lane_rx_chk``) with its bind and states its properties on the
model of that checker. The bridge harness and ``dbk_ctrl_sva`` instantiate one tracker
of the core reset history and the wait states of an APB access
(``dbk_apb_access_track``). The sorter harness
and ``dbk_sorter_sva`` take the rank order of the candidates from one package
(``dbk_sort_rank_pkg``). Each side states its assertion in the form that its
tool reads. The access-time limit of ``bridge_ready`` has no concurrent twin,
for the reason given in section 2.

Memories are replaced in the proofs by the stand-ins below, each of which
defines the module of the RAM wrapper it replaces. Read data is chosen freely
by the solver in every cycle, so a proof holds for any contents of the latency
buffer, the derandomizer and the lane frame buffers, and never counts on data
held between reads.

.. table:: RAM stand-ins of the proofs

   =================  ===================  ==========  ======================================
   Wrapper            Stand-in             Proofs      Left out
   =================  ===================  ==========  ======================================
   dbk_ram_sp         fv_ram_sp.sv         readout     Stored data and the macros
   dbk_ram_1r1w       fv_ram_1r1w.sv       lane_slots  Stored data and the macros
   dbk_ram_sp_staged  fv_ram_sp_staged.sv  readout     Falling-edge request stage and its
                                                       reset. The request goes straight
                                                       to the stand-in of dbk_ram_sp.
   =================  ===================  ==========  ======================================

The latency buffer (``u_latency_buffer`` of ``dbk_readout``) is a
``dbk_ram_sp_staged``, which takes its request into registers on the falling
edge and passes it to ``dbk_ram_sp`` for the next rising edge. Without
``multiclock on`` every flip-flop loads at every solver step whatever its clock
edge, so the stage would delay the request by a whole cycle, and its stand-in
leaves it out. For a request from rising-edge logic the stage keeps the read
and write timing of ``dbk_ram_sp``, so the proof sees the same cycles as the
design. The stage itself is checked in simulation only (section 6). The
derandomizer is a plain ``dbk_ram_sp``.

Clock gates need care in a proof. The model of ``dbk_clock_gate`` read with
``SYNTHESIS`` has the function of the ASAP7 cell, a latch open while the clock
is low followed by an AND with the clock. In a proof without ``multiclock on``
every flip-flop loads on every step whatever its clock, so registers on a gated
clock would load when the gate is shut. A proof that contains a gate must
therefore run with ``multiclock on``. The only proof that contains a gate is
``clock_gate``, which proves the model itself. The other proofs do not contain
the calibration table (``dbk_tower_cal_regs``), the only user, and the mutant
proofs cut it.

2. Proofs
=========

The proofs and their modes are listed below. An unbounded proof is a
k-induction at the given depth, and a bounded proof checks every input
sequence up to the given number of steps from reset.

.. table:: Proofs of make formal

   ================  ==============  =================  ============================================
   Proof             Module          Mode               Properties
   ================  ==============  =================  ============================================
   readout           dbk_readout     unbounded, k = 16  Every taken accept leaves once, in accept
                                                        order, with its event number and dropped
                                                        count. An accept is taken whenever a slot is
                                                        free and the last accept taken is at least
                                                        nine cycles back, and no copy runs when it
                                                        is taken. A copy job ends within five cycles
                                                        of its accept. busy_o is high exactly when
                                                        fewer than four slots are free. The port is
                                                        never idle for 12 cycles while an event is
                                                        held. Once the first word of an event is
                                                        taken, a word is offered in every cycle
                                                        until its last word. An event whose copy
                                                        finished at least a cycle before the last
                                                        word of the event ahead follows it with no
                                                        idle cycle.
   readout_cov       dbk_readout     cover, 40 steps    The picked event leaves the port. An
                                                        accept is dropped for its spacing. A copy
                                                        job still runs five cycles after its
                                                        accept. An event follows the one ahead
                                                        directly.
   timing            dbk_timing      unbounded, k = 24  A crossing starts every nine cycles once
                                                        the phase is acquired. It starts off
                                                        schedule only on a strobe that had a strobe
                                                        one crossing earlier at the same position.
                                                        The crossing number moves only at a crossing
                                                        start, by one. The first marker sets it to
                                                        zero, and so does a marker at a BCN that
                                                        carried a marker in each of the
                                                        STROBE_CONFIRM - 1 orbits before it. No
                                                        other marker does. A crossing that starts
                                                        after two cycles of one ORBIT_LENGTH has a
                                                        BCN below it. ORBIT_LENGTH may change in
                                                        any cycle (section 3.2).
   timing_cov        dbk_timing      cover, 16 steps    An off-schedule crossing start is reached.
   timing_drop       dbk_timing      cover, step 299    An orbit wrap drops a held candidate whose
                                                        BCN the orbit never reached.
   lane_slots        dbk_lane_rx     unbounded, k = 12  A delivered slot holds a kept frame of the
                                                        expected tag that was neither delivered nor
                                                        emptied. It is the oldest such frame. A
                                                        matching frame is never passed over.
   bridge            dbk_ctrl        bounded, 43 steps  At most one request on the register bus. A
                                                        bus request follows an issued APB access and
                                                        never serves one twice. Each response
                                                        carries the data of its own access, or an
                                                        error after a core reset.
   bridge_req        dbk_ctrl        bounded, 32 steps  A bus request carries the address and data
                                                        of the latest issued access.
   bridge_cov        dbk_ctrl        cover, steps 40    The last step of the bound is reached, and
                                     to 42              an access ends without error.
   bridge_ready      dbk_ctrl        bounded, 50 steps  An access during which the core reset is
                                                        not asserted ends within 22 wait states.
   bridge_error      dbk_ctrl        unbounded, PDR     An access during which the core reset is
                                                        asserted throughout ends with PSLVERR within
                                                        eight wait states.
   bridge_ready_cov  dbk_ctrl        cover, steps 47    The last step of the bound is reached. An
                                     to 49              access ends after exactly 22 wait states,
                                                        and one in core reset after exactly eight.
   sorter            dbk_sorter      bounded, 14 steps  One list per crossing, ordered by key. Slot
                                                        k holds the candidate of rank k (larger E_T
                                                        first, lower tile index on a tie). Slots
                                                        past the last valid candidate are zero.
   sorter_cov        dbk_sorter      cover, 14 steps    The result check of the sorter proof is
                                                        reached, and reached in the last step of
                                                        the bound.
   clock_gate        dbk_clock_gate  unbounded, k = 8   A register on the gated clock, and a second
                                                        one on the gated clock fed by the first,
                                                        hold what twins on the clock with a load
                                                        enable hold. The gated clock is high only
                                                        while the clock is high.
   ================  ==============  =================  ============================================

Each proof uses the engine that finished it in the least processor time on
the same depth and properties. The engines were compared outside ``make
formal``, by running ``sby -f <file> <task>`` by hand on each proof with each
engine in turn. The engines are listed below.

.. table:: Engines of the proofs

   ================  ====================  ==============================================
   Proof             Engine                Reason
   ================  ====================  ==============================================
   readout           smtbmc --nomem yices  The descriptor FIFO is mapped to flip-flops,
                                           which halves the induction time against the
                                           array model of the solver. abc pdr did not
                                           finish in 140 s.
   readout_cov       smtbmc --nomem yices  As for readout.
   timing            smtbmc yices          Faster than bitwuzla, boolector and abc pdr.
   timing_cov        smtbmc yices          As for timing.
   timing_drop       smtbmc yices          ABC has no cover mode. Other engines were
                                           not compared.
   lane_slots        smtbmc yices          A few seconds with either memory model.
   bridge            smtbmc yices          Step 42 takes about 150 s. abc bmc3 did not
                                           finish step 42 within 880 s.
   bridge_req        abc bmc3              Less than half the time of yices on the
                                           two-clock model. Bitwuzla, boolector and
                                           btormc are slower than yices.
   bridge_cov        smtbmc yices          ABC has no cover mode.
   bridge_ready      abc bmc3              As for bridge_req. abc pdr did not finish
                                           within 400 s.
   bridge_error      abc pdr               Proves the property for every depth in about
                                           a second.
   bridge_ready_cov  smtbmc yices          18 s against 37 s for boolector and 479 s
                                           for bitwuzla, with traces written.
   sorter            abc bmc3              43 s of processor time against 46 s to 75 s
                                           for yices, bitwuzla, btormc and boolector.
   sorter_cov        smtbmc bitwuzla       ABC has no cover mode.
   clock_gate        smtbmc bitwuzla       Finishes in about a second. Other engines were
                                           not compared.
   ================  ====================  ==============================================

ABC reports a passing ``bmc3`` run however many frames it finished, so
``run_proofs.sh`` counts it as a pass only when the log shows every frame of
the depth checked, and otherwise reports it as SHORT. Unlike smtbmc, ``bmc3``
does not check at every step that the assumptions can still be met, so a bound
reached with assumptions that contradict each other would pass. Every bounded
proof therefore has a cover run with the same harness, in which smtbmc must
reach a cover on a step counter in the last step of the bound with every
assumption in force, and the event that the assertions test. An unreached
cover fails ``make formal``. ``bridge_cov`` also stands for ``bridge_req``,
whose harness differs only in its assertions (a cover run leaves them out) and
whose bound is shorter. ``bridge_ready_cov`` also stands for ``bridge_error``,
whose harness has the assumptions of ``bridge_ready`` except the clock ratio.
The bridge cover runs check their covers only from the step given in the table
(option ``skip``), which saves time. The assumptions still apply from step 0.

The check was tried outside ``make formal``, by running ``sby -f <file>
<task>`` by hand on copies of the harnesses with an assumption that no trace
meets at one step. With it at step 30, ``bridge_ready`` still passed all
50 steps and ``bridge_cov`` and ``bridge_ready_cov`` failed. With it at step
10, ``sorter`` still passed all 14 steps and ``sorter_cov`` failed.

The concurrent assertions that state the same properties in simulation are
listed below.

.. table:: Matching concurrent assertions

   ============  =====================  ==============================================================
   Proof         Placed in              Assertions
   ============  =====================  ==============================================================
   readout       dbk_readout_chk        event_has_accept_a, event_in_accept_order_a,
                 (bind)                 event_done_was_held_a, held_event_progress_a,
                                        accept_taken_when_free_a, busy_below_four_free_a,
                                        copy_time_bounded_a, event_no_gap_a,
                                        event_back_to_back_a
                 dbk_readout_copy       job_done_before_accept_a
                 dbk_readout_ser        event_no_gap_a, record_ready_at_end_a,
                                        event_back_to_back_a
   timing        dbk_timing             single_strobe_holds_phase_a, bcn_only_at_start_a,
                                        timing_bcn_below_length_a
                 dbk_timing_chk         xing_every_nine_a, single_marker_holds_bcn_a,
                                        confirmed_marker_sets_bcn_a
   lane_slots    dbk_lane_rx_chk        deliver_held_frame_a, deliver_expected_tag_a,
                                        deliver_oldest_a, deliver_when_held_a
   bridge        dbk_reg_master         bridge_request_after_flip_a
                 dbk_reg_master_chk     bridge_one_in_flight_a
                 dbk_apb_slave          bridge_response_in_wait_a
                 dbk_apb_slave_chk      bridge_response_bounded_a
                 dbk_ctrl_sva (bind)    bridge_response_of_access_a
   bridge_ready  dbk_apb_slave_chk      bridge_response_bounded_a (256 pclk cycles)
   bridge_error  dbk_ctrl_sva (bind)    bridge_error_in_reset_a
   sorter        dbk_sorter_sva (bind)  sorter_list_per_crossing_a, sorter_leading_in_order_a
   clock_gate    dbk_clock_gate         gated_within_clock_a (gated clock within the clock only)
   ============  =====================  ==============================================================

``copy_time_bounded_a`` states the copy bound in a form that needs no spacing
of the record writes (Dubreka-CJT Microarchitecture, section 6.2). With record
writes nine cycles apart, as ``dbk_top`` makes them, it comes to the five
cycles of the proof.

The checkers whose names end in ``_chk`` sit in ``dv/checkers``, each with a
bind into its unit. They are read by the top-level, swept and lint builds and
by the unit tests that contain their unit, so they act wherever the unit is
simulated. ``dbk_ctrl_sva`` and ``dbk_sorter_sva`` are listed in the file lists
of the ``ctrl``, ``sorter``, ``sorter_small``, ``sorter_e12p20`` and
``sorter_e8p24`` unit tests, so they run in those tests only. The assertions in
the RTL modules run in every test that contains the module.

The limit of ``bridge_ready`` holds only for units that answer within three
cycles and for ``pclk_i`` no faster than ``clk_i``. The reset tests of the
``ctrl`` unit test answer after 60 and 80 cycles on purpose, so simulation
keeps the looser limit of ``bridge_response_bounded_a``.

3. Harness Rules
================

3.1 Readout
-----------

The harness drives ``dbk_readout`` with its registers, copy block and
serializer as shipped and its two RAMs replaced by the stand-ins of section 1.
Accepts arrive in any cycle, so the proof holds for accepts at any spacing that
phase moves can cause. Record writes come at any phase but at least nine cycles
apart, as in ``dbk_top``, where a crossing cut short by a phase move writes no
record. Register requests go to the readout ranges one at a time. The sink
ready, the accept sequence and event numbers, the window registers and the
record data are free. The reference counts the held slots from the
specification (a slot is taken by an accept while one is free or freed in the
same cycle, and released by the last word) and follows one solver-chosen accept
by its ordinal among the taken accepts. The derandomizer keeps its real size of
16 slots, because the module has no size parameter.

The properties and helper invariants read the accept decision, slot count,
allocation pointer, dropped count and copy job of ``dbk_readout_copy``
(``u_copy``) and the queue and loader state of ``dbk_readout_ser``
(``u_ser``). The copy bound counts the cycles since the last accept taken, up
to nine, and requires the copy job to be idle from the sixth. Because record
writes are at least nine cycles apart, at most one of them delays a read of a
window, and the cover run reaches a job still running in the fifth cycle after
its accept.

The back-to-back property counts the events whose copy into the derandomizer
is complete, from the descriptor push of ``dbk_readout_copy`` to the last word.
The properties without idle cycles need helper invariants on the time left
for a record read. While a read waits for the derandomizer port, the words
left in the segment on the port must exceed the cycles that the running copy
can still hold the port, which is one more than its rows still to be read.
An event reaches the end of the port only after more than 16 steps, so the
cover run goes to 40 steps, and the back-to-back cover is reached at step 36.

3.2 Timing
----------

ORBIT_LENGTH (16 to 4095) is a free input that may change in every cycle. It
is written only in IDLE, and the timing unit does not see the run state, so a
write can reach the unit in any cycle. STROBE_CONFIRM (2 to 15) and BCN_OFFSET
are solver-chosen constants. All timing pins are free. STROBE_CONFIRM = 1 is
left out because a single strobe then moves the phase by definition.

The reference keeps the orbit candidate of the Dubreka-CJT Interface, section
3.2, with its BCN, its count of markers and a bit that marks it as seen in the
current orbit. A wrap that finds the bit clear drops the candidate, because
the orbit that it ends never carried the marker. The design drops a candidate
as soon as its BCN passes without a marker, so helper invariants tie the two
candidates only while the design holds one. An orbit is at least 144 cycles,
so the base case never reaches a confirmed move and the property rests on the
induction step. The harness and ``dbk_timing_chk`` instantiate this reference
(``dbk_timing_ref``), so the proof and simulation check against the same model.

The reference takes ORBIT_LENGTH from the cycle before a crossing start, or
from two cycles before when the crossing before lasted one cycle, as the
design does. The Dubreka-CJT Interface gives no delay from a write to its
register beyond the transfer, so this lag cannot be seen at the ports. The two
ORBIT_LENGTH registers of the reference have no reset and load in every cycle,
reset included, because the helper invariants of the proof compare them with
the design from the second cycle after reset. An orbit that a write shortens
below the BCN of a held candidate wraps before it reaches that BCN
(Dubreka-CJT Interface, section 11.8), and the design then drops the candidate
at the wrap. The proof includes this drop, and as with a confirmed move its
base case is far too short to reach it. ``unit-ctrl`` also
tests the drop in simulation and reaches the RTL cover point
``timing_orbit_cand_unreached_c``.

The drop needs a candidate at BCN 16 or above and then a whole orbit, at least
34 crossings, which take 300 steps without phase moves. A cover run of 200 steps with every input free was stopped
after 25 minutes, still in its first check at step 150. ``timing_drop``
therefore reads the harness with ``FV_DROP_COVER``, which sends no strobe
after the phase is acquired, holds ``l1a_i``, ``ecr_i``, the accept enable and
the counter clear low, and limits ORBIT_LENGTH to 16 and 17. With these
assumptions the drop cannot come before step 299, so the run checks its cover
at step 299 only (option ``skip``). It reaches the drop there, and in its
trace the design holds the candidate at BCN 16 while the orbit wraps after
BCN 15.

3.3 Lane slots
--------------

Lane words, LANE_ENABLE, the decision pulse, the expected tag and the read
sequence are free, and LOCK_GOOD, LOCK_BAD and BCN_ERR_LIMIT are solver-chosen
constants from 1 to 15. The reference takes the keep, delivery and lock-drop
events from the design and decides from the Dubreka-CJT Interface, section
5.2, which frames are held and in which order. A frame is identified by the
slot that holds it. The reference is the lane checker ``dbk_lane_rx_chk``,
which the proof reads with its bind, so the proof and simulation use one
model.

3.4 Bridge
----------

Both clocks and both resets are free inputs, and the proof runs with
``multiclock on``, so each flip-flop updates only on an edge of its own clock
and the two clocks take any relation. Both resets are asserted in the initial
state. The synchronizers are modelled as plain flip-flops, so metastability is
not part of the proof. The APB master follows the APB4 rules, drops its access
on an APB reset and puts a new identifier in the low bits of PWDATA for every
access. Addresses are drawn from the lane register range, which the harness
answers in place of the units, with read data and error made from the request.
The timing pins of ``dbk_ctrl`` are held low, so the run state stays IDLE.
The top of the harness (``fv_bridge_top.v``) counts solver steps and follows
the clock edges.

``bridge_ready`` and ``bridge_error`` count the wait states of an access, the
cycles of its access phase with PREADY low, and note whether the core reset
pin was low, or high, at any time since the setup cycle. The tracker that
does this also serves ``bridge_error_in_reset_a`` in simulation. Its wait
count is cleared by the APB reset pin in the proofs and by the synchronized
APB reset in simulation. These two proofs add two assumptions to the
harness. The harness answers a bus request within three cycles, as the
calibration table does (Dubreka-CJT Microarchitecture, section 9.2). In
``bridge_ready`` only, every pclk period holds at least one ``clk_i`` edge,
because ``pclk_i`` never runs faster than ``clk_i`` (Dubreka-CJT Interface,
section 2.2). The resets stay free. An access is left out of ``bridge_ready``
when the core reset pin is low at any time from its setup cycle on, and an APB
reset ends an access, because the master drops it.

3.5 Access time
---------------

The Dubreka-CJT Interface gives a limit only for accesses while the core is in
reset (eight ``pclk_i`` cycles, section 2.2). The limit of ``bridge_ready`` is
therefore derived from the bridge as built. The longest access starts just as
an APB reset ends, with both clocks at the same frequency and the unit
answering in its third cycle. The table below lists its stages from the end of
the APB reset.

.. table:: Stages of the longest access

   ======================================================  ==========
   Stage                                                   Edges
   ======================================================  ==========
   APB reset release and core-up indication, synchronized  4 pclk
   Wait after a reset                                      4 pclk
   Request toggle flipped                                  1 pclk
   Request synchronizer and register                       3 clk
   Decode and bus request                                  2 clk
   Unit response and its register                          4 clk
   Response and acknowledge toggle                         2 clk
   Acknowledge synchronizer and register                   3 pclk
   PREADY register                                         1 pclk
   ======================================================  ==========

The access phase begins at the second of these 24 edges, so PREADY comes in its
23rd cycle, after 22 wait states. For an access that starts with the bridge
idle, the first two rows drop out and the access phase begins at the edge
before the toggle flips, which gives 16 wait states. ``bridge_ready_cov``
reaches an access with exactly 22 wait states at step 48, and ``bridge_ready``
with a limit of 21 fails at step 46 (a copy run by hand outside ``make
formal``). Each cycle that a unit answers later than
the third adds at most one wait state.

3.6 Sorter
----------

The harness uses the ports only, so it also applies to another sorter with the
same ports and parameters. It runs with BATCH = 4, NUM_BATCHES = 2 and
NUM_OUT = 3. A crossing is NUM_BATCHES batches on consecutive cycles, and
crossings start at least nine cycles apart. The objects are free except that
E_T is limited to its three low bits, which keeps ties frequent and the search
within reach of the solver. The proof checks one solver-chosen crossing
against a reference rank computed from its candidates, one solver-chosen
candidate and output slot at a time.

3.7 Clock Gate
--------------

The solver steps a global clock, and ``clk`` toggles on every step, so every
flip-flop and the gate latch see the real waveform of ``clk``. Data, enable
and test enable are free and reach the gate through registers on the rising
edge of ``clk``, as the enables of the calibration table do. The twins load
when the registered enable or test enable is high. On a copy of the model
with the latch open while the clock is high, run by hand outside ``make
formal`` (``sby -f clock_gate.sby prove``), the proof fails in its base case
at step 1 (second register pair), and the test of ``unit-clock_gate_icarus``
fails on that copy with 16,112 mismatches in 20,000 cycles.

4. Results
==========

In the ``.ci/run`` of commit 5bb083a on six cores, ``make formal`` passed
with every one of the fifteen proofs and covers of section 2, as listed below.
The times are the wall time of each proof, run beside the model builds and
tests of the same run, so they vary from run to run.

.. table:: Results of make formal (.ci/run, commit 5bb083a)

   ================  ==========  ========
   Proof             Result      Time (s)
   ================  ==========  ========
   readout           PASS              63
   readout_cov       PASS              39
   timing            PASS              22
   timing_cov        PASS               0
   timing_drop       PASS              12
   lane_slots        PASS               1
   bridge            PASS             815
   bridge_req        PASS               3
   bridge_cov        PASS               4
   bridge_ready      PASS               5
   bridge_error      PASS               5
   bridge_ready_cov  PASS              13
   sorter            PASS              40
   sorter_cov        PASS               1
   clock_gate        PASS               0
   ================  ==========  ========

``bridge`` takes most of the time. Most of the sorter proof's time is spent in
the last five steps of the bound, with every engine that was tried.

Since commit 5bb083a the readout proof has gained the copy block, the copy
bound and the stand-in of the staged latency buffer. ``readout`` and
``readout_cov`` were run again alone at commit 190a662, by hand outside ``make
formal`` (``sby -f readout.sby prove`` and ``cover``). Both passed, in 17 s and
12 s of wall time on a machine shared with other runs, and ``readout_cov``
reached the copy-bound cover at step 8 and the back-to-back cover at step 36.
The other proofs were not run again.

5. Depths and Script Rules
==========================

The two bounded bridge proofs are deep enough to hold the faults of Design
Review rows V1 and V3. Each proof finds its fault again on a copy of the
design with the fix taken out, run by hand outside ``make formal`` (``sby -f
bridge.sby <task>``). The depths and the bounds that were tried beyond them are
listed below.

.. table:: Depths of the bridge proofs

   ==========  =====  ===============================  ==============  ==============================================
   Proof       Depth  Fault on the copy                Found at step   Deeper bound
   ==========  =====  ===============================  ==============  ==============================================
   bridge      43     Response data and error of the   42              Step 43 of a 44-step bound did not finish
                      core half in the core reset                      within 720 s with smtbmc yices
                      (row V3)
   bridge_req  32     Request fields of the APB half   27, with abc    40 steps did not finish within the time limit
                      in the APB reset (row V1)        bmc3 and        of the target. Step 34 alone took longer than
                                                       smtbmc          90 s with abc bmc3
   ==========  =====  ===============================  ==============  ==============================================

The first access after reset ends without error at step 42 at the earliest, so
the data check of ``bridge`` needs a bound past step 42 to meet a successful
response at all.

``bridge_ready`` leaves out every access that sees a core reset, and
``bridge_error`` covers those with the core in reset throughout. An access
during which the core reset pin pulses several times has no fixed limit,
because every release of the core reset starts the wait of four cycles again,
while the count that ends an access with PSLVERR advances only while the core
is down.

The proof scripts leave the netlist as ``prep`` and ``flatten`` produce it and
run no ``opt`` pass ahead of the preparation steps of SymbiYosys. Such a pass
turned the timing proof into a failure at step 2 and cut the sorter proof to a
few seconds.

6. Limits
=========

The proofs leave the following unchecked.

* ``bridge`` and ``bridge_req`` are bounded at 43 and 32 steps. A clock cycle
  takes at least two steps, and the first access after reset ends without
  error at step 42 at the earliest, so ``bridge`` checks the first successful
  response only, in the last step of its bound.
* ``bridge_ready`` is bounded at 50 steps. Only an access that starts during
  the wait after the first reset can reach its limit within the bound. Later
  accesses, an access after an abandoned one and the 16 wait states of an idle
  bridge are checked only for their first cycles. A bound of 80 steps did not
  finish within 300 s.
* No limit is proved for an access during which the core reset pin both
  asserts and releases. Simulation checks every access with
  ``bridge_response_bounded_a`` and its limit of 256 pclk cycles.
* The harness answers bus requests within three cycles. The Dubreka-CJT
  Microarchitecture gives no response time for the readout, spy and control
  register blocks.
* The sorter proof is bounded, covers the first crossings after reset only and
  limits E_T to three bits. The data registers of the sorter start from
  arbitrary values, so earlier crossings are covered in part.
* Record and header contents other than the event number and dropped count
  are not checked by the readout proof, because the memories are free. The
  event length and the place of the tau words of crossing t are checked in
  simulation only, by ``event_length_a`` and ``record_length_a`` and by the
  unit test against its own reference.
* The falling-edge request stage of the latency buffer is not part of the
  readout proof (section 1). In simulation, ``staged_enable_a``,
  ``staged_request_a`` and ``staged_write_a`` of ``dbk_ram_sp_staged`` check
  at every rising edge that the stage holds the request of the closing cycle,
  in every test that contains the readout. The half-cycle path into the stage
  is a matter of static timing and is not checked by either.
* The copy bound of five cycles rests on the harness rule that record writes
  are at least nine cycles apart. ``copy_time_bounded_a`` checks the general
  form in simulation only.
* The lane proof takes the keep and delivery events from the design, so a
  frame that the design never keeps is outside it. Framing and CRC are checked
  by the unit test only.
* STROBE_CONFIRM does not change during the timing proof.
* ``timing_drop`` reaches the drop with the phase held and ORBIT_LENGTH at 16
  or 17 only. The base case of ``timing`` reaches 24 steps, far short of an
  orbit, so a trace that leads to the drop is checked only by the induction
  step and in simulation.
* The clock-gate proof changes the test enable only at rising edges of the
  clock, although the model lets it change at any time. The register
  properties of this proof have no concurrent twin. They are checked in
  simulation only by ``unit-clock_gate_icarus``, under Icarus Verilog.
