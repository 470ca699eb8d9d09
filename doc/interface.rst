..
   ==========================================================================
   interface.rst : ports, frames, timing and registers of dbk_top
   ==========================================================================

###########################
Dubreka-CJT Interface
###########################

1. Overview
===========

``dbk_top`` is a Level-1 calorimeter trigger processor for one region of
24 eta rows by 40 phi columns, of which rows 4 to 19 and columns 4 to 35 form
the core. Every crossing of nine core cycles it takes one frame per input lane,
finds electron/photon clusters, isolated tau candidates and pile-up-subtracted
jets in the core, sorts the leading objects, computes energy sums and sends
them on four output lanes at a fixed latency. A latency buffer and a
derandomizer read out accepted crossings on an AXI4-Stream port.
Configuration uses an APB4 port in its own clock domain.

Sizes below are given for the default build. Other builds set them with the
defines ``DBK_CORE_ETA`` (4 to 16, multiple of 4), ``DBK_CORE_PHI`` (4 to 32,
multiple of 4), ``DBK_JET_WINDOW`` (7 or 9) and ``DBK_NUM_OBJECTS`` (8 to 16).
Every figure that depends on them is written with the names of the table below,
which are the ones used in ``dbk_pkg``.

.. table:: Derived sizes

   =================  ===============================  =======
   Name               Value                            Default
   =================  ===============================  =======
   ETA                CORE_ETA + 8                     24
   PHI                CORE_PHI + 8                     40
   NUM_TOWERS         ETA * PHI                        960
   NUM_LANES          ceil(NUM_TOWERS / 27)            36
   NUM_JET_TILES      (CORE_ETA / 4) * (CORE_PHI / 4)  32
   NUM_EG_TILES       (CORE_ETA / 2) * (CORE_PHI / 2)  128
   W                  JET_WINDOW                       9
   N                  NUM_OBJECTS                      16
   =================  ===============================  =======

2. Ports
========

2.1 Port list
-------------

Every port below belongs to the core clock domain except the APB4 group, which
belongs to ``pclk_i``.

.. table:: Ports of dbk_top

   ==================  =====  ========================  ==============================================
   Port                Dir    Width                     Function
   ==================  =====  ========================  ==============================================
   clk_i               in     1                         Core clock, 360 MHz
   rst_ni              in     1                         Core reset, active low, asynchronous
   link_valid_i        in     NUM_LANES                 Word valid per input lane
   link_data_i         in     NUM_LANES x 64            Input word per lane (lane l in [64l+63:64l])
   bc_strobe_i         in     1                         Crossing strobe, one cycle every nine
   orbit_i             in     1                         Orbit marker
   l1a_i               in     1                         Level-1 accept
   ecr_i               in     1                         Event-counter reset
   out_valid_o         out    1                         Output lane words valid
   out_first_o         out    1                         Word 0 of an output frame
   out_data_o          out    4 x 64                    Output lane words (lane k in [64k+63:64k])
   ro_tdata_o          out    64                        Readout AXI4-Stream data
   ro_tvalid_o         out    1                         Readout AXI4-Stream valid
   ro_tlast_o          out    1                         Last word of an event
   ro_tready_i         in     1                         Readout AXI4-Stream ready
   busy_o              out    1                         Fewer than four derandomizer slots free
   pclk_i              in     1                         APB clock, asynchronous to clk_i
   presetn_i           in     1                         APB reset, active low, asynchronous
   psel_i              in     1                         APB4 select
   penable_i           in     1                         APB4 enable
   pwrite_i            in     1                         APB4 write
   paddr_i             in     20                        APB4 byte address
   pwdata_i            in     32                        APB4 write data
   pstrb_i             in     4                         APB4 write strobes
   pprot_i             in     3                         APB4 protection, ignored
   prdata_o            out    32                        APB4 read data
   pready_o            out    1                         APB4 ready
   pslverr_o           out    1                         APB4 error
   ==================  =====  ========================  ==============================================

2.2 Clocks and resets
---------------------

``pclk_i`` may run at any frequency up to that of ``clk_i`` with no phase
relation. Both resets are asserted asynchronously and released synchronously
inside the block.

A core reset returns every core register, including all configuration, to its
reset value. While the core is in reset the trigger path, the output lanes and
the readout port are idle (``out_valid_o``, ``ro_tvalid_o`` and ``busy_o`` are
low), and every APB access completes with PSLVERR after at most eight wait
states and has no effect. The wait lets an access that starts just as the core
leaves reset be served normally.

An APB reset leaves the trigger path, the configuration and the readout running.
An APB access that is in flight when either reset asserts is abandoned. A write
that had already been issued to the core before the reset asserted completes
in the core and takes effect, and its response is discarded. A write that had
not been issued has no effect. The first access after either reset ends is
served normally and never receives the response of an abandoned access. After
either reset the bridge waits four cycles of each clock before it passes an
access to the core.

3. Timing Port and Crossings
============================

3.1 Crossing phase
------------------

``bc_strobe_i`` is asserted for one cycle at the start of every crossing. The
block keeps a crossing phase from 0 to 8 that runs as a flywheel. The first
strobe after a core reset sets phase 0 to the strobe cycle and starts the
crossing sequence. After that, a strobe at any phase other than 0 is counted in
STROBE_ERRORS and ignored. The phase moves only when strobes arrive at one new
phase on STROBE_CONFIRM consecutive crossings, and then takes that phase from
the last of them. The strobes that confirm a move are also counted in
STROBE_ERRORS. A missing strobe changes nothing.

Every crossing slot of nine cycles starting at phase 0 is one crossing, and the
trigger path processes every crossing whether a run is in progress or not.
A phase move ends the crossing in progress at the new phase 0, so that crossing
is shorter than nine cycles. It is counted in the BCN, the orbit and the
sequence number like any other crossing, and its accept input is sampled, but
it gives no output frame and writes no latency-buffer row. The records of its
sequence number are undefined until that row is written again, and so are the
data BCN, data orbit and sequence number in the header of an event that has it
as crossing t (section 9.1).

``orbit_i``, ``l1a_i`` and ``ecr_i`` are sampled only in the cycle of phase 0
and belong to that crossing. They are ignored in any other cycle.

3.2 Counters and tags
---------------------

The local crossing number (BCN) counts crossings from 0 and wraps from
ORBIT_LENGTH - 1 to 0. Section 11.8 gives the wrap after a write of
ORBIT_LENGTH. The wrap is an orbit boundary. The orbit counter is 0 after a
core reset and increments on every orbit boundary, those set by a marker below
included.

The first orbit marker after a core reset sets the BCN of its crossing to 0 at
once and counts as an orbit boundary. After that, a marker in a crossing whose
BCN is 0 is expected. A marker in any other crossing is counted in
ORBIT_ERRORS and changes nothing else, unless markers arrive at the same new
position, each ORBIT_LENGTH crossings after the previous one, on
STROBE_CONFIRM consecutive orbits. The last of them then sets the BCN of its
crossing to 0 and counts as an orbit boundary. The markers that confirm a move
are also counted in ORBIT_ERRORS. An unconfirmed marker never changes the BCN,
the orbit counter or the run state.

Each crossing is labelled with the crossing number and orbit of its data, as
follows.

* data BCN = (BCN - BCN_OFFSET) mod ORBIT_LENGTH
* data orbit = orbit counter, minus 1 when BCN < BCN_OFFSET

Both labels appear in the output frames, the readout records and the event
headers. A 9-bit sequence number counts every crossing from 0 after a core
reset, wraps at 512, ignores orbit boundaries and addresses the latency buffer.

The event counter is cleared by a core reset and by ``ecr_i``. Every accept
taken during a run (section 9.1) is numbered with the counter value and then
increments it. An event-counter reset in the same crossing as an accept clears
the counter first, so that accept is event 0.

4. Input Link Frames
====================

4.1 Frame layout
----------------

Each lane carries one frame of nine 64-bit words per crossing, word 0 first.
Only cycles with ``link_valid_i`` set carry a word. Bits [59:0] of word w carry
three towers, slot s in bits [20s+19:20s], with the EM energy in the low ten
bits and the hadronic energy in the high ten bits of the slot. Bits [63:60]
carry the overhead nibble given below.

.. table:: Overhead nibbles

   ====  ======================
   Word  Bits [63:60]
   ====  ======================
   0     marker [11:8]
   1     marker [7:4]
   2     marker [3:0]
   3     crossing number [7:4]
   4     crossing number [3:0]
   5     CRC [15:12]
   6     CRC [11:8]
   7     CRC [7:4]
   8     CRC [3:0]
   ====  ======================

The marker is 0xA5C. The crossing number is the low eight bits of the data BCN
of the crossing. The CRC is CRC-16/CCITT (polynomial 0x1021, initial value
0xFFFF, no reflection, no final XOR) over 560 bits, taken MSB first from all 64
bits of words 0 to 4 and then from bits [59:0] of words 5 to 8.

A raw layer value of 1023 marks a saturated front end.

4.2 Tower map
-------------

Lane l, word w, slot s carries tower t = 27l + 3w + s with eta = t mod ETA and
phi = t div ETA. Slots with t >= NUM_TOWERS are ignored. The raster index of a
tower is eta * PHI + phi.

4.3 Frame timing
----------------

The frame of crossing n may arrive with a skew of 0 to 16 cycles. A lane with
skew d presents word 0 of the frame for the crossing slot that starts with
strobe cycle c in cycle c + d. Skews may differ between lanes by up to 16
cycles.

5. Link Receive and Alignment
=============================

5.1 Framing and lock
--------------------

Each lane receiver has the states HUNT, VERIFY and LOCKED, and frames only
valid words. Cycles without a valid word are skipped and do not count as words.

In HUNT the receiver compares the overhead nibbles of the last three valid words
with the marker. On a match, the word just taken is word 2 of a candidate frame
and the receiver collects six more words. A candidate with a correct CRC is a
good frame. The receiver then moves to VERIFY with one good frame counted, or
straight to LOCKED when LOCK_GOOD is 1. A candidate with a wrong CRC returns it
to HUNT with its nibble history cleared. No new marker is searched for while a
candidate is collected. The nibble history always holds the last three valid
words, whatever the state in which they were taken, and is cleared only after a
candidate with a wrong CRC.

In VERIFY and LOCKED the receiver takes every nine valid words as one frame.
A frame is bad when its marker nibbles differ from the marker (marker error) or
its CRC is wrong (CRC error). In VERIFY a good frame adds to the count, and the
good frame that brings the count to LOCK_GOOD or above moves the receiver to
LOCKED. When a copy (section 11.2) lowers LOCK_GOOD to or below the count of a
verifying lane, its next good frame locks it. A bad frame in VERIFY returns it
to HUNT. In LOCKED, LOCK_BAD consecutive bad frames return it to HUNT. So do
BCN_ERR_LIMIT consecutive crossing-number errors (section 5.3). Such a drop
takes effect from the word presented in cycle c + ALIGN_LATENCY - 2, where c is
the phase-0 cycle of the crossing whose read found the error, and the word of
cycle c + ALIGN_LATENCY - 3 is still framed in LOCKED.

5.2 Frame slots
---------------

Each lane keeps four frame slots. Every frame completed in LOCKED, including
the one that completes the lock count, is written to the next slot in turn,
with its received crossing-number field as the tag and its marker and CRC
result. With LOCK_GOOD = 1 the HUNT candidate that locks is kept. One slot
always receives the frame in progress, so at most the three most recently
completed frames are held, and a kept frame empties the slot of the frame kept
three frames earlier. Frames completed in HUNT or VERIFY are not kept. Leaving
LOCKED empties all four slots.

5.3 Alignment
-------------

All lanes are read out together. Word 0 of crossing n leaves the aligner
ALIGN_LATENCY cycles after the phase-0 cycle of crossing n, and word w leaves
w cycles later. The cycle in which word 8 leaves the aligner is T0 of that
crossing, the reference for the latency of section 7.3. ALIGN_LATENCY must lie
in 28 to 34, which covers skews of 0 to 16 cycles.

A copy (section 11.2) that raises ALIGN_LATENCY reads every crossing once. A
copy that lowers it can leave one crossing in flight at the copy without an
output frame, because the next read starts less than nine cycles after the one
in progress or the tap has already passed a crossing not yet read. The records
of that crossing's sequence number are then undefined until that row is written
again, as after a phase move (section 3.1).

The read of crossing n, whose phase-0 cycle is c, sees every word presented at
the inputs up to and including cycle c + ALIGN_LATENCY - 4. A frame is being
received at the read when its word 4, but not its word 8, has been presented by
then. When the word presented in cycle c + ALIGN_LATENCY - 3 completes a frame
in LOCKED, the read already excludes the slot that this frame will empty.

The expected crossing number of crossing n is the low eight bits of its data
BCN (in playback, section 10.3 gives another source). Each lane delivers the
oldest slot whose tag equals it, and that slot is emptied. The lane then has
exactly one status for the crossing, taken in this order:

.. table:: Lane status of a crossing

   ======  =================  ===========================================================
   Order   Status             Condition
   ======  =================  ===========================================================
   1       disabled           LANE_ENABLE bit of the lane is 0
   2       unlocked           receiver is not in LOCKED at the read
   3       alignment error    no slot holds the expected tag, and the frame being received
                              carries it
   4       crossing-number    no slot holds the expected tag, and no frame being received
                              carries it
   5       marker error       the delivered slot has a marker error
   6       CRC error          the delivered slot has a CRC error
   7       good               none of the above
   ======  =================  ===========================================================

A disabled lane still delivers and empties a matching slot. A crossing-number
status adds to the run of consecutive crossing-number errors of the lane. Any
other status of a locked lane ends that run, and the run is cleared whenever
the lane is not in LOCKED. Each status from 2 to 6 increments its own 16-bit
saturating counter of the lane (section 11.3). A lane whose status is not good
has failed for the crossing. Its towers read as zero and invalid, and its bit
is set in the failed-lane mask of the crossing.

6. Algorithms
=============

6.1 Calibration
---------------

Each tower has one calibration word per layer (section 11.6). A layer value e is
calibrated by the first of the rules below that applies. Steps 3 to 5 apply in
order to a layer that is neither masked nor raw 1023.

1. A masked layer gives 0.
2. A raw value of 1023 gives 1023.
3. e = max(raw - PEDESTAL, 0).
4. e = (e * GAIN + 32) >> 6, then clamped to 1023.
5. e = 0 when e < NOISE_THRESHOLD.

A calibrated value of 1023 is saturated. The tower total is EM + hadronic
(11 bits) and is saturated when either layer is. A tower is invalid when its
lane failed or both its layers are masked. Towers of a failed lane are zero in
both layers. Positions outside the 24 x 40 array read as zero, invalid towers.

6.2 Local maximum ordering
--------------------------

Both finders compare candidates by a key of {value, raster index}. A beats B
when value(A) > value(B), or when the values are equal and A has the smaller
raster index. A position is a local maximum of a window when it beats every
other position of the window. Positions outside the array take part with value
0 and the raster index they would have (eta * PHI + phi, with eta or phi
outside the array), so that the ordering stays total.

6.3 Electron/photon finder
--------------------------

A core tower is an e/gamma seed when its EM value is at least
EG_SEED_THRESHOLD and greater than 0, and it beats every other tower of its
3x3 EM neighbourhood. For a seed:

* cluster = the largest of the four 2x2 EM sums that contain the seed
* had = the 3x3 hadronic sum around the seed
* ring = the 5x5 total sum minus the 3x3 total sum around the seed
* the seed is rejected when 128 * had > EG_HAD_FRACTION * cluster
* iso = 1 when 128 * ring <= EG_ISO_FRACTION * cluster
* sat = 1 when any EM value of the 3x3 neighbourhood is 1023

A kept seed is the candidate of its 2x2 tile, with E_T = cluster, or 0xFFFF when
sat is set. Each 2x2 tile holds at most one seed.

6.4 Tau finder
--------------

The tau finder applies the rules of section 6.3 to the tower total T instead
of the EM value, without a hadronic test. A core tower is a tau seed when T is
at least TAU_SEED_THRESHOLD and greater than 0, and it beats every other tower
of its 3x3 neighbourhood of totals under the ordering of section 6.2. For a
seed:

* cluster = the largest of the four 2x2 sums of totals that contain the seed
  (at most 8184)
* ring = the 5x5 total sum minus the 3x3 total sum around the seed
* iso = 1 when 128 * ring <= TAU_ISO_FRACTION * cluster
* sat = 1 when any tower of the 3x3 neighbourhood has a saturated layer
  (section 6.1), not when a total reaches 1023 from unsaturated layers

Every seed is the candidate of its 2x2 tile, with E_T = cluster, or 0xFFFF when
sat is set. Each 2x2 tile holds at most one seed. As for the electron/photon
finder, towers outside the core take part in the comparisons and sums but are
never seeds, so a maximum just outside the core yields no tau here.

6.5 Jet finder
--------------

S3(p) is the 3x3 total sum around position p. A core position is a jet seed
when S3 is at least JET_SEED_THRESHOLD and greater than 0, and it beats every
other position of its W x W neighbourhood under the ordering of section 6.2
applied to S3. S3 of positions near the array edge uses zero towers outside
the array, so a seed at the core edge can differ from the decision of the
neighbouring chip.

For a seed at row r, the jet sum J is the W x W total sum around it and
sat = 1 when any tower of that window has a saturated layer. The pile-up term
is PU = (W * (rho[r-h] + ... + rho[r+h]) + 128) >> 8 with h = (W - 1) / 2 and
rho of rows outside the array 0. The subtracted energy is
E = max(J - PU, 0). The candidate of its 4x4 tile has E_T = 0xFFFF when sat is
set, min(E, 0xFFFF) otherwise, with sat also set when E > 0xFFFF. Each 4x4 tile
holds at most one seed.

6.6 Pile-up density
-------------------

For each row r of the array, s is the sum of the totals of its valid towers
(all PHI columns) whose total is below PU_THRESHOLD, and n is their number.
rho[r] = (s * RECIP[n]) >> 8 with RECIP[n] = round(2^16 / n) and RECIP[0] = 0
(RECIP[1] = 65536, 17 bits). rho has eight fraction bits.

6.7 Sorting
-----------

Jets, clusters and taus are each sorted by E_T (after the substitution of
0xFFFF) descending and, on equal E_T, by the smaller tile index. The tile index
of a jet is (eta div 4) * (CORE_PHI / 4) + (phi div 4) and that of a cluster
or a tau is (eta div 2) * (CORE_PHI / 2) + (phi div 2), in core coordinates.
The first N are reported, and slots beyond the number of candidates are zero.

6.8 Energy sums
---------------

The sums cover the core towers and are defined below.

* ET = sum of tower totals
* Ex = (sum over core columns j of COS[j] * C[j]) >> 11, arithmetic shift,
  where C[j] is the sum of the totals of core column j
* Ey likewise with SIN[j]
* HT = sum of E of every jet candidate with E >= HT_THRESHOLD (E before the
  substitution of 0xFFFF). Empty tiles never count.

ET and HT are clamped to 0 to 0xFFFF and Ex and Ey to -32768 to 32767. The
flag of a sum is set when it was clamped or a saturated tower contributed
(for HT, a jet candidate with sat set contributed). Any saturated core tower
sets the ET, Ex and Ey flags, whatever COS or SIN its column has.

6.9 Objects
-----------

Every reported object is a 32-bit word with the fields below.

.. table:: Object word

   =======  =====  ===============================================
   Bits     Field  Meaning
   =======  =====  ===============================================
   [15:0]   et     E_T, 0xFFFF when saturated
   [20:16]  phi    core column of the seed, 0 to CORE_PHI - 1
   [24:21]  eta    core row of the seed, 0 to CORE_ETA - 1
   [25]     sat    saturation flag (sections 6.3 to 6.5)
   [26]     iso    isolated (clusters and taus, 0 for jets)
   [27]     valid  1 for every reported object
   [31:28]  -      0
   =======  =====  ===============================================

An empty slot is the all-zero word.

7. Output Lanes
===============

7.1 Frame layout
----------------

Each crossing produces one frame of nine 64-bit words on each of the four
output lanes. Words 1 to 7 of the four lanes hold 56 payload slots of 32 bits.
Slot p = 14k + 2(w - 1) + h is in word w of lane k, bits [31:0] for h = 0 and
[63:32] for h = 1. The words of lane k are given in the table below.

.. table:: Output frame words of lane k

   ====  ===========================================================================
   Word  Contents
   ====  ===========================================================================
   0     [63:52] marker 0x5CA, [51:50] k, [49:38] data BCN, [37:6] data orbit,
         [5] any lane failed, [4] any saturation flag, [3:0] 0
   1-7   payload slots
   8     [63:48] CRC-16 of words 0 to 7 of this lane, [47:0] 0
   ====  ===========================================================================

The CRC is the function of section 4.1 over all 512 bits of words 0 to 7, MSB
of word 0 first. Bit 4 of word 0 is the OR of the four sum flags and the sat
bits of all reported jets, clusters and taus. The payload slots hold the fields
below.

.. table:: Payload slots

   ======  ================================================
   Slot    Contents
   ======  ================================================
   0-15    jets 0 to 15 in sorted order
   16-31   clusters 0 to 15 in sorted order
   32      [15:0] ET, [31:16] HT
   33      [15:0] Ex, [31:16] Ey (two's complement)
   34      [0] ET flag, [1] HT flag, [2] Ex flag, [3] Ey flag
   35      failed-lane mask, lanes 0 to 31
   36      failed-lane mask, lanes 32 to 35 in [3:0]
   37-52   taus 0 to 15 in sorted order
   53-55   0
   ======  ================================================

Slots of objects beyond N, and mask bits of lanes beyond NUM_LANES, are 0.

7.2 Output timing
-----------------

``out_valid_o`` is high for the nine words of every crossing, and
``out_first_o`` marks word 0. Word 0 of all four lanes leaves in the same
cycle, and word w leaves w cycles later.

7.3 Latency
-----------

Word 0 of the output frame of a crossing leaves a fixed number of cycles after
T0 of that crossing (section 5.3). The number is the same for every crossing,
whatever the data, lane errors, accepts or register port traffic, and is at
most 45.

8. Readout Record
=================

Every crossing also produces a record of 28 64-bit words, written to the
latency buffer row given by its sequence number. Words 0 to 19 are the base
words and words 20 to 27 the tau words, with the contents given below.

.. table:: Record words

   =====  ========================================================================
   Word   Contents
   =====  ========================================================================
   0      [11:0] data BCN, [43:12] data orbit, [52:44] sequence number, [63:53] 0
   1      [35:0] failed-lane mask, [63:36] 0
   2      [15:0] ET, [31:16] HT, [47:32] Ex, [63:48] Ey
   3-10   jets, jet 2i in [31:0] and jet 2i+1 in [63:32] of word 3+i
   11-18  clusters, likewise from word 11
   19     [0] ET flag, [1] HT flag, [2] Ex flag, [3] Ey flag, [4] any jet sat,
          [5] any cluster sat, [6] any tau sat, [63:7] 0
   20-27  taus, tau 2i in [31:0] and tau 2i+1 in [63:32] of word 20+i
   =====  ========================================================================

9. Accept Readout
=================

9.1 Accepts and events
----------------------

An accept is taken only while the run state is RUNNING. An orbit boundary takes
effect in its own crossing, so an accept in the crossing that enters RUNNING is
taken and one in the crossing that leaves STOPPING is not. An accept in the
crossing of sequence number q triggers crossing t = q - L1_LATENCY and reads
out the window of crossings t - PRE to t + POST (sequence numbers mod 512),
where PRE and POST come from READOUT_WINDOW. Each taken accept occupies one of
16 derandomizer slots from the cycle it is taken until the last word of its
event is accepted on the readout port. ``busy_o`` is high while fewer than four
slots are free. A slot freed by the last word of an event taken in cycle x is
available to an accept whose phase-0 cycle is c when x <= c + 2. ``busy_o`` and
RO_STATUS show a freed slot from cycle x + 1, and a slot taken by an accept
whose phase-0 cycle is c from cycle c + 3. An accept that finds no free slot is
dropped and counted in RO_LOST. So is an accept whose phase-0 cycle comes less
than nine cycles after that of the last accept taken, which only a phase move
can cause (section 3.1). A dropped accept still consumes an event number, and
the header of the next event taken reports the number of accepts dropped
between the previous taken accept and its own.

After a core reset every latency-buffer row holds undefined data until it is
written again, so the records of an event whose window reaches back before the
first crossing after the reset are undefined.

L1_LATENCY must lie in 16 to 500. In that range, for every ALIGN_LATENCY,
PRE and POST, every row of a window has been written and not yet overwritten
when it is read.

9.2 Event format
----------------

Events leave in the order of their accepts. Each event is two header words
followed by the records of its window, oldest first, with ``ro_tlast_o`` on the
last word. The record of the triggered crossing t has all 28 words, and every
other crossing of the window sends its base words 0 to 19 only. An event
therefore has 2 + 20 * (PRE + POST + 1) + 8 words, 70 at three crossings. The
header words are given below.

.. table:: Event header words

   ====  =============================================================================
   Word  Contents
   ====  =============================================================================
   0     [31:0] event number, [43:32] data BCN of crossing t, [47:44] 0,
         [49:48] PRE, [51:50] POST, [63:52] accepts dropped since the previous
         event (saturating at 4095)
   1     [31:0] data orbit of crossing t, [40:32] sequence number t, [63:41] 0
   ====  =============================================================================

9.3 AXI4-Stream rules
---------------------

``ro_tvalid_o`` stays high until the word is taken with ``ro_tready_i``, and
``ro_tdata_o`` and ``ro_tlast_o`` do not change while a word waits. There is no
TKEEP, TSTRB, TID or TUSER.

While ``ro_tready_i`` is high, the words of an event leave in consecutive
cycles. An event whose accept was taken no later than the cycle in which the
first word of the event ahead of it leaves follows the last word of that event
in the next cycle.

10. Spy and Playback
====================

10.1 Input spy
--------------

The input spy records the aligned words of all lanes, in the nine cycles from
word 0 to word 8 of each crossing, in a ring of 16 crossings (144 rows). Row
9c + w holds word w of ring entry c, lane l in bits [64l+63:64l]. Arming the
spy (SPY_CONTROL) sets its write entry to 0 and starts the ring with the next
crossing. It keeps recording until a trigger, then records IN_POST more
crossings after the crossing of the trigger and stops. SPY_STATUS then gives
the entry that holds the oldest crossing. The trigger sources are a
SPY_CONTROL command and, as enabled in IN_SPY_CONFIG, an accept, a lane failure
or a data BCN equal to IN_SPY_CONFIG's crossing number. The first trigger of an
arming counts and later ones are ignored. A command or accept trigger counts for
the crossing being recorded when it arrives, or the next one, which for the
input spy is three to four crossings after the crossing of the accept's data,
so IN_POST must be at least 4 to keep the accepted crossing. A lane-failure or
BCN trigger counts for its own crossing.

Arming a spy sets its armed bit and clears its triggered bit in SPY_STATUS.
An accept triggers a spy only in RUNNING, where it does so whether or not it
finds a free derandomizer slot (section 9.1). An accept outside RUNNING
triggers neither spy.

The input spy records the words that the aligner delivers, also for a lane
that fails the crossing. For a lane whose frame of that crossing arrived with a
CRC or marker error, these are the words of that frame as they were received.
For a lane that is disabled or unlocked, or that holds no complete frame of the
expected crossing, the recorded words are undefined. The failed-lane mask is
not recorded.

10.2 Output spy
---------------

The output spy records the four output lanes (lane k in bits [64k+63:64k]) in a
ring of 32 crossings (288 rows), with the same rules and its own
OUT_SPY_CONFIG.

10.3 Playback
-------------

While PLAYBACK is enabled, the input spy rows drive all lane receivers in place
of ``link_data_i`` and ``link_valid_i``. Entry c is played in one crossing, word
w entering the receivers at phase (w + 2) mod 9, as from a lane with a skew of
two cycles. Entries 0 to 15 are played in turn from the crossing after
enabling, and the sequence loops until PLAYBACK is cleared. Clearing PLAYBACK
stops the played words at once, even within a frame. The frame checks stay
active. The expected crossing number of a crossing in playback is the
crossing-number field of the frame played on lane 0 in that crossing. It reaches
the receivers between cycles c + 1 and c + 8 of the crossing whose phase-0 cycle
is c. The crossing labels of section 3.2 are unchanged.

10.4 Access rules
-----------------

A spy window can be read and written over APB only while that spy is not armed
and, for the input spy, playback is off. A write to a spy window changes one
32-bit word of one row. Arming the input spy while playback is enabled, and
enabling playback while the input spy is armed, return PSLVERR.

11. Registers
=============

11.1 Access rules
-----------------

Addresses are byte addresses of 32-bit registers, and bits [1:0] of the address
are ignored. Writes honour PSTRB, bytes with a clear strobe keep their value,
and range checks apply to the resulting value. Unused bits read as 0 and are
ignored on write. Reads of a physics register return the written (shadow)
value. Reads of the write-only registers CONTROL and SPY_CONTROL return 0.
PRDATA is 0 on every write, whether or not it returns PSLVERR, and on every
read that returns PSLVERR.

PSLVERR is returned, and nothing is changed, for:

1. an address that is not listed below;
2. a write to a read-only register;
3. a write to a physics register (sections 11.4 to 11.6) while the run state
   is not IDLE;
4. a write to ORBIT_LENGTH or STROBE_CONFIRM while the run state is not IDLE;
5. a written value outside the range given for its field;
6. START while not IDLE, and STOP while not RUNNING;
7. the spy conflicts of section 10.4;
8. any access while the core is in reset.

11.2 Run states and the physics copy
------------------------------------

The run states are IDLE (0), STARTING (1), RUNNING (2) and STOPPING (3). START
moves IDLE to STARTING. The first orbit boundary in STARTING copies the physics
registers from their shadow to their active set, and the next one moves the
state to RUNNING. STOP moves RUNNING to STOPPING, and the next orbit boundary
moves it to IDLE. In IDLE every orbit boundary also copies the whole physics
set, so settings written in IDLE take effect from the next orbit boundary.
A STOP that reaches the run control in the same core cycle as an orbit boundary
acts before the boundary, so that boundary moves the state to IDLE and the
accept of its crossing is not taken. A START in the same cycle as a boundary
acts after it, so that boundary copies the physics set as every IDLE boundary
does, and STARTING copies again at its own first boundary.
A physics write that reaches its register in the same core cycle as a copy is
not part of that copy. Crossings in flight during a copy can see parts of both
sets, which happens only outside RUNNING. A lane receiver takes copied
LOCK_GOOD and LOCK_BAD values from one frame on. Every earlier frame is judged
with the old values and every later frame with the new ones, and that first
frame is one that ends between 100 cycles before the orbit boundary of the copy
and 33 cycles after it.

11.3 Control and status
-----------------------

The control and status registers are listed below.

.. table:: Control and status registers

   ========  ==============  ====  ========================================================  ==========
   Address   Name            Acc   Fields                                                    Reset
   ========  ==============  ====  ========================================================  ==========
   0x00000   ID              RO    [31:0] 0xDB4C0100                                         0xDB4C0100
   0x00004   CONTROL         WO    [0] START, [1] STOP, [2] CLEAR_COUNTERS (write 1)         0
   0x00008   STATUS          RO    [1:0] run state, [2] phase acquired, [3] orbit acquired,  0
                                   [4] busy
   0x0000C   ORBIT_LENGTH    RW    [11:0] crossings per orbit, 16 to 4095                    3564
   0x00010   STROBE_CONFIRM  RW    [3:0] confirmations, 1 to 15                              3
   0x00014   BCN             RO    [11:0] local crossing number                              0
   0x00018   ORBIT_COUNT     RO    [31:0] orbit counter                                      0
   0x0001C   EVENT_COUNT     RO    [31:0] event counter                                      0
   0x00020   STROBE_ERRORS   RO    [15:0] off-phase strobes, saturating                      0
   0x00024   ORBIT_ERRORS    RO    [15:0] unexpected orbit markers, saturating               0
   0x00100   RO_STATUS       RO    [4:0] free derandomizer slots, [5] busy                   16
   0x00104   RO_LOST         RO    [31:0] dropped accepts, saturating                        0
   0x00108   RO_EVENTS       RO    [31:0] events sent, saturating                            0
   0x00200   SPY_CONTROL     WO    [0] IN_ARM, [1] IN_TRIGGER, [2] OUT_ARM, [3] OUT_TRIGGER  0
   0x00204   PLAYBACK        RW    [0] enable                                                0
   0x00208   IN_SPY_CONFIG   RW    [0] on accept, [1] on lane failure, [2] on BCN,           0
                                   [7:4] IN_POST, [27:16] trigger BCN
   0x0020C   OUT_SPY_CONFIG  RW    [0] on accept, [1] on lane failure, [2] on BCN,           0
                                   [8:4] OUT_POST, [27:16] trigger BCN
   0x00210   SPY_STATUS      RO    [0] in armed, [1] in triggered, [3] playback on,          0
                                   [8] out armed, [9] out triggered,
                                   [19:16] in oldest entry, [28:24] out oldest entry
   ========  ==============  ====  ========================================================  ==========

CLEAR_COUNTERS clears STROBE_ERRORS, ORBIT_ERRORS, RO_LOST, RO_EVENTS and every
lane counter, and wins over a count in the same cycle. ORBIT_LENGTH and
STROBE_CONFIRM take effect at once.

Each lane has the status registers below.

.. table:: Lane registers, lane l at 0x00800 + 0x20 * l

   ======  =============  ====  ===========================================  =====
   Offset  Name           Acc   Fields                                       Reset
   ======  =============  ====  ===========================================  =====
   0x00    LANE_STATUS    RO    [1:0] state (0 HUNT, 1 VERIFY, 2 LOCKED)     0
   0x04    LANE_CRC       RO    [15:0] CRC errors                            0
   0x08    LANE_MARKER    RO    [15:0] marker errors                         0
   0x0C    LANE_BCN       RO    [15:0] crossing-number errors                0
   0x10    LANE_ALIGN     RO    [15:0] alignment errors                      0
   0x14    LANE_UNLOCKED  RO    [15:0] crossings failed while unlocked       0
   ======  =============  ====  ===========================================  =====

11.4 Physics scalars
--------------------

The physics scalars are listed below. They are double-buffered as described in
section 11.2.

.. table:: Physics scalar registers

   ========  ==================  =====================================================  ==========
   Address   Name                Fields and range                                       Reset
   ========  ==================  =====================================================  ==========
   0x01000   BCN_OFFSET          [11:0], 0 to 15                                        0
   0x01040   ALIGN_LATENCY       [5:0], 28 to 34                                        30
   0x01044   LANE_ENABLE0        [31:0] lanes 0 to 31                                   all 1
   0x01048   LANE_ENABLE1        [3:0] lanes 32 to 35                                   all 1
   0x0104C   LOCK_GOOD           [3:0], 1 to 15                                         3
   0x01050   LOCK_BAD            [3:0], 1 to 15                                         3
   0x01054   BCN_ERR_LIMIT       [3:0], 1 to 15                                         3
   0x01080   EG_SEED_THRESHOLD   [9:0]                                                  8
   0x01084   EG_HAD_FRACTION     [7:0]                                                  32
   0x01088   EG_ISO_FRACTION     [7:0]                                                  32
   0x010C0   JET_SEED_THRESHOLD  [14:0]                                                 16
   0x01100   PU_THRESHOLD        [10:0]                                                 8
   0x01140   HT_THRESHOLD        [17:0]                                                 30
   0x01180   L1_LATENCY          [8:0], 16 to 500                                       100
   0x01184   READOUT_WINDOW      [1:0] PRE, [3:2] POST, PRE + POST at most 2            0
   0x011C0   TAU_SEED_THRESHOLD  [10:0]                                                 8
   0x011C4   TAU_ISO_FRACTION    [7:0]                                                  32
   ========  ==================  =====================================================  ==========

In reduced builds LANE_ENABLE bits of lanes beyond NUM_LANES read as 0.

11.5 Trigonometric table
------------------------

COS[j] is at 0x04000 + 8j and SIN[j] at 0x04004 + 8j for core column
j = 0 to CORE_PHI - 1. Each is a signed 12-bit value in [11:0], reset 0, read
back sign-extended to 32 bits. These registers are physics registers.

11.6 Calibration table
----------------------

The calibration word of tower t and layer L (0 EM, 1 hadronic) is at
0x02000 + 8t + 4L for t = 0 to NUM_TOWERS - 1. These registers are physics
registers, and each holds the fields below.

.. table:: Calibration word

   =======  ===============  =====
   Bits     Field            Reset
   =======  ===============  =====
   [9:0]    PEDESTAL         0
   [17:10]  GAIN (6 frac)    64
   [27:18]  NOISE_THRESHOLD  0
   [28]     MASK             0
   =======  ===============  =====

11.7 Spy windows
----------------

Word k of input spy row r is at 0x40000 + 0x200r + 4k for r = 0 to 143 and
k = 0 to 2 * NUM_LANES - 1, and holds bits [32k+31:32k] of the row. Word k of
output spy row r is at 0x60000 + 0x20r + 4k for r = 0 to 287 and k = 0 to 7.
Spy windows are not physics registers.

11.8 Orbit-length changes
-------------------------

ORBIT_LENGTH acts from the next crossing. When the current BCN is already
ORBIT_LENGTH - 1 or more, the next crossing has BCN 0.
