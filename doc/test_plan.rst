..
   ==========================================================================
   test_plan.rst : verification plan, coverage targets and cover points
   ==========================================================================

############################
Dubreka-CJT Test Plan
############################

1. Verification Approach
========================

The block is verified by self-checking unit testbenches under ``dv/unit`` and
one top-level testbench under ``dv/top``. Every top-level test is checked
crossing by crossing against the transaction-level reference model in
``dv/model``, which is written from the specification. Expected values never
come from the design.

The model computes the jets, clusters and taus of every crossing from the
calibrated towers, and so every top-level test compares the tau slots of each
frame and the tau words of each event like the other fields. A SciPy
recomputation of the window sums, seeds and the whole tau list from the same
tower arrays checks the model and the frames. The random test of every swept
build must compare at least one tau. Every test that draws random physics
thresholds also draws TAU_ISO_FRACTION from 0 to 255 and TAU_SEED_THRESHOLD
from 0 to 40, or from 41 to 600 in one draw of four, so the tau finder also
runs away from its reset values. The hand-worked tau cases of
``make model-selftest`` are listed in the reference model notes
(Dubreka-CJT Reference Model, section 6).

The tau finder is ``dbk_egamma`` at the total layer, so its unit tests
(``unit-tau``, ``unit-tau_small``, ``unit-tau_e8p12`` and ``unit-tau_e12p8``)
run the e/gamma testbench ``tb_egamma`` with LAYER set to EG_LAYER_TOTAL.
The reference finder of the testbench then seeds and clusters on the tower
total, and every tower value is split at random between the two layers. The
testbench reads the tau registers and requires PSLVERR at the unlisted word
where the hadronic fraction of the e/gamma block sits. In place of the
hadronic veto cases it sends isolation boundaries of the tau rule and
saturated hadronic layers inside and outside the 3x3 of a seed.

The unit and top-level models are built once, with Verilator line, branch and
user coverage, and ``make test`` and ``make coverage`` share these models. The
build makes one model per unit test and two top-level models, the default
build and the small build (CORE_ETA = 4, CORE_PHI = 8, JET_WINDOW = 7,
NUM_OBJECTS = 8). The ten models of the parameter sweep are built without
coverage, because no report reads it. The tests then run in parallel, ``JOBS``
at a time, longest first by the times of the previous run.

One unit test of ``make test`` runs under Icarus Verilog instead.
``unit-clock_gate_icarus`` compares registers on the gated clock of the
``dbk_clock_gate`` model with registers that have a load enable on the
ungated clock, for 20,000 cycles with random enables and test enables, and
with data that changes on the clock edge itself. It fails when any pair
differs, when the gate passes no edge or every edge, when the model reports
an assertion, and when ``iverilog`` or ``vvp`` is missing.

2. Coverage Targets
===================

``make coverage`` merges the coverage data of every unit and top-level test and
checks the targets below. Tests whose data is missing or older than their model
are run first, and a test that still leaves no data fails the target.

.. table:: Coverage targets of make coverage

   ====================  ===========================================================
   Metric                Target
   ====================  ===========================================================
   RTL lines             At least 90% of the lines of ``rtl/**`` in a line or
                         branch point
   RTL branches          At least 90% of the if and else arms, conditional-operator
                         arms and case items of ``rtl/**``
   Cover points          Every cover point of section 3 hit at least once
   ====================  ===========================================================

A line or branch counts as hit when any instance of its module hit it in any
test. Testbench code and the cover modules are not counted. Toggle coverage
is not collected, because the wide buses of the default build (the tower array
and the 2,304-bit input spy row) make the instrumented model far larger and
slower to build.

Exclusions are listed in ``dv/cov/exclusions.txt``, one line each, with the
file, the exact source text of the line and the reason. A line that no longer
matches its source text fails the target, and no whole module can be excluded.
The report goes to ``build/cov/report.txt``, the uncovered lines and branches
to ``build/cov/uncovered.txt``, and annotated sources to ``build/cov/annotate``.

3. Cover Points
===============

Every cover point is an SVA ``cover property`` in one of the cover modules of
``dv/cov``. ``dbk_cov_data``, ``dbk_cov_halo``, ``dbk_cov_tau`` and
``dbk_cov_ctrl`` are bound into ``dbk_top`` in both top-level models.
``dbk_cov_lane`` is bound into every lane receiver in both top-level models and
in ``unit-link_rx``, and ``dbk_cov_sums`` into ``dbk_esums`` in the top-level
models and in the four energy-sum unit tests (``unit-esums``,
``unit-esums_small``, ``unit-esums_e8p12`` and ``unit-esums_e12p8``).
``make coverage`` reads the hit count of each point named in the first column
of the tables below from the merged coverage data, and fails when a point is
missing or was never hit.

The last column names a test in which the point was hit in the last measured
run.

3.1 Data path
-------------

The cover points of the trigger path and the readout are listed below.

.. table:: Data-path cover points

   ===========================  =============================================  ==============  ================
   Cover point                  What it shows                                  Module          Hit by
   ===========================  =============================================  ==============  ================
   ``cp_eg_plateau``            An e/gamma seed with an equal EM neighbour     dbk_cov_data    top-small
                                later in raster order (plateau, one object)
   ``cp_eg_halo_max``           A tower in the halo row above or below the     dbk_cov_data    top-small
                                core beating its 3x3 neighbours next to a
                                core tower above the seed threshold
   ``cp_eg_halo_max_left``      The same in the halo column left of the core   dbk_cov_halo    top-corners
   ``cp_eg_halo_max_right``     The same in the halo column right of the core  dbk_cov_halo    top-corners
   ``cp_eg_saturated``          An e/gamma candidate with a saturated tower    dbk_cov_data    top-small
   ``cp_jet_plateau``           A jet seed with an equal 3x3 sum to its right  dbk_cov_data    top-small
                                or below (plateau, one object)
   ``cp_jet_halo_max_above``    A 3x3 sum in the halo row above the core at    dbk_cov_halo    top-corners
                                the seed threshold that beats every sum of
                                its jet window (a seed of the neighbouring
                                chip)
   ``cp_jet_halo_max_below``    The same in the halo row below the core        dbk_cov_halo    top-corners
   ``cp_jet_halo_max_left``     The same in the halo column left of the core   dbk_cov_halo    top-corners
   ``cp_jet_halo_max_right``    The same in the halo column right of the core  dbk_cov_halo    top-corners
   ``cp_jet_saturated``         A jet candidate with a saturated tower         dbk_cov_data    top-small
   ``cp_sums_tower_saturated``  Sum flags set by a saturated tower while the   dbk_cov_data    top-small
                                scalar sum is in range
   ``cp_sums_ht_saturated``     HT flagged as saturated                        dbk_cov_data    top-small
   ``cp_sums_ex_high``          Ex clamped to 32767 with no saturated tower    dbk_cov_sums    unit-esums, unit-esums_e8p12, unit-esums_e12p8, top-esums_clamp, top-esums_clamp_small
   ``cp_sums_ex_low``           Ex clamped to -32768 with no saturated tower   dbk_cov_sums    unit-esums, unit-esums_e8p12, unit-esums_e12p8, top-esums_clamp, top-esums_clamp_small
   ``cp_sums_ey_high``          Ey clamped to 32767 with no saturated tower    dbk_cov_sums    unit-esums, unit-esums_e8p12, unit-esums_e12p8, top-esums_clamp, top-esums_clamp_small
   ``cp_sums_ey_low``           Ey clamped to -32768 with no saturated tower   dbk_cov_sums    unit-esums, unit-esums_e8p12, unit-esums_e12p8, top-esums_clamp, top-esums_clamp_small
   ``cp_lane_disabled``         A crossing with a disabled lane                dbk_cov_data    top-corners
   ``cp_lane_unlocked``         A crossing failed by an unlocked lane          dbk_cov_data    top-small
   ``cp_lane_align``            A crossing failed by an alignment error        dbk_cov_data    top-corners
   ``cp_lane_bcn``              A crossing failed by a crossing-number error   dbk_cov_data    top-small
   ``cp_lane_marker``           A crossing failed by a marker error            dbk_cov_data    top-lanes
   ``cp_lane_crc``              A crossing failed by a CRC error               dbk_cov_data    top-lanes
   ``cp_lane_crc_relock``       A lane that lost lock after a CRC error in a   dbk_cov_data    top-lanes
                                run locks again while RUNNING
   ``cp_lane_verify_hunt``      A lane receiver sent from VERIFY back to HUNT  dbk_cov_lane    unit-link_rx,
                                by a bad frame                                                 top-relock_verify
   ``cp_window_wrap``           A readout window read across the 512-row wrap  dbk_cov_data    top-corners
                                of the latency buffer
   ``cp_derand_full_drop``      An accept dropped because no derandomizer      dbk_cov_data    top-derand_full
                                slot was free
   ``cp_busy_set``              ``busy_o`` asserted                            dbk_cov_data    top-derand_full
   ``cp_busy_clear``            ``busy_o`` released after the sink recovered   dbk_cov_data    top-derand_full
   ===========================  =============================================  ==============  ================

3.2 Control, timing and spies
-----------------------------

The cover points of the register port, the run states, the timing port and the
spies are listed below. A PSLVERR cause is counted only when the core is out of
reset, except for the core-reset cause itself.

.. table:: Control cover points

   ===============================  ============================================  ==============  ================
   Cover point                      What it shows                                 Module          Hit by
   ===============================  ============================================  ==============  ================
   ``cp_run_idle_starting``         Run state IDLE to STARTING                    dbk_cov_ctrl    top-small
   ``cp_run_starting_running``      Run state STARTING to RUNNING                 dbk_cov_ctrl    top-small
   ``cp_run_running_stopping``      Run state RUNNING to STOPPING                 dbk_cov_ctrl    top-small
   ``cp_run_stopping_idle``         Run state STOPPING to IDLE                    dbk_cov_ctrl    top-small
   ``cp_copy_idle``                 Physics copy at an orbit boundary in IDLE     dbk_cov_ctrl    top-small
   ``cp_copy_starting``             Physics copy at the first boundary in         dbk_cov_ctrl    top-small
                                    STARTING
   ``cp_accept_orbit_ecr``          Accept, orbit marker and event-counter reset  dbk_cov_ctrl    top-timing
                                    taken in one crossing of a run
   ``cp_pslverr_unmapped``          PSLVERR for a read of an unlisted address     dbk_cov_ctrl    top-small
   ``cp_pslverr_read_only``         PSLVERR for a write to a read-only register   dbk_cov_ctrl    top-small
   ``cp_pslverr_physics_run``       PSLVERR for a physics write outside IDLE      dbk_cov_ctrl    top-small
   ``cp_pslverr_orbit_run``         PSLVERR for ORBIT_LENGTH or STROBE_CONFIRM    dbk_cov_ctrl    top-small
                                    written outside IDLE
   ``cp_pslverr_tau_run``           PSLVERR for a write of TAU_SEED_THRESHOLD or  dbk_cov_ctrl    top-tau_registers_small
                                    TAU_ISO_FRACTION outside IDLE
   ``cp_pslverr_range``             PSLVERR for a value outside its range         dbk_cov_ctrl    top-small
   ``cp_pslverr_start``             PSLVERR for START outside IDLE                dbk_cov_ctrl    top-small
   ``cp_pslverr_stop``              PSLVERR for STOP outside RUNNING              dbk_cov_ctrl    top-small
   ``cp_pslverr_in_window``         PSLVERR for an input spy window access while  dbk_cov_ctrl    top-small
                                    the spy is armed or playback is on
   ``cp_pslverr_out_window``        PSLVERR for an output spy window access       dbk_cov_ctrl    top-spy
                                    while the output spy is armed
   ``cp_pslverr_arm_in_playback``   PSLVERR for arming the input spy during       dbk_cov_ctrl    top-playback
                                    playback
   ``cp_pslverr_playback_armed``    PSLVERR for enabling playback while the       dbk_cov_ctrl    top-small
                                    input spy is armed
   ``cp_pslverr_core_reset``        PSLVERR for an access while the core is in    dbk_cov_ctrl    top-resets
                                    reset
   ``cp_spy_in_command``            Input spy triggered by SPY_CONTROL            dbk_cov_ctrl    top-small
   ``cp_spy_in_accept``             Input spy triggered by an accept              dbk_cov_ctrl    top-spy
   ``cp_spy_in_lane_failure``       Input spy triggered by a lane failure         dbk_cov_ctrl    top-spy
   ``cp_spy_in_bcn``                Input spy triggered by its crossing number    dbk_cov_ctrl    top-spy
   ``cp_spy_in_stopped``            Input spy stopped after its post-trigger      dbk_cov_ctrl    top-small
                                    crossings
   ``cp_spy_out_command``           Output spy triggered by SPY_CONTROL           dbk_cov_ctrl    top-spy
   ``cp_spy_out_accept``            Output spy triggered by an accept             dbk_cov_ctrl    top-spy
   ``cp_spy_out_lane_failure``      Output spy triggered by a lane failure        dbk_cov_ctrl    top-spy
   ``cp_spy_out_bcn``               Output spy triggered by its crossing number   dbk_cov_ctrl    top-spy
   ``cp_spy_out_stopped``           Output spy stopped after its post-trigger     dbk_cov_ctrl    top-spy
                                    crossings
   ``cp_playback_start``            Playback started                              dbk_cov_ctrl    top-playback
   ``cp_playback_bcn``              Played crossing number taken from lane 0      dbk_cov_ctrl    top-playback
   ``cp_playback_stop``             Playback stopped                              dbk_cov_ctrl    top-playback
   ===============================  ============================================  ==============  ================

3.3 Tau finder
--------------

The cover points of the tau finder are listed below. ``dbk_cov_tau`` rebuilds
the tower totals of each crossing from the row-group stream into the finders,
with the same tower collector (``dbk_cov_towers``) as ``dbk_cov_halo``, and
applies the tau rules of the specification
(Dubreka-CJT Interface, section 6.4) to them. It takes TAU_SEED_THRESHOLD and
TAU_ISO_FRACTION from the APB writes that completed without PSLVERR, copied at
every physics copy, so a point that depends on them is judged with the values
of the last copy. The points on objects, flags and records read the output
lanes and the readout port of ``dbk_top``.

.. table:: Tau cover points

   ============================  ==============================================  ============  ==========================
   Cover point                   What it shows                                   Module        Hit by
   ============================  ==============================================  ============  ==========================
   ``cp_tau_plateau``            A tau seed with an equal total at a neighbour   dbk_cov_tau   top-tau_plateau_small
                                 later in raster order
   ``cp_tau_halo_max_above``     A halo total in the row above the core that     dbk_cov_tau   top-tau_halo_small
                                 reaches the seed threshold and beats its 3x3,
                                 next to a core tower that reaches it too
   ``cp_tau_halo_max_below``     The same in the halo row below the core         dbk_cov_tau   top-tau_halo_small
   ``cp_tau_halo_max_left``      The same in the halo column left of the core    dbk_cov_tau   top-tau_halo_small
   ``cp_tau_halo_max_right``     The same in the halo column right of the core   dbk_cov_tau   top-tau_halo_small
   ``cp_tau_sorter_full``        More tau seeds in one crossing than N           dbk_cov_tau   top-tau_full
   ``cp_tau_list_full``          A frame with all N tau slots valid              dbk_cov_tau   top-tau_full_small
   ``cp_tau_saturated``          A reported tau of E_T 0xFFFF with its sat bit   dbk_cov_tau   top-tau_sat_small
   ``cp_tau_sat_only``           Bit 4 of word 0 set by a saturated tau alone,   dbk_cov_tau   top-tau_sat_small
                                 with no saturated jet or cluster and no sum
                                 flag
   ``cp_tau_record_sat``         Bit 6 of word 19 in the record of the           dbk_cov_tau   top-tau_sat_small
                                 triggered crossing of an event
   ``cp_tau_iso_equal``          A tau seed with 128 * ring equal to             dbk_cov_tau   top-tau_iso_small
                                 TAU_ISO_FRACTION * cluster
   ``cp_tau_iso_above``          A tau seed with 128 * ring above                dbk_cov_tau   top-tau_iso_small
                                 TAU_ISO_FRACTION * cluster by at most 128
   ``cp_tau_iso_fraction_zero``  TAU_ISO_FRACTION 0 and a tau seed with an       dbk_cov_tau   top-tau_thresholds_small
                                 empty ring
   ``cp_tau_iso_fraction_max``   TAU_ISO_FRACTION 255 and a tau seed with        dbk_cov_tau   top-tau_thresholds_small
                                 128 * ring equal to 255 * cluster
   ``cp_tau_threshold_zero``     TAU_SEED_THRESHOLD 0 and a tau seed of total 1  dbk_cov_tau   top-tau_thresholds_small
   ``cp_tau_threshold_max``      TAU_SEED_THRESHOLD 2047 and a core tower of     dbk_cov_tau   top-tau_thresholds_small
                                 total 2046 that beats its 3x3
   ``cp_tau_eg_tower``           A tau and a cluster reported on one tower       dbk_cov_tau   top-tau_eg_tile_small
   ``cp_tau_eg_tile``            A tau and a cluster reported on different       dbk_cov_tau   top-tau_eg_tile_small
                                 towers of one 2x2 tile
   ============================  ==============================================  ============  ==========================

4. Top-Level Corner Scenario
============================

The scenario ``corners`` (make targets ``top-corners`` and, on the small
build, ``top-corners_small``) drives the data-path corners of the requirements
in one run. During the run the PHY model holds fifteen directed tower arrays
for four crossings each, one pattern in each array, in the order below.
Positions are written for the 16 x 32 core and scaled to the core height and
width of the build, so the scenario runs on every build.

* three plateaus of equal towers (a 5x5 EM block, a 2x2 EM block and a 3x3
  block of both layers), each of which must give exactly one cluster and one jet;
* EM maxima in the halo row or column next to the core, one side in each
  array, each beside a core tower one count lower, and a hadronic block in the
  halo;
* four 3x3 blocks of both layers centred in the halo row or column next to the
  core, one on each side, whose centre 3x3 sum beats every other sum of its jet
  window, so the neighbouring chip reports a jet there and this block must not;
* single saturated EM and hadronic towers in the core;
* every tower of the enabled lanes saturated in both layers, which sets the
  ET, Ex and Ey flags.

One lane is disabled for the whole run. It is chosen from the tower map
(Dubreka-CJT Interface, section 4.2) so that it carries no tower of the first
fourteen patterns, and a lane whose 27 slots all hold towers and that carries
core towers is preferred. On the small build and on the swept builds with
12 x 12 and 16 x 4 cores every lane with core towers carries a directed
tower, so a lane of halo towers is disabled there.

The reference model checks that each pattern reached the compared frames.
The testbench writes one line per pattern to ``cases.log``, with the
crossings that surely carry it, its towers and a rule, and the reference
model fails the run unless every one of these crossings was compared, the
towers of its enabled lanes are exactly those of the pattern, and the
objects that the model finds meet the rule. The rules are listed below.

.. table:: Rules of the directed patterns

   ==============  ========  ==================================================
   Rule            Patterns  Objects and flags required
   ==============  ========  ==================================================
   ``one_each``    0 to 2    Exactly one cluster and exactly one jet
   ``no_cluster``  3 to 6    No cluster
   ``no_object``   7 to 11   No cluster and no jet
   ``sat_object``  12, 13    A cluster or jet with its sat bit set
   ``sat_sums``    14        ET, Ex and Ey flags set
   ==============  ========  ==================================================

The check prints one ``case`` line per pattern with the data BCN and cycle of
its first crossing and the clusters and jets of that crossing's frame.

Random crossings follow, with a CRC error on LOCK_BAD consecutive frames of one
lane (loss of lock and relock), and single marker, crossing-number and CRC
errors on three other lanes. These five lanes are spread over the lanes that
carry core towers under the tower map, leaving out the disabled lane, and a
build with fewer such lanes adds the other lanes whose 27 slots all hold towers.
A slip of three words on a lane at the largest skew leaves that lane late, so
that every read finds its frame half received, until its frames are lost for six
crossings and resume at the skew before the slip. Two accepts are timed so that
their three-crossing windows cross the 512-row wrap of the latency buffer.
Accepts also arrive at random throughout. The reference model checks every
output frame and event.

The stimulus leaves no lane counter to chance, so the testbench expects all
five counters of every lane exactly. They are read long after the last lane
episode has ended, because the specification gives no delay from the read of
a crossing to the counter registers. Three rules of the stimulus make the
counts exact:

* The crossing-number error of its lane flips bit 7 of the crossing number.
  With an orbit of 64 crossings no read expects that tag, so the frame is
  never delivered and counts one crossing-number error only.
* The LOCKED receiver of the late lane takes the three inserted words and the
  next LOCK_BAD - 1 frames as LOCK_BAD misframed frames with the tag 0xA5.
  Their marker nibbles are the overhead nibbles of the inserted words, which
  the PHY model sets to 0, and CRC [11:0] of the slipped frames. The drop falls
  in word 5 of a frame, and the windows of three nibbles that HUNT compares
  before the next marker end in words 6 to 8 of that frame and in words 0 and
  1 of the next. Every false match needs CRC [11:8] to be one of the marker
  nibbles. The PHY model sets the low four bits of the EM value in word 1,
  slot 0 of each of the LOCK_BAD frames from the slip on so that it is not.
  Those bits reach CRC [11:8] with full rank, so one of their 16 values always
  fits.
* After the loss, BCN_ERR_LIMIT crossing-number errors drop lock in the gap,
  and the first windows after it end in words 0 and 1 of the resumed frame,
  which cannot hold the marker.

The testbench records the late lane's words at the pins through both episodes
and checks these rules on them: a good frame just before the slip, a marker
error in every misframed frame, the first marker window after each drop in
word 2 of the first frame that starts after the drop, LOCK_GOOD good frames
from there, and no word in the gap. The expected counters follow from the
read timing of section 5.3 of the specification, applied to the drop and lock
cycles seen at the pins. The late lane finds its frame in progress at every
read after its relock, so the first two of those reads are unlocked crossings
and the rest alignment errors.

The halo cover points of ``dbk_cov_halo`` rebuild the calibrated tower array
of each crossing from the row-group stream into the finders, taking row k of
row group g as array row 4g + k, and apply the seed rules of the
specification to the halo positions next to the core. With ``+tower_log``
(set for ``top-corners`` and ``top-small``) the collector writes every array
it has rebuilt to ``towers.log``. The reference model requires, for every
compared crossing, an array equal in EM, hadronic and valid bits to the
towers it calibrates from the link words, all at one offset from T0 that is
smaller than the output latency, and no array between them that belongs to no
crossing. A wrong row mapping therefore fails both tests. The reference model
reports objects of core seeds only, and its check of every output frame of
these crossings shows that the design reports none at a halo maximum.

The scenario ``relock_verify`` (make target ``top-relock_verify``, small build)
drives a bad frame into a lane that is verifying its lock. With LOCK_GOOD = 12,
three lanes lose lock in turn and take a CRC error on one verify frame, after
which the receiver must return to HUNT and lock again on the LOCK_GOOD frames
that follow the next candidate. The episodes are listed below.

.. table:: Relock episodes of top-relock_verify

   ====  =====  ===================================  ===============  =========================
   Lane  Skew   Loss of lock                         Bad verify       After the bad frame
                                                     frame
   ====  =====  ===================================  ===============  =========================
   1     16     LOCK_BAD frames with a CRC error     11 (of 11)       Next frame is a candidate
   4     0      LOCK_BAD frames with a CRC error     1 (of 11)        Next frame is a candidate
   6     9      Eight frames lost (BCN_ERR_LIMIT     6 (of 11)        Nine frames lost, so HUNT
                crossing-number errors)                               lasts ten crossings
   ====  =====  ===================================  ===============  =========================

The testbench predicts each episode with a frame-level receiver written from
the receiver rules of the specification. It checks that the frames at the
pins carry exactly the planned CRC errors and losses and that the bad frame is
the planned verify frame, and it fails if the prediction does not show two
returns to HUNT, two VERIFY spans and a final lock. LANE_STATUS is read
throughout each episode, and every read must show a state the receiver holds
after some word presented from five cycles before the setup phase to the
PREADY cycle, because the specification gives no delay from the framing to
the register. The model's register slack of four cycles is used for that.
Every HUNT or VERIFY span of at least 90 cycles must contain a whole
LANE_STATUS read, which shows the fall-back to HUNT (lane 6) and both VERIFY
spans (lanes 1 and 6) in the register. Counter reads during an episode must
lie between the reads decided four cycles after word 0 left the aligner and
every read whose last word came before PREADY. The failed-lane bit of every
output frame of the episode and the five lane counters once the lane is locked
again must equal the prediction exactly. Accepts cover every crossing of each
episode, so the reference model also compares their records.

The scenario ``relock_lower`` (make target ``top-relock_lower``, small build)
lowers LOCK_GOOD from 15 to 5 in IDLE while four lanes verify. Each lane loses
lock by LOCK_BAD frames with a CRC error and takes the next frame as its
candidate, at the times listed below. Crossings are counted from the crossing
at the orbit boundary of the copy, and a lane's count is its number of good
frames since the candidate.

.. table:: Lanes of top-relock_lower

   ====  =====  ==============  ===========================  ==================
   Lane  Skew   First CRC       Count before the new value   Allowed lock
                error           can apply                    frames
   ====  =====  ==============  ===========================  ==================
   1     16     -21             5 when the copy window       -13 to -4
                                opens
   3     8      -15             12 at the boundary, if not   -8 to 1
                                yet locked
   5     0      -8              5 at the boundary            -1 to 2
   6     0      -4              1 at the boundary            3
   ====  =====  ==============  ===========================  ==================

The first frame that a receiver judges with the new value may end anywhere in
the copy window of the specification, so the testbench derives every lock
frame that the window allows from the receiver rules. Lane 6 locks on its fifth
good frame in every history. For every cycle of the window at which all four
lanes have a frame to switch on, at least one of lanes 1, 3 and 5 must lock on
a frame that brings its count above 5, so a receiver that locks only when the
count equals LOCK_GOOD fails wherever it takes the new value. The testbench
checks that plan at run time. It also checks the failed-lane bit of every
output frame from two crossings before each lane's first CRC error to eleven
crossings after the boundary against each allowed lock frame, and LANE_CRC,
LANE_BCN and LANE_UNLOCKED must equal the counts of a lock frame that the bits
agree with, with LANE_MARKER and LANE_ALIGN at 0. LANE_STATUS is polled
throughout, every read must show a state of an allowed history as in
``relock_verify``, and one read of each lane must fall wholly inside the VERIFY
span that all its histories share. The reference model follows each lane with
both values through the window and compares every output frame, because a
copy that changes only LOCK_GOOD or LOCK_BAD excludes no crossing.

In ``relock_lower`` lane 1 locks under the old value before the copy, so a lane
1 that took the new value one copy late would still pass, and the plan check
holds only for switch cycles that all four lanes share. The scenario
``relock_lower_counts`` (make target ``top-relock_lower_counts``, small build,
``pclk_i`` equal to ``clk_i``) makes the same change with four lanes whose
counts lie below, at and above the new value when it applies, and it judges
every lane on its own. Lanes at skews 0 and 9 end their frames one cycle before
the orbit boundary of the copy and eight cycles after it, and the lane at skew 8
two cycles before and seven after. In ``relock_lower`` the frame ending one
cycle before the boundary was judged with the old value and the frame ending
seven cycles after it with the new one, so no frame of these lanes ends between
the two. The lanes are listed below, with crossings counted from the crossing
at the boundary and the lock frames seen, which are the same at seeds 1 to 12.

.. table:: Lanes of top-relock_lower_counts

   ====  =====  =========  ================  ==============  ===============  ==================
   Lane  Skew   Candidate  Count at the      Allowed lock    Lock frame one   Lock frame seen
                           boundary          frames          copy late
   ====  =====  =========  ================  ==============  ===============  ==================
   7     8      -11        10                -7 to 1         3                -1 (good frame 11)
   2     0      -8         8                 -4 to 2         6                0 (good frame 9)
   4     9      -6         5                 -2 to 1         8                -1 (good frame 6)
   1     0      -2         2                 2               12               2 (good frame 5)
   ====  =====  =========  ================  ==============  ===============  ==================

For each lane the testbench derives the lock frames that its own copy window
allows and the frame on which it would lock if it took the new value at the
next copy, one orbit later. Before it checks the run, it requires the second to
lie outside the first for every lane, so one lane that switches one copy late
fails the failed-lane bits and counters of that lane alone. The failed-lane
bits, LANE_CRC, LANE_BCN and LANE_UNLOCKED of every lane must then agree with
one allowed lock frame, as in ``relock_lower``. A lock frame of good frame k,
with k between 5 and 15, shows that the lane took the new value on that frame
with a count of k - 1, and a lock on good frame 5 shows a count below 5. The
test fails unless one lane shows each of the three cases. The reference model
forks every lane on its own at each frame of the window and keeps the history
that the compared frames agree with.

The check of the seed 1 logs was repeated with a copy of the reference model in
which one lane takes the new value one copy late. It fails for each of the four
lanes in turn. The same change fails ``relock_lower`` for lanes 3, 5 and 6 and
passes for lane 1. Because the specification lets each lane switch on any frame
of its window, a lane that took the new value early but locked only on a later
frame inside the window cannot be told from one that switched on that later
frame.

The scenario ``lock_limit`` (make target ``top-lock_limit``, small build) locks
clean lanes at the smallest crossing-number limits. Up to two crossings whose
frames completed before a lock are read after it, and the Interface, section
5.3, gives them the unlocked status, so they neither count as crossing-number
errors nor drop the lane at BCN_ERR_LIMIT 1 or 2. The settings are listed
below, each in a run of its own with accepts at one in four.

.. table:: Settings of top-lock_limit

   =============  ================  =========  ==============================================
   BCN_ERR_LIMIT  ALIGN_LATENCY     LOCK_GOOD  Faults in each setting
   =============  ================  =========  ==============================================
   1, 2           29, 30, 34        1, 2, 3    All lanes lose three frames and take new skews
                                               from 0 to 16, then half of them lose two
                                               frames and the others take LOCK_BAD frames
                                               with a CRC error
   =============  ================  =========  ==============================================

The three latencies of one pair of BCN_ERR_LIMIT and LOCK_GOOD take
consecutive runs of lanes through the skews, so every skew from 0 to 16
relocks at each of the six pairs, and the test fails if one is left out. The
skews of 0 to 4 at ALIGN_LATENCY 34 and of 0 at 30 give two such reads, the
others one or none. From the first good crossing of a lane after each fault,
every crossing of that lane must be good, and the first one must come no later
than the fault, LOCK_GOOD and four more crossings. LANE_BCN must count exactly
the crossing-number errors of the lost frames (BCN_ERR_LIMIT or the loss
length, whichever is smaller), and the reference model checks every frame,
record, LANE_UNLOCKED, LANE_CRC and LANE_BCN read.

The scenario ``relock_limit`` (make target ``top-relock_limit``, small build)
takes lanes that are LOCKED in a run and makes them lose lock and relock at
the same small limits. The seed draws the whole plan. Each of the eight
settings below is written in IDLE, in an order drawn from the seed, and
followed by a run with accepts at one in four that holds two episodes. In an
episode every lane faults in the same crossing and then receives clean frames
again. Each setting draws an order of the lanes, and the first half of it
takes a lane loss in the first episode and the second half in the second. The
other lanes take CRC and marker errors by turns, starting from a kind drawn for
each lane, so every lane takes all three kinds. The faults are listed below.

.. table:: Faults of top-relock_limit

   ==============  ===============================================================
   Fault           Frames
   ==============  ===============================================================
   CRC errors      LOCK_BAD frames with one payload bit flipped
   Marker errors   LOCK_BAD frames with one marker bit flipped
   Lane loss       BCN_ERR_LIMIT or more lost frames, after which the lane comes
                   back at a new skew once its old frames have ended
   ==============  ===============================================================

The settings are listed below. LOCK_BAD is 2 in the even steps of the order and
3 in the odd ones.

.. table:: Settings of top-relock_limit

   ==================================================  =============  =========
   ALIGN_LATENCY                                       BCN_ERR_LIMIT  LOCK_GOOD
   ==================================================  =============  =========
   One value from 30 to 34 and one from 28 below it    1, 2           1, 3
   ==================================================  =============  =========

Each value of ALIGN_LATENCY keeps its own sequence of new skews, a fresh random
order of 0 to 16 on every pass, so every skew relocks at both values. The
length of a loss sets where HUNT starts. A loss ends with a crossing-number
drop in cycle c + ALIGN_LATENCY - 2 of its BCN_ERR_LIMIT-th crossing, and the
returning frames may already have begun by then. The lost lanes of an episode
are given the roles below.

.. table:: Lost lanes of an episode in top-relock_limit

   =====================================  ==================  ===========================================
   Lane                                   New skew            Lost frames and start of HUNT
   =====================================  ==================  ===========================================
   First, whose LANE_STATUS is read       Next of the         14, HUNT in the gap. At LOCK_GOOD 3 the
                                          sequence            lane also loses 8 to 10 frames after its
                                                              candidate, which stretches VERIFY to at
                                                              least 90 cycles
   Second in the first episode, at        ALIGN_LATENCY - 30  BCN_ERR_LIMIT to BCN_ERR_LIMIT + 2, HUNT
   ALIGN_LATENCY 30 or more               or, above 30, one   from word 1 or 2 of a returning frame, which
                                          less at random      is the candidate, and two pre-lock reads
   First full lane after the first in     Next of the         Short enough for HUNT to start in a
   the second episode                     sequence that       returning frame, which is skipped
                                          starts HUNT after
                                          word 2
   Others                                 Next of the         BCN_ERR_LIMIT to two more than the
                                          sequence            shortest loss with HUNT in the gap
   =====================================  ==================  ===========================================

The testbench predicts every lane with a frame-level receiver written from
sections 5.1 to 5.3 of the Interface, including the pre-lock reads. A frame
whose word 2 is taken in HUNT is the candidate even when its words 0 and 1 were
framed in LOCKED, because the nibble history of section 5.1 keeps words of
every state. A lane whose HUNT starts after word 2 sends that frame with a
CRC that cannot complete a false marker (as in ``corners``), and the short
last lane, whose slots do not all carry towers, is never given such a loss.
Before an episode runs, the testbench checks that the prediction drops each
lane once, relocks it on the frame that the plan intends (the LOCK_GOOD-th good
frame from the first frame whose word 2 comes after the start of HUNT) and
makes every crossing from that frame on good. It then checks the failed-lane
bit of every lane in every output frame from two crossings before the fault to
nine crossings after the latest lock frame, and after each episode LANE_STATUS
(LOCKED) and all five counters of every lane, which must equal the statuses of
the prediction summed since the CLEAR_COUNTERS of the run. The crossing-number
errors are therefore those of the lost frames only, and the reads of crossings
whose frames came before a relock must count as unlocked. LANE_STATUS of the
first lost lane is read throughout each episode, every read must show a state
that the prediction holds within the read's window (as in ``relock_verify``),
and one read must fall wholly inside its HUNT span and, at LOCK_GOOD 3, one
wholly inside its VERIFY span. The test fails unless every skew from 0 to 16
relocks at both values of ALIGN_LATENCY, a relock with two pre-lock reads
occurs at both values of BCN_ERR_LIMIT and HUNT starts at least once in each
of the three places (between frames, at word 1 or 2, after word 2). The
reference model checks every frame, record and counter read.

``make top-relock_limit`` passed at ``SEED=1`` to ``SEED=6``, each with the
reference model check, in 56,114 cycles as before the plan was drawn from the
seed (23 to 25 s per seed). The results are listed below.

.. table:: Seeded plans of top-relock_limit

   ====  =============  ======================  ===============  ==================  =============
   Seed  ALIGN_LATENCY  HUNT between frames,    Two pre-lock     Reads inside        Frames checked
                        at word 1 or 2, after   reads at limit   VERIFY              lane by lane
                        word 2                  1 and 2
   ====  =============  ======================  ===============  ==================  =============
   1     30, 29         46, 6, 12               6, 6             22                  503
   2     30, 29         35, 9, 20               6, 6             23                  506
   3     34, 33         39, 11, 14              25, 26           22                  507
   4     32, 28         45, 6, 13               12, 9            21                  504
   5     31, 28         45, 6, 13               9, 6             21                  505
   6     34, 28         38, 7, 19               11, 13           23                  504
   ====  =============  ======================  ===============  ==================  =============

Every seed runs 128 relocks. A copy of the testbench whose prediction and plan
took a frame as the candidate only when its word 0 came after the start of
HUNT failed at ``SEED=1`` on the failed-lane bits of all six relocks with
HUNT from word 1 or 2 and on the LANE_UNLOCKED counts of their lanes. An earlier copy, whose
prediction had no pre-lock reads and expected LANE_STATUS to read LOCKED
throughout, failed at ``SEED=1`` on failed-lane bits and on the polled
LANE_STATUS reads. Both were deliberate test bugs and are not part of the
suite.

The clamp of Ex and Ey to the 16-bit signed range has directed tests of its
own, listed below. Their tower arrays hold no saturated tower, so every Ex and
Ey flag they expect comes from the clamp alone, and the testbench counts the
crossings of each clamp direction from its own sums of the arrays it sends.

.. table:: Directed data-path tests

   =========================  =======  ===============================================  =======================================
   Make target                Build    Testbench checks                                 Cover points hit
   =========================  =======  ===============================================  =======================================
   ``top-esums_clamp``        default  Ex, Ey and their flags against its own sums on   ``cp_sums_ex_high``, ``cp_sums_ex_low``,
                                       held arrays that take each past +32767 and       ``cp_sums_ey_high``, ``cp_sums_ey_low``
                                       below -32768 (from one LSB of the scalar sum
                                       past the edge to the largest and smallest Ex
                                       and Ey sums that COS, SIN and unsaturated
                                       towers allow) and exactly to 32767 and -32768.
                                       Each direction on at least four crossings, each
                                       with its flag seen set
   ``top-esums_clamp_small``  small    As ``top-esums_clamp`` with the two whole-core   As ``top-esums_clamp``
                                       coefficient tables only
   =========================  =======  ===============================================  =======================================

5. Spy, Playback and Register Scenarios
=======================================

The spy and playback rules of the specification, and its rule for PRDATA on
writes and refused reads, are checked by the spy unit test and the top-level
tests below. The
reference model compares every spy word that it can predict, every played
crossing and every output frame, and the PRDATA of every write and refused
read in every top-level test. The testbench makes the checks named in the third
column on its own.

.. table:: Spy, playback and register tests

   =========================  =======  ===============================================  =======================================
   Make target                Build    Testbench checks                                 Cover points hit
   =========================  =======  ===============================================  =======================================
   ``unit-spy``               default  A write of one word, all four strobes or two,    Not measured
                                       to input rows 0, 76 and 143 and output rows 3,
                                       150 and 287, with the spy idle and after
                                       playback. Every word of the row is then read
                                       and compared with the testbench model, so any
                                       other word that changed fails the test
   ``top-spy``                small    Armed and triggered bits for every trigger       ``cp_spy_in_*``, ``cp_spy_out_*``,
                                       source, refused window accesses while armed      ``cp_pslverr_out_window``
   ``top-spy_default``        default  As ``top-spy``                                   As ``top-spy``
   ``top-playback``           small    32 played frames against the captured ones       ``cp_playback_start``,
                                                                                        ``cp_playback_bcn``,
                                                                                        ``cp_playback_stop``,
                                                                                        ``cp_pslverr_arm_in_playback``
   ``top-playback_default``   default  As ``top-playback``                              As ``top-playback``
   ``top-playback_reset``     small    Played frames before a core reset in             ``cp_pslverr_core_reset``,
                                       mid-playback and after it from rows written      ``cp_playback_start``
                                       again, PSLVERR after at most eight wait states
                                       and PRDATA 0 during the reset, an access in the
                                       first cycle after the release
   ``top-spy_overwrite``      small    Marker nibbles in place of APB-written rows      ``cp_spy_in_command``
                                       after a whole ring and after six crossings
   ``top-spy_word_write``     small    Only the addressed words change after 30         Not measured
                                       single-word writes to both windows, read back
                                       over the rows around them, and a pattern
                                       written word by word plays back the capture
   ``top-spy_crc_lane``       small    The frame with the wrong CRC, its marker and     ``cp_spy_in_lane_failure``,
                                       crossing number, in the trigger entry only,      ``cp_lane_crc``
                                       and the lane counters
   ``top-spy_marker_lane``    small    The frame with the wrong marker and CRC, its     ``cp_spy_in_lane_failure``,
                                       crossing number, in the trigger entry only,      ``cp_lane_marker``
                                       LANE_MARKER 1 and LANE_CRC 0
   ``top-spy_arming``         small    No trigger from accepts in IDLE, STARTING and    ``cp_spy_in_accept``,
                                       STOPPING, triggered bits cleared by arming       ``cp_spy_out_accept``
   ``top-prdata``             small    PRDATA 0 on writes to every address region and   ``cp_pslverr_unmapped``,
                                       on refused reads, in IDLE and RUNNING            ``cp_pslverr_read_only``,
                                                                                        ``cp_pslverr_physics_run``,
                                                                                        ``cp_pslverr_range`` and others
   ``top-spec_registers``     small    Reset value of every control, status, readout,   Not measured
                                       spy, physics scalar and lane register and of
                                       the first and last calibration, COS and SIN
                                       words. Both ends of every range and the values
                                       just outside them, ranges applied to the value
                                       that PSTRB leaves, unused bits, COS and SIN
                                       sign extension, address bits [1:0], reads of
                                       CONTROL and SPY_CONTROL, START with STOP and
                                       CLEAR_COUNTERS with STOP refused as a whole in
                                       IDLE, writes without strobes refused in
                                       RUNNING, STATUS [3:2] before the first strobe,
                                       between the first strobe and the first marker
                                       and after both. PSLVERR and PRDATA 0 at the
                                       unlisted words 0x011BC, 0x011C8, 0x011FF and
                                       0x01200, around and inside the tau register
                                       range
   =========================  =======  ===============================================  =======================================

The cover points in the last column were read from the coverage data of each
test run with ``SEED=1``.

The resets of one clock domain alone are driven by the three tests below, each
on the small build with the free ``pclk_i`` (7,330 ps against 2,778 ps). The two
core reset tests log the setup cycle of every transfer in apb.log. A watch of
the testbench checks ``out_valid_o``, ``ro_tvalid_o`` and ``busy_o`` at both
edges of ``clk_i`` during every core reset, so from half a cycle after the
assertion, and fails any readout word offered while ``ro_tready_i`` is high.
Another watch on ``pclk_i`` requires PSLVERR, PRDATA 0 and at most eight wait
states of every access whose setup phase and access phase lie in a core reset.
The reference model checks the same bound from apb.log and compares the first
read after an abandoned write with the value before and after that write.

.. table:: Reset tests

   =========================  ==========================================================================
   Make target                Scenario and testbench checks
   =========================  ==========================================================================
   ``top-spec_reset_core``    Core reset in RUNNING while frames flow and an event is part sent, once
                              with the sink stalled, 14 events held and ``busy_o`` high, once with the
                              sink ready in 40 % of cycles. During the reset the sink is ready and
                              accepts arrive. The first access after each release, in its first
                              ``pclk_i`` cycle, is a read of RO_STATUS (16 free) or a write of
                              L1_LATENCY read back, then reset values, and each time a new run with
                              random accepts whose frames and events the model compares. Strobes
                              and link words keep running across the second and third releases,
                              placed one and three cycles before a strobe
   ``top-spec_reset_access``  23 accesses refused during a core reset in IDLE, writes of non-reset
                              values to control, physics, spy and calibration registers, START, an
                              arming and reads, and a last write of L1_LATENCY that ends just before
                              the release. A read of L1_LATENCY in the first ``pclk_i`` cycle after
                              the release, then every reset value and no run from the START. A
                              second reset meets a write in flight, and a write in the first cycle
                              after its release is served with PRDATA 0 and read back
   ``top-spec_reset_apb``     APB resets in RUNNING with random accepts and the sink ready in half of
                              the cycles, asserted and released between clock edges inside pclk_i
                              cycle -1 (setup) to 10 of a write of OUT_SPY_CONFIG, a read of an
                              output spy word, a refused write and a read of ID. The access in the
                              first ``pclk_i`` cycle after each release has a response unlike the
                              abandoned one and is checked. OUT_SPY_CONFIG reads the old or the new
                              value, the old one when the reset came in the setup phase. Frames and
                              events are compared throughout, then the configuration, lane states
                              and counters and the readout counters are read back unchanged
   =========================  ==========================================================================

The three tests pass at ``SEED=1`` to ``SEED=3``. Every access refused during
a core reset in ``top-spec_reset_access`` took exactly eight wait states, the
limit of the specification, and a copy of the test with the limit set to seven
fails. In ``top-spec_reset_apb`` 41 of 48 accesses were abandoned at each seed,
and 7 or 8 of the 10 abandoned OUT_SPY_CONFIG writes took effect. The core
resets of the testbench fall right after a rising edge of ``clk_i``, so no test
asserts ``rst_ni`` between clock edges.

6. Crossing Timing and Run-State Scenarios
==========================================

The tests below check the crossing phase, the run-state edges and the orbit
length. The top-level tests run on the small build, and the reference model
checks every output frame and event and every RO_LOST, RO_EVENTS and
EVENT_COUNT read. ``unit-ctrl`` runs ``dbk_ctrl`` alone against the timing and
run-state model of its own testbench.

.. table:: Crossing timing tests

   ==============================  ==============================================================
   Make target                     Stimulus and checks
   ==============================  ==============================================================
   ``top-phase_move_run``          In RUNNING with STROBE_CONFIRM = 1, eight strobe advances, one
                                   of each amount from 1 to 8 cycles, each cutting one crossing to
                                   9 minus that many cycles. Accepts fall in the crossings before,
                                   at and after each cut, including pairs less than nine cycles
                                   apart, and in the crossings whose windows read the cut row.
                                   The moves are 66 crossings apart, and random accepts follow the
                                   last one for 300 crossings. No frame may appear for a cut
                                   crossing, and RO_LOST must count the six accepts that follow a
                                   taken one too closely.
   ``top-run_edge_accept``         Two runs, each with accepts in the last crossing of STARTING,
                                   the crossing that enters RUNNING and the next one, then in the
                                   last crossing of STOPPING, the crossing that leaves it and the
                                   next one. Exactly the two accepts in RUNNING give events.
   ``top-stop_boundary``           With ORBIT_LENGTH 16, L1_LATENCY 16 and an accept in every
                                   crossing around a boundary, one STOP per trial, aimed so that
                                   it reaches the run control at every cycle from 9 before to 9
                                   after the boundary, with the readout sink stalled and then
                                   ready. A STOP up to the boundary cycle must give IDLE with the
                                   boundary accept not counted, a later one STOPPING with it
                                   taken or counted in RO_LOST, and EVENT_COUNT, RO_LOST and
                                   RO_EVENTS must account for every accept.
   ``top-stop_boundary_async``     As ``top-stop_boundary`` with ``pclk_i`` at 7330 ps against
                                   the core clock of 2778 ps, up to 76 trials per sink mode.
   ``unit-ctrl`` (boundary sweep)  With ORBIT_LENGTH 16 and an accept in every crossing, START
                                   from IDLE and then STOP from RUNNING reach the run control at
                                   each offset from 12 cycles before to 12 cycles after the
                                   phase-0 cycle of a boundary crossing, one run per offset. The
                                   state after the boundary, the copies at it and at the next
                                   boundary, the first cycle of RUNNING or IDLE and the accepts
                                   of the five crossings around the boundary are compared with
                                   the rule of Interface, section 11.2.
   ``top-orbit_length_phase``      In IDLE, ORBIT_LENGTH is shortened from 200 at BCN 40 to 41
                                   (the BCN is the new ORBIT_LENGTH - 1) and to 20 (above it),
                                   with the write started at each of nine consecutive cycles, and
                                   restored at BCN 5. The labels of every following frame are
                                   compared.
   ``top-align_latency_change``    In IDLE, ALIGN_LATENCY is changed from 34 to 28, 31, 29 and 34,
                                   each written ten crossings after an orbit boundary and copied at
                                   the next one. A run with random accepts follows the last change
                                   for 150 crossings.
   ``top-align_latency_counters``  The same changes, with every lane counter cleared before
                                   each one and required to read 0 ten crossings after its copy.
   ``top-align_faults``            In IDLE, ALIGN_LATENCY is changed from 34 to 28, 33, 29 and 34
                                   while one lane is disabled and enabled again by the same
                                   copies. Two CRC errors on one lane and four lost frames on
                                   another fall on crossings in flight at each copy, and the lane
                                   counters are read after each copy.
   ``top-align_playback``          The same changes while the input spy plays 16 captured
                                   crossings, one of them with a CRC error on one lane.
   ``top-spec_ecr``                Event-counter resets alone in IDLE, RUNNING and STOPPING, with
                                   an accept in the same crossing, in the crossing after an
                                   accept, and six at random among random accepts. Orbit marker,
                                   accept and event-counter reset together at each of phases 1 to
                                   8, which must change nothing. EVENT_COUNT is read after each
                                   step, and the second run numbers its events on from the first.
   ==============================  ==============================================================

The tests ``top-phase_move_run``, ``top-align_latency_change``,
``top-align_latency_counters``, ``top-align_faults`` and ``top-align_playback``
set ``follow_min`` to 50 in meta.txt. For every cut crossing and every
ALIGN_LATENCY change, the reference model then requires at least 50 compared
frames before the next one, an orbit boundary among them and at least one of
them with HT above 0, so that a jet batch paired with the wrong crossing would
show in the sums of a compared frame. The model reports these counts for every
test. A lower ALIGN_LATENCY moves T0 of the first crossing after the copy less
than nine cycles after the one before it, so the fixed latency cannot hold for
both. The specification lets one crossing in flight at the copy go without a
frame, but does not say which one.

The changes that the specification allows while crossings flow, and that can
shorten a crossing, drop its frame or fail lanes, are driven by the tests
below. The reference model compares every later frame, sums included, except
those listed in the last column.

.. table:: Changes while crossings flow

   ========================  ===========  ===================================  ==============================
   Change                    Run states   Tests                                Frames left out
   ========================  ===========  ===================================  ==============================
   Strobe phase move         Any          ``top-phase_move_run`` (eight        The cut crossing
                                          moves in RUNNING),
                                          ``top-ctrl_flywheel`` (one move)
   ALIGN_LATENCY copy        IDLE,        ``top-align_latency_change`` (two    At a lower, the crossing at
                             STARTING     lower and three higher values),      the switch that has no frame,
                                          ``top-align_faults``,                and in ``top-lanes`` every
                                          ``top-align_playback``,              crossing in flight at the copy
                                          ``top-lanes`` (30 to 32, default
                                          build)
   Core reset alone          Any          ``top-resets`` (default build),      Crossings in flight at the
                                          ``top-ctrl_resets``,                 reset, lanes that the release
                                          ``top-playback_reset``,              leaves undecided
                                          ``top-spec_reset_core``
   APB reset alone           Any          ``top-resets`` (default build),      None
                                          ``top-spec_reset_apb``
   PLAYBACK set or cleared   Any          ``top-playback``,                    The relock span after the
                                          ``top-playback_default``,            clear
                                          ``top-playback_reset``
   Loss of lock and relock   Any          ``top-lanes``, ``top-corners``,      None, the towers of a failed
                                          ``top-lock_limit``,                  lane read as zero
                                          ``top-relock_limit``,
                                          ``top-relock_verify``,
                                          ``top-relock_lower``,
                                          ``top-relock_lower_counts``
   Lock of clean lanes       Any          ``unit-link_rx`` (clean lock         None
                                          sweep, LOCK_GOOD 1 to 3,
                                          BCN_ERR_LIMIT 1 and 2,
                                          ALIGN_LATENCY 28, 29, 30 and 34,
                                          skews 0 to 16)
   Orbit-marker move         Any          ``top-ctrl_flywheel``,               None
                                          ``top-orbit_length_move``,
                                          ``top-orbit_length_move_short``
                                          (ORBIT_LENGTH written between
                                          the markers)
   ========================  ===========  ===================================  ==============================

The clean lock sweep of ``unit-link_rx`` is checked against the receiver
model of its own testbench and the lock rule (Dubreka-CJT Link Receive and
Alignment Unit, section 6).

Only the five tests that set ``follow_min`` require a number of compared frames
after each change. In the other tests the frames after a change are compared
for as long as the test runs on.

Every ALIGN_LATENCY value serves every skew, so a single read of a crossing in
flight at the copy finds its frame at the old value and at the new one, and a
lane that is locked and receives good frames can only be good. The reference
model places the read of every crossing in flight at a copy that changes only
ALIGN_LATENCY, LANE_ENABLE and the lock settings from the cycles of the output
frames, and compares its frame and lane statuses. Only the counters of the
crossing that a lower leaves without a frame stay open (Dubreka-CJT Top-Level
Testbench, section 3.1). ``top-lanes`` copies
ALIGN_LATENCY together with other physics registers, so its crossings in
flight are still excluded.

``unit-link_rx`` copies ALIGN_LATENCY 25 times while crossings flow, across 28
to 34 with every step from +1 to +6 and from -1 to -6, at every phase of the
crossing for raises and for lowers. Its frames are collected by tag, because
the read cycle of a crossing in flight at a copy is left open. Every crossing
must be delivered at most once, with its own tag, the words sent and no failed
lane, at the old or the new latency if it was in flight at the copy and at the
latency in force otherwise. Around a raise every crossing must be delivered,
around a lower at most one may be missing, and every lane counter must read 0
after the copies. With ``SEED=1`` the test passes, and each of the 12 lowers
leaves out exactly one crossing (7 cut by the next read and 5 never read).

In ``top-phase_move_run`` the link frames keep their own grid when the strobe is
advanced, so they fall behind the new phase by the sum of the advances modulo
nine. The lane skews of 0 to 8 keep that within the 16 cycles that every
ALIGN_LATENCY covers. A cut crossing no longer than the lag before its advance
gets no link frame, and four of the eight cuts are of each kind. The records of
the row of a cut crossing are not compared, and the model reports how many were
left out.

The specification gives no delay from an APB write to its register, only that
the write reaches it between the setup phase and PREADY. In
``top-orbit_length_phase`` ``pclk_i`` equals ``clk_i`` and apb.log carries the
setup cycle, so the model tries as the first crossing with the new length each
crossing that starts inside the transfer and the one after PREADY, and takes
the one the frames show. A crossing start inside the transfer therefore cannot
fail the test. It fails only if a crossing that starts after PREADY keeps the
old length, or one that starts before the setup phase takes the new one. The
lanes are disabled and orbit markers stop after the first one, because the
testbench cannot know the crossing from which its own BCN should follow the
new length.

``top-run_edge_accept`` and ``top-orbit_length_phase`` were run with
``SEED=1`` and ``SEED=2``, ``top-phase_move_run`` and ``top-stop_boundary_async``
with ``SEED=1`` to ``SEED=3``, ``top-stop_boundary`` with ``SEED=1``
and the two ALIGN_LATENCY tests with ``SEED=1`` to ``SEED=5``, with the results
below.

.. table:: Results of the crossing timing tests

   ==============================  ======  ========================================================
   Make target                     Result  Finding
   ==============================  ======  ========================================================
   ``top-phase_move_run``          pass    45 accepts at seed 1, 39 taken and 6 dropped for their
                                           spacing, as RO_LOST shows. The cut crossings give no
                                           frame, and the records and header labels of their rows
                                           are left out. 66 frames are compared after each of the
                                           first seven cuts and 380 after the last, 24 to 162 of
                                           them with HT above 0, with an orbit boundary in each
                                           span.
   ``top-run_edge_accept``         pass    The accept of the crossing that enters RUNNING is taken
                                           and that of the crossing that leaves STOPPING is not.
   ``top-stop_boundary``           pass    19 trials per sink mode, each landing from -9 to +9
                                           reached once.
   ``top-stop_boundary_async``     pass    Seeds 1 to 3, 29 to 38 trials per sink mode.
   ``top-orbit_length_phase``      pass    790 frames compared. Every ORBIT_LENGTH write spans 15
                                           cycles from the setup phase to PREADY, so two or three
                                           crossing starts lie inside it.
   ``top-align_latency_change``    pass    115 frames compared after each of the first four
                                           changes and 315 after the last at seed 1. At each lower
                                           value one crossing in flight at the copy gives no
                                           output frame, so frames 12 and 16 cycles apart appear
                                           where 3 and 7 would keep the latency.
   ``top-align_latency_counters``  pass    Every lane counter reads 0 after every copy.
   ==============================  ======  ========================================================

In ``top-orbit_length_phase`` the first crossing with the new length, at every
one of the nine phases, fits a write that reaches its register eight cycles
after the setup phase and acts from the next crossing. It fits equally well a
write that reaches its register seven cycles after the setup phase and acts one
crossing late when that cycle is the one before a crossing start, because the
specification gives no delay from the APB port to the register. The test can
therefore catch that fault only in a design whose register is written in the
PREADY cycle.

7. Readout Soak
===============

Two tests run the readout for a long time at the accept rules of the readout
target. ``top-soak_dense`` is part of ``make test``, and ``top-soak`` runs only
on its own because it takes far longer than the rest of the suite. Both use
3-crossing windows (PRE 1, POST 1), a readout sink ready in a random half of
the cycles and accepts limited to 8 in any 128 crossings. They are listed
below.

.. table:: Readout soak tests

   ==============  =====  ===========  =====================================================
   Make target     L1     Crossings    Accepts
   ==============  =====  ===========  =====================================================
   top-soak        16     100,000      Random, one in 40 crossings on average
   top-soak_dense  500    4,096        Eight in consecutive crossings, then none for 120,
                                       the densest pattern the rules allow
   ==============  =====  ===========  =====================================================

The reference model compares every event with its accept, in order and with
its event number, and every record with the crossing it labels, so an accept
that is lost, duplicated or reordered fails. The testbench also checks that
``busy_o`` is never asserted, that RO_LOST reads 0 throughout and that the
accepts sent obey the rules. The testbench counts the derandomizer occupancy
every cycle with the timing that the specification gives for RO_STATUS (a slot
is held from three cycles after the phase-0 cycle of its accept to the last
word of its event). RO_STATUS is read throughout, and each read must equal a
value of that count during the read's APB transfer. The reference model makes
the same check on every RO_STATUS read. The peaks of the count and of the reads
are reported.

Two directed tests drive the derandomizer to the edges that the soaks never
reach. In both, the testbench keeps its own slot count from the rules of the
specification. An accept of phase-0 cycle c finds a slot when the last words
taken up to cycle c + 2 leave one free, its slot shows from cycle c + 3, and a
last word taken in cycle x frees its slot from cycle x + 1. ``busy_o`` must equal
the busy condition of that count on every cycle of the run, and STATUS [4] and
RO_STATUS [5] are read while it is set and after it clears. The reference
model decides every drop with the same rule and compares every event header.
The tests are listed below.

.. table:: Derandomizer edge tests (small build)

   =====================  =============================================================
   Make target            Stimulus and checks
   =====================  =============================================================
   ``top-spec_busy``      Windows of PRE 2. With all 16 slots held, the sink takes the
                          last word of the oldest event from 4 cycles before to 4 cycles
                          after the phase-0 cycle of an accept, which must be taken up to
                          2 cycles after it and dropped from 3 on, with RO_LOST read after
                          each. The same with 13 slots held, where ``busy_o`` falls and
                          rises around each accept. Then 1,440 crossings of accepts at one
                          in three with the sink ready in 2 to 12% of the cycles, or in
                          all of them for every third span of 120 crossings.
   ``top-spec_dropped``   Sink stalled, 16 accepts taken and 4,095 dropped in consecutive
                          crossings, then the sink released and one more accept, whose
                          header must report 4,095. The same with 4,100 drops, which the
                          header must report as 4,095, with RO_LOST read as 8,195.
   =====================  =============================================================

8. Unit Tests at Other Build Sizes
==================================

The finders, the energy sums and the sorters are also tested as units at core
sizes that no top-level model is built for. Each of these tests runs the
testbench of its unit, with the reference of that testbench, in a model built
with the defines below. A CORE_ETA of 8 or 12 gives two or
three core row groups, so every crossing leaves the unit as two or three
batches. A CORE_PHI of 12 gives jet batches of 3 tiles and cluster batches of
12 tiles, which are not powers of two. Every test fails when its defines have
not reached ``dbk_pkg``.

.. table:: Finder and energy-sum tests at other build sizes

   ========================  ========  ========  ======  ===========  ==============================
   Make target               CORE_ETA  CORE_PHI  Window  NUM_OBJECTS  Reference
   ========================  ========  ========  ======  ===========  ==============================
   ``unit-egamma_e8p12``     8         12        9       16           Finder of ``tb_egamma``
   ``unit-egamma_e12p8``     12        8         9       16           Finder of ``tb_egamma``
   ``unit-tau_e8p12``        8         12        9       16           Finder of ``tb_egamma``,
                                                                        total layer
   ``unit-tau_e12p8``        12        8         9       16           Finder of ``tb_egamma``,
                                                                        total layer
   ``unit-jet_e8p12``        8         12        9       16           ``jet_model_pkg``
   ``unit-jet_e12p8``        12        8         7       16           ``jet_model_pkg``
   ``unit-esums_e8p12``      8         12        9       16           Sums of ``tb_esums``
   ``unit-esums_e12p8``      12        8         7       16           Sums of ``tb_esums``
   ========================  ========  ========  ======  ===========  ==============================

The e/gamma and jet testbenches count the objects that they check in the first
and last core row and in the first and last core column, at every build, and
fail when any of the four counts is zero. The jet tests above send 200 random
crossings in place of the 40 of the other jet tests (parameter ``CROSSINGS`` of
``tb_jet``).

The two sorter tests below run the jet and cluster shapes of their build
together with other shapes of the same build sizes, among them the batches
that a CORE_PHI of 12 or 28 gives. Each shape sorts 300 crossings against the
reference sort of ``tb_sorter_shape`` and takes a reset in mid-traffic, and
``dbk_sorter_sva`` is bound into every instance.

These two tests and the sorter tests at the default and small builds
(``unit-sorter`` and ``unit-sorter_small``) share one testbench body
(``tb_sorter_sizes``), which holds the reset sequence, the cycle watchdog and
the result check. Each test gives it the shapes, seeds and timing below. The
body fails a test when ``dbk_pkg`` does not have the build sizes of the test,
when a shape is not done at the watchdog, on any list error and when a shape
checked no list.

.. table:: Settings of the sorter tests

   ========================  ======  =========  ==========  ===========  ========  ========
   Make target               Shapes  Crossings  Reset at    Reset for    Watchdog  Seeds
                                     per shape  (cycles)    (cycles)     (cycles)
   ========================  ======  =========  ==========  ===========  ========  ========
   ``unit-sorter``           16      400        1,003       4            60,000    11 to 26
   ``unit-sorter_small``     2       300        700         2            20,000    21, 22
   ``unit-sorter_e12p20``    8       300        700         2            30,000    31 to 38
   ``unit-sorter_e8p24``     8       300        700         2            30,000    31 to 38
   ========================  ======  =========  ==========  ===========  ========  ========

The second reset is counted in negative clock edges from the end of the first
one. The build sizes and shapes of the two sorter tests at other sizes are
given below.

.. table:: Sorter tests at other build sizes

   ========================  ========  ========  ===========  ===================================================
   Make target               CORE_ETA  CORE_PHI  NUM_OBJECTS  Shapes (batch x batches to outputs)
   ========================  ========  ========  ===========  ===================================================
   ``unit-sorter_e12p20``    12        20        12           5x3 to 12 and 20x3 to 12 (build), 5x3 to 16,
                                                              20x3 to 8, 3x3 to 8, 12x3 to 16, 7x3 to 12,
                                                              28x3 to 16
   ``unit-sorter_e8p24``     8         24        16           6x2 to 16 and 24x2 to 16 (build), 6x2 to 8,
                                                              24x2 to 12, 3x2 to 12, 12x2 to 8, 7x2 to 16,
                                                              28x2 to 12
   ========================  ========  ========  ===========  ===================================================

The e/gamma, jet and energy-sum tests and the sorter tests at other sizes passed
with ``SEED=1``, with the figures below. The two tau tests at these sizes are
not in the table. Each model was built alone by
``make build/unit/<test>/Vtb MODEL_JOBS=1`` at low priority on the shared
machine beside layouts, with no compiler cache, and the run time is that of
``make unit-<test>``. The edge counts are the objects checked in the first row,
last row, first column and last column of the core.

.. table:: Results of the tests at other build sizes (SEED=1)

   ========================  =========  =======  ======  ====================================================
   Make target               Build (s)  Run (s)  Result  Checked
   ========================  =========  =======  ======  ====================================================
   ``unit-egamma_e8p12``     141        0.5      pass    443 crossings, 683 objects, edge counts 58, 67, 45, 44
   ``unit-egamma_e12p8``     109        0.4      pass    443 crossings, 679 objects, edge counts 54, 41, 82, 59
   ``unit-jet_e8p12``        47         1.5      pass    451 crossings, 901 batches, edge counts 57, 65, 39, 47
   ``unit-jet_e12p8``        41         1.0      pass    451 crossings, 1,351 batches, edge counts 61, 58, 89,
                                                         97
   ``unit-esums_e8p12``      43         1.3      pass    1,399 sums, each clamp of Ex and Ey without a
                                                         saturated tower at least 25 times
   ``unit-esums_e12p8``      46         1.2      pass    1,398 sums, each clamp of Ex and Ey without a
                                                         saturated tower at least 23 times
   ``unit-sorter_e12p20``    108        2.4      pass    At least 298 lists of each of the eight shapes
   ``unit-sorter_e8p24``     90         1.5      pass    At least 299 lists of each of the eight shapes
   ========================  =========  =======  ======  ====================================================

The eight models take 625 s of one core to build, so they add about five
minutes to the model builds of ``make test`` on two cores. That figure is
estimated from the builds above, because ``.ci/run`` was not timed with them.
The changed e/gamma and jet testbenches were also run at the default and small
builds (``unit-egamma``, ``unit-egamma_small``, ``unit-jet`` and
``unit-jet_small``), and all four passed with edge counts of 11 or more.

9. Tau Finder Scenarios
=======================

The tau tests hold directed tower arrays in the PHY model, as the corner
scenario does, and every array stands alone on an otherwise empty tower array.
The testbench writes one line per array to ``cases.log`` with the crossings
that surely carry it, its towers, a rule and, for the isolation rules, the
TAU_ISO_FRACTION in force. The reference model fails the run unless every one
of these crossings was compared, carries exactly the towers of the case and
gives objects that meet the rule. The frames and events of the run are compared
field by field as in every test, so the design must report what the model finds
for each case. For the isolation rules the check sums the cluster and the ring
of the tau itself from the model's calibrated towers and requires the stated
margin, so it also tests the model. Positions are given in core rows and
columns from the first core tower, negative or beyond the core for halo towers,
and fit the 4 x 8 core of the small build. The default build runs the same
positions.

The rules of the tau cases are listed below.

.. table:: Rules of the tau cases

   ================  ==================================================================
   Rule              Model objects required in every crossing of the case
   ================  ==================================================================
   ``one_tau``       Exactly one tau
   ``no_tau``        No tau
   ``sat_tau``       A tau of E_T 0xFFFF with its sat bit
   ``sat_tau_only``  Exactly one tau, of E_T 0xFFFF with its sat bit, no saturated jet
                     or cluster and no sum flag
   ``iso_equal``     Exactly one tau, whose 128 * ring equals TAU_ISO_FRACTION *
                     cluster, with iso 1
   ``iso_above``     Exactly one tau, whose 128 * ring exceeds TAU_ISO_FRACTION *
                     cluster by 1 to 128, with iso 0
   ``tower_shared``  Exactly one tau and one cluster, on the same tower
   ``tile_shared``   Exactly one tau and one cluster, on different towers of one
                     2x2 tile
   ``tau_full``      More tau candidates than N, and N taus reported
   ``every_tile``    One tau candidate in every 2x2 tile, and min(N, NUM_EG_TILES)
                     taus reported
   ================  ==================================================================

The case runs write EG_HAD_FRACTION 255, JET_SEED_THRESHOLD 0x7FFF,
TAU_ISO_FRACTION 40, L1_LATENCY 16 and windows of PRE 1 and POST 1 in IDLE, then
start a run with accepts at one in 12 crossings and a sink ready in 60 % of the
cycles. The jet threshold keeps jets out, so that a saturated halo tower can
leave the tau as the only saturated object. The tests are listed below.

.. table:: Tau finder tests

   ============================  =======  ===================================================
   Make target                   Build    Cases (core row, column: EM/hadronic) and rule
   ============================  =======  ===================================================
   ``top-tau_plateau_small``     small    Equal totals of 150 in a 2x2 block across two tiles,
                                          of 300 in a 3x3 block with a different split in
                                          each column, and of 60 over the whole 4 x 8 core,
                                          each ``one_tau``
   ``top-tau_halo_small``        small    A halo total of 900 beside a core total of 899
                                          above, below, left, right and diagonally, and a
                                          hadronic halo tower of 900 beside an EM core tower
                                          of 850, each ``no_tau``. Equal totals of 300 across
                                          the top edge (``no_tau``) and the bottom edge
                                          (``one_tau``)
   ``top-tau_sat_small``         small    Saturated EM seed (1, 2: 1023/10), hadronic 1023
                                          next to the seed (1, 5), both layers saturated
                                          (1, 1), each ``sat_tau``, and a seed of 600/600 at
                                          (0, 6) beside a halo tower of 0/1023
                                          (``sat_tau_only``). Each case is held for 26
                                          crossings with one accept whose crossing t carries
                                          it
   ``top-tau_iso_small``         small    Seed 400 at (1, 2), cluster 560, ring of 175 in the
                                          core (``iso_equal``) and of 176 (``iso_above``), and
                                          the same at (0, 5) with the ring in the halo. Each
                                          case is held for 24 crossings with one accept whose
                                          crossing t carries it, and random accepts pause
   ``top-tau_eg_tile_small``     small    One EM tower of 300 (``tower_shared``), and EM 300 at
                                          (2, 4) with a total of 350 at (3, 5), and EM 300 at
                                          (1, 0) with a hadronic 320 at (0, 1)
                                          (``tile_shared``)
   ``top-tau_cases``             default  The cases of the five tests above in one run
   ``top-tau_full``              default  Four arrays with a random seed total of 20 to 60 on
                                          every even core position and random totals of 0 to
                                          19 elsewhere, so all 128 tiles hold a seed
                                          (``tau_full``)
   ``top-tau_full_small``        small    The same on the 8 tiles of the small build
                                          (``every_tile``)
   ``top-tau_thresholds_small``  small    Five runs. TAU_SEED_THRESHOLD 0 with totals of 1 in
                                          either layer (``one_tau``). 2047 with totals of 2046
                                          and 2000 (``no_tau``). 2046 with a total of 2046
                                          (``sat_tau``) and 2045 (``no_tau``).
                                          TAU_ISO_FRACTION 0 with an empty ring
                                          (``iso_equal``) and a ring of 1 (``iso_above``).
                                          TAU_ISO_FRACTION 255 and TAU_SEED_THRESHOLD 100 with
                                          a cluster of 128 and a ring of 255 from three towers
                                          of 85 (``iso_equal``) and of 256 (``iso_above``)
   ``top-tau_registers_small``   small    Register rules below, with cases at threshold 300
                                          and fraction 64 in RUNNING and again in IDLE
   ``top-tau_burst``             default  Readout burst pattern below
   ============================  =======  ===================================================

In each case the seed of the tau is the tower the rule expects, because every
other tower of its 3x3 is smaller or has an equal total and a larger raster
index, and every ring tower of the isolation cases lies next to a larger tower
of the 3x3 or below the seed threshold, so none of them is a seed. The check
prints one ``case`` line per case with the clusters, jets and taus of its first
crossing.

While a sat case is held, the testbench watches the readout port on its own.
Every event whose window reads a crossing of a sat case must have bit 6 of
record word 19 set in that record, and the tau words of its crossing t must
hold a valid tau of E_T 0xFFFF with its sat bit. For ``sat_tau_only`` word 19 of
crossing t must be exactly bit 6. A sat case that no event reads out fails the
test.

Each accept that a tau test places on a case of its own (the sat and isolation
cases) raises ``tau_records_min`` in ``meta.txt``, and ``top-tau_burst`` sets it
to 1. The reference model fails the run unless at least that many compared
records of crossing t hold a tau in the model, so the tau words of the readout
cannot pass by being compared only where they are empty. The model also fails a
tau test other than ``top-tau_burst`` that writes no ``cases`` line.

``top-tau_registers_small`` reads the reset values of TAU_SEED_THRESHOLD (8)
and TAU_ISO_FRACTION (32) and writes both in IDLE with every strobe pattern that
changes one byte or none, reading each back, and the unlisted words 0x011C8 and
0x011FC of the tau range must return PSLVERR. The values are then 300 and 64. In
STARTING, RUNNING and STOPPING, writes of 5, 2047, 0 (one byte) and 7 to the
threshold and of 1, 0, 255 (one byte) and 9 to the fraction must return PSLVERR
and read back unchanged. Four cases in RUNNING and the same four in IDLE after
the next physics copy show that the active values did not change either. A
total of 350 must seed and one of 280 must not, and with a cluster of 600 a
ring of 300 must be isolated and one of 301 not. Each refused value would fail
at least one of them.

``top-tau_burst`` drives the burst pattern of finding T1 (Dubreka-CJT Design
Review, section 1) at the default build. After the start of a run, accepts
arrive in eight consecutive crossings starting at crossings 128k for k = 0 to 7,
and none after them until crossing 2,560, with L1_LATENCY 16, windows of PRE 1
and POST 1 (70 words per event) and the sink ready in a random half of the
cycles. The testbench requires 64 events for the 64 accepts, ``busy_o`` low
throughout and RO_LOST 0, reads RO_STATUS throughout against its occupancy count
as the soaks do (section 7), and reports the peak occupancy and the longest time
from the first accept of a burst to the last word of its eighth event. The
reference model compares every event and record.

The tau tests were run with ``SEED=1`` on the design and reference model of
commit 899e87b, with the results below.

.. table:: Results of the tau finder tests (SEED=1)

   ============================  ======  =====================================================
   Make target                   Result  Finding
   ============================  ======  =====================================================
   ``top-tau_plateau_small``     pass    Every case met
   ``top-tau_halo_small``        pass    Every case met
   ``top-tau_sat_small``         pass    Every case met, each sat case read out in crossing t
   ``top-tau_iso_small``         pass    Every case met
   ``top-tau_eg_tile_small``     pass    Every case met
   ``top-tau_full_small``        pass    Every case met
   ``top-tau_thresholds_small``  pass    Every case met
   ``top-tau_registers_small``   pass    Every refused write returned PSLVERR, every case met
   ``top-tau_cases``             pass    Every case met, latency 32 cycles
   ``top-tau_full``              pass    Every case met, 128 candidates in each array
   ``top-tau_burst``             pass    64 accepts and 64 events (192 records compared),
                                         ``busy_o`` never asserted, RO_LOST 0, peak occupancy
                                         8 slots (testbench count and 469 RO_STATUS reads),
                                         sink ready in 50.4 % of the cycles. A burst took
                                         1,028 to 1,162 cycles from its first accept to the
                                         last word of its eighth event, against 1,152 cycles
                                         between bursts, so the third burst still held one
                                         event for 10 cycles after the fourth began
   ============================  ======  =====================================================

The eight small-build tests also pass at ``SEED=2`` and ``SEED=3``, and the
three default-build tests at ``SEED=2``, where the longest burst took 1,161
cycles. The eight small-build tests take under a second of simulation each, and
the three default-build tests 10 s (``top-tau_full``), 12 s (``top-tau_cases``)
and 33 s (``top-tau_burst``) with their model checks.

With the accepts of the isolation cases and the count of records with a tau in
the readout check, the eight small-build tests passed at ``SEED=1``, and
``top-tau_registers_small``, ``top-tau_iso_small`` and ``top-tau_sat_small``
also at ``SEED=2`` and ``SEED=3``. The three default-build tests were not run
with these checks.

10. Results
===========

The figures below were measured in one run of ``.ci/run`` on a clean clone of
commit 5bb083a with ``SEED=1`` on six cores (``JOBS=6``), with the make target
named in the first column. The run passed in 40.7 minutes.

.. table:: Measured results

   ===================  ==================================================================
   Target               Result
   ===================  ==================================================================
   make lint            pass
   make elab            pass
   make test            109 passed, 0 failed, no known failure
   make coverage        95.8 % of RTL lines, 97.3 % of branches, 80 of 80 cover points hit
   make formal          all 15 proofs and covers passed
   make mutants         38 drawn rows: 25 killed, 11 proved equivalent, rows 10 and 84 waived
   ===================  ==================================================================

The results of the crossing timing tests are given in section 6, and the runs
of ``top-relock_lower`` at other seeds in the Dubreka-CJT Top-Level Testbench,
section 6.

11. Open Items
==============

The line coverage of ``dbk_esums`` was 76.9 % in the two-core ``.ci/run`` of
commit 2d65313 (``make coverage``), because the carry-save function
of ``dbk_esums_csa`` and the function that builds the field table of the
energy-sum register block are evaluated at elaboration only, and Verilator
counts their lines as never reached.
