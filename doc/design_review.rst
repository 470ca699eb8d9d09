..
   ==========================================================================
   design_review.rst : review findings, fixes and covering tests
   ==========================================================================

############################
Dubreka-CJT Design Review
############################

1. Findings
===========

The architecture was reviewed against the requirements before design work, and
a second review of the plan followed. Each finding below is a failing case that
the reviewers worked through the plan. Rows V1 and V2 were found later, by a
formal proof and by layout. Row C1 was found by a review of the calibration
table on gated clocks, of the carry-save energy sums, of the common FIFO and of
the unit timing constants of the top level, which found no other fault. Rows
D1 to D5 were found by a later review of the RTL against the specification,
with probes, row D6 by a top-level test of ALIGN_LATENCY copies written from the
specification, and row V3 by a deeper bound of the bridge proof. Rows T1 and T2
come from a review of the tau finder before its design, across ordinary
operation, limits, mode changes and the budgets. Rows E1 to E6 were found by a
later check of the RTL, the constraint file and the lint waivers against the
specification and the requirements, and row E7 by a top-level test of orbit
moves. The table gives the severity of each finding, the fix in the design or
the reason for none, and the make targets that cover it, with any covering run
that has not been made.

.. list-table:: Review findings
   :header-rows: 1
   :widths: 5 8 35 35 17

   * - ID
     - Severity
     - Failing case
     - Fix
     - Covered by
   * - R1
     - High
     - Lanes whose skews differ by 9 to 16 cycles hold different numbers of complete frames at the common read cycle, so an early lane delivers the next crossing's frame and stays zeroed while locked.
     - Four tagged frame slots per lane, read by matching the tag to the expected crossing number. Consecutive crossing-number errors drop lock.
     - unit-link_rx, top-lanes
   * - R2
     - High
     - A physics write made after the last IDLE orbit boundary and before START is never copied, and the run uses the old value.
     - The first boundary in STARTING performs the copy and the next one enters RUNNING. Writes outside IDLE are refused.
     - unit-ctrl, top-ctrl_states
   * - R3
     - High
     - A reset of one clock domain alone leaves the other half of the register bridge handshake in its old state, so the next access completes with stale data or an abandoned write runs later.
     - Both resets are synchronized into both domains and clear the handshake state on both sides.
     - unit-ctrl, top-resets, top-ctrl_resets, top-spec_reset_core, top-spec_reset_access, top-spec_reset_apb, make formal (bridge, bounded at 43 steps)
   * - R4
     - High
     - One glitch on the crossing strobe shortens two crossing slots, drops a crossing and shifts the crossing counter.
     - The phase counter is a flywheel that moves only after STROBE_CONFIRM strobes at the new phase. The orbit marker is handled the same way.
     - unit-ctrl, top-timing, top-ctrl_flywheel, make formal (timing)
   * - R5
     - Medium
     - Playback reads the input spy RAM every cycle, so an APB access to the spy window or arming the input spy during playback corrupts a frame or hangs the bridge.
     - Playback and input-spy capture are exclusive, and conflicting commands and window accesses return PSLVERR at once.
     - unit-spy, top-spy, top-playback
   * - R6
     - High
     - A running top-16 register needs a five-level merge in one cycle, which fails either the clock or the throughput.
     - Feed-forward sorter. One pruned Batcher odd-even merge network sorts the batches of a crossing in turn, one per cycle, and a pipelined tree of bitonic top-K merges combines them. The tile index is part of the key, so the order is unique.
     - unit-sorter, unit-sorter_small, unit-sorter_e12p20, unit-sorter_e8p24, make formal (sorter, bounded at 14 steps), the latency check of every crossing in every top-* test
   * - R7
     - Medium
     - The latency table did not follow the stage rule, and the first output word moved from T0+27 to about T0+31.
     - Table rebuilt from the critical branches with the stage rule. Every crossing's latency is measured against 45.
     - The latency check of every crossing in every top-* test (32 cycles at the default build, make top-smoke)
   * - R8
     - Medium
     - The cell estimate ignored the flip-flop and mux cost of every written bit in ASAP7.
     - Lane frame buffers moved to register-file macros. The estimate is replaced by the figures of synthesis.
     - make synth, whose cell count of the default build exceeds the estimate (Synthesis and Timing, section 4.1)
   * - R9
     - Low
     - RECIP[1] = 65536 needs 17 bits, and the row sum can exceed 16 bits.
     - RECIP and the row sum are 17 bits in RTL and model.
     - unit-jet, model-selftest
   * - R10
     - Medium
     - At the orbit wrap the expected crossing number (local minus BCN_OFFSET) goes negative, so every lane fails three crossings of every orbit.
     - The expected number is taken modulo ORBIT_LENGTH before its low 8 bits are compared.
     - unit-link_rx, unit-ctrl, top-bcn_offset
   * - R11
     - Medium
     - L1_LATENCY was range-checked only on its own write, so a later POST or ALIGN_LATENCY write lets a window read rows not yet written.
     - The L1_LATENCY range holds for the largest PRE, POST and ALIGN_LATENCY. Writes outside it return PSLVERR.
     - unit-readout
   * - S1
     - High
     - An APB reset asserts asynchronously into live core-side bridge logic, so a register or RAM write in progress is cut in half. A core reset does the same to PREADY.
     - Each reset enters the other domain through dbk_reset_sync and further flops and is used there only as a synchronous clear. An access already issued to the core completes, and its response is discarded.
     - unit-ctrl, top-resets
   * - S2
     - High
     - Two rules for an orbit marker at the wrong crossing. Under the resynchronizing rule one false marker blinds the trigger for the rest of the orbit and can move the run state.
     - An unconfirmed marker changes only its error counter. The crossing counter moves only after STROBE_CONFIRM markers at the same new position.
     - unit-ctrl, top-timing
   * - S3
     - Medium
     - Outputs are labelled with the local crossing number, so with BCN_OFFSET = 3 the data of crossing 100 is labelled 103.
     - Frames, records and event headers carry the data crossing number and orbit (local minus BCN_OFFSET, modulo ORBIT_LENGTH).
     - top-bcn_offset, unit-ctrl
   * - S4
     - High
     - At an orbit length such as 3585 two frames in one lane buffer carry the same tag, and an early lane can deliver the newer one without any error flag.
     - The oldest matching slot is delivered and emptied on delivery.
     - unit-link_rx
   * - S5
     - Medium
     - The energy used to sort and sum a saturated jet is undefined, so the jet can be sorted first or lost.
     - The finders substitute 0xFFFF after subtraction and before sorting. HT adds the subtracted value and sets its flag.
     - unit-jet, unit-esums, every top-* test against the reference model
   * - V1
     - Medium
     - An APB reset that asserts after the request toggle of an issued access has reached the core half, but before the core half has sampled the request fields, clears those fields. The core half then runs a read of address 0 with no strobes, and an issued write is lost without an error.
     - The request fields are left out of the APB reset and hold until the next access is captured.
     - make formal (bridge_req, bounded at 32 steps)
   * - V2
     - Medium
     - A unit laid out alone with the input delays of the constraint file fails hold on every input path after clock tree synthesis, because the capturing registers sit about 240 ps after the clock port. Hold repair of dbk_spy runs out of buffers (-156.5 ps).
     - Every port delay is taken from the clock at one of the block's own registers (``-reference_pin``), so the insertion delay appears at both ends of a port path once clocks are propagated. The latency buffer macros are clocked later than any register, so its request is taken on the falling edge (``dbk_ram_sp_staged``) and changes half a cycle away from the macros' sampling edge (Dubreka-CJT Layout, section 4.1).
     - make pnr-dbk_spy, make pnr-dbk_ctrl (no hold violation after clock tree synthesis), make pnr-dbk_readout_buffer (commit c290bdf, hold +146.3 ps at WC and +121.3 ps at BC after routing)
   * - C1
     - Medium
     - The core reset asserts in the high phase of a clock cycle in which a table write or a commit holds a clock-gate enable high. The enable register clears at once, and the gate model's check that the enable is stable while the clock is high stops the simulation, although the latch is closed and the gated clock does not glitch.
     - The check leaves out enable changes while the test enable, which the table ties to the reset, is asserted.
     - unit-tower_cal_regs (resets asserted in the high phase of the clock)
   * - D1
     - High
     - A phase move of the timing port (STROBE_CONFIRM = 1) starts two crossings less than nine cycles apart. When both carry an accept, the second restarts the readout copy of the first, whose slot stays taken while its event is never sent, and every later event carries the records of the one before.
     - An accept less than nine cycles after the last accept taken is dropped and counted in RO_LOST, so no copy is ever restarted.
     - unit-readout, make formal (readout), top-phase_move_run
   * - D2
     - Medium
     - The crossing cut short by a phase move gives no frame and writes no latency-buffer row, so an event whose window holds it reads a record 512 crossings old, and its header labels come from that record when it is crossing t.
     - The specification states that crossing's records and header labels are undefined. The design is unchanged.
     - top-phase_move_run (the model leaves those words out and counts them)
   * - D3
     - Medium
     - The design assertion ``accept_in_run_a`` fails on an accept in the crossing that enters RUNNING, which the specification says is taken, because the run-state register still shows STARTING in that cycle.
     - The assertion admits STARTING in the accept cycle when the next cycle is RUNNING.
     - unit-ctrl, top-run_edge_accept
   * - D4
     - High
     - With LOCK_GOOD = 1, a new HUNT candidate found while words 0 and 1 of a delivered candidate are read overwrites them, when the last bad frame before a drop completes in the read cycle and the next word completes a marker. The crossing is reported good with wrong towers.
     - The word history holds words 0 and 1 of a candidate from its marker to its last word, and only then copies them into the candidate registers.
     - unit-link_rx (candidate across a drop)
   * - D5
     - Low
     - An ORBIT_LENGTH change that reaches its register in the cycle before a crossing start acts one crossing late (BCN 500 instead of 0 after a change from 3564 to 100 at BCN 499).
     - Between crossings the wrap is compared with ORBIT_LENGTH itself rather than a copy one cycle older.
     - unit-ctrl (the change landed at every cycle of a crossing)
   * - D6
     - Medium
     - A copy that raises ALIGN_LATENCY moves the decision tap of the aligner past crossings already decided at the old tap, so each of them is read a second time. Every locked lane counts a crossing-number error, and a later crossing can show lanes failed (copy from 29 to 34).
     - Each crossing carries a done flag down the decision line, and a crossing is decided only once. The specification says that a copy that lowers ALIGN_LATENCY can leave one crossing in flight at the copy without a frame (Dubreka-CJT Interface, section 5.3).
     - top-align_latency_counters, top-align_latency_change
   * - V3
     - Medium
     - A core reset that asserts just after the acknowledge of a served read has crossed to the APB half clears the read data and error of the core half before the APB half samples them, so the read ends with PREADY, no PSLVERR and PRDATA 0.
     - The response data and error registers are left out of the core reset. Every access writes both before its acknowledge flips, so an old value is never taken.
     - make formal (bridge, bounded at 43 steps)
   * - T1
     - High
     - With a 28-word record for every crossing of the window, a three-crossing event is 86 words and takes about 176 cycles at a sink ready half the cycles. Eight accepts in consecutive crossings at crossings 128k (k = 0 to 7), then none until crossing 2,560, keep to the accept rules, yet each burst leaves about 1.45 more events queued than the one before. Busy asserts in the fifth burst and an accept is lost in the eighth.
     - The tau words are sent only with the record of the triggered crossing (70 words at three crossings), and the serializer sends segments and events with no idle cycle between them, so eight events take about 1,120 of the 1,152 cycles of 128 crossings.
     - top-tau_burst (that pattern at the default build), unit-readout (back-to-back rate at every window), top-readout, top-soak_dense, make top-soak
   * - T2
     - Low
     - The plan gave the tau finder and its sorter as 15 % of the default build, but the e/gamma finder and the cluster sorter were already 19.7 % of it, and the hadronic sums and veto are at most 12 % of the finder.
     - Estimate restated as about 0.45 million cells (18 to 20 %) and 68 macros.
     - make synth (437,079 more cells than before the taus, 2,842,410 in all, and 68 macros, at commit b7e1435)
   * - E1
     - High
     - With BCN_ERR_LIMIT 1, or 2 where ALIGN_LATENCY less the skew of a lane is 30 or more, the crossings whose frames arrived before a lock are read after it as crossing-number errors. A lane with clean frames drops at every lock and never delivers a good crossing.
     - From a lock until the first read that delivers a slot, the first PRELOCK_READS reads that find no slot with the expected tag are unlocked crossings (Dubreka-CJT Interface, section 5.3).
     - unit-link_rx (clean locks at LOCK_GOOD 1 to 3, BCN_ERR_LIMIT 1 and 2, ALIGN_LATENCY 28 to 34 and skews 0 to 16, pre-lock reads of disabled lanes and of frames still arriving), top-lock_limit
   * - E2
     - Medium
     - A STOP that reaches the run control in the cycle of an orbit boundary moves the run to STOPPING and refuses the accept of the boundary crossing, so the run ends one orbit late.
     - The STOP acts before the boundary, which moves the state to IDLE, and the accept of that crossing is not taken (Dubreka-CJT Interface, section 11.2).
     - unit-ctrl (STOP swept across a boundary), top-stop_boundary, top-stop_boundary_async, mutant row 102
   * - E3
     - High
     - A spy window write rewrites the whole row from RAM read data of the cycle of the write, after the RAM was disabled for two cycles. The ASAP7 macros do not hold their read data, so every other word of the row is written back unknown. The output spy has the same write-back.
     - Both spies read the row again in every cycle from the read to the write. The RAM wrappers give a changing word as read data outside a valid read in simulation, and the gate-level macro models give an unknown word.
     - unit-spy, top-spy_word_write, make gate-top (``spy_word_write`` on the small build netlist with macro models that do not hold their read data), make gate-reset
   * - E4
     - Medium
     - The constraint file declared every ``rst_ni`` false, so the release of the core reset at every unit and the test enables of the clock gates were timed nowhere.
     - The ``rst_ni`` of every unit is budgeted as an input (556 ps maximum, 50 ps minimum), and each layout reports recovery and removal with the number of reset pins checked. Only ``rst_ni`` and ``presetn_i`` of ``dbk_top`` and ``core_rst_async_ni`` of ``dbk_ctrl`` stay false.
     - make pnr-<block>, make pnr-summary. The core reset synchronizer of ``dbk_top`` and the tree from it to the units are in no block and stay untimed (Dubreka-CJT Layout, section 1.1).
   * - E5
     - Medium
     - Every unit repairs hold on inputs that change at least 50 ps after the clock, but every unit was held only to an output minimum of 20 ps, so hold between units was not signed off.
     - The output minimum is -50 ps, the negative of the input minimum.
     - make pnr-summary. Hold between two blocks keeps only the sum of their own hold slacks for clock skew between them (Dubreka-CJT Layout, section 5).
   * - E6
     - Low
     - The lint waiver of SYNCASYNCNET applied to the whole design, with a reason (the ``disable iff`` of the assertion macros) that is not what the rule flags.
     - The waiver is limited to the shift chains of the core and APB reset synchronizers, whose last stage is the asynchronous reset of its domain.
     - make lint
   * - E7
     - Medium
     - An orbit-move candidate survives an orbit too short to reach its BCN when ORBIT_LENGTH is written between the markers, so markers in orbits k and k + 2 move BCN 0.
     - A candidate is dropped at a wrap that finds it not renewed in the orbit just ended, so only markers of consecutive orbits confirm a move (Dubreka-CJT Interface, section 3.2).
     - unit-ctrl (a short orbit that never reaches the candidate), top-orbit_length_move, top-orbit_length_move_short. The timing proof holds ORBIT_LENGTH constant and cannot reach the drop.
