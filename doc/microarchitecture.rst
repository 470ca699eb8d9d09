..
   ==========================================================================
   microarchitecture.rst : unit boundaries, internal buses and timing
   ==========================================================================

##################################
Dubreka-CJT Microarchitecture
##################################

1. Units
========

``dbk_top`` instantiates the units below, each in its own folder under
``rtl/`` with its own file list. Every unit runs on ``clk_i`` and the
synchronized core reset, except the APB half of ``dbk_ctrl``.

.. table:: Units

   ================  ===========================================================
   Unit              Function
   ================  ===========================================================
   dbk_ctrl          APB4 bridge, register bus master, timing, counters, run states
   dbk_link_rx       Lane receivers, frame slots, alignment, lane counters
   dbk_tower_cal     Calibration tables, assembly buffer, stream register
   dbk_tower_stream  Row-group stream of the calibrated array
   dbk_egamma        Electron/photon finder, 2x2 tile candidates
   dbk_jet           Jet finder, 4x4 tile candidates, pile-up subtraction
   dbk_pileup        Row densities and per-row subtraction terms
   dbk_sorter        Feed-forward partial sorting network (two instances)
   dbk_esums         ET, HT, Ex and Ey
   dbk_out_fmt       Output lane frames and the readout record
   dbk_readout       Latency buffer, derandomizer, AXI4-Stream serializer
   dbk_spy           Input and output spies, playback
   ================  ===========================================================

2. Register Bus
===============

``dbk_ctrl`` is the only master of the internal register bus. A request is a
one-cycle pulse of ``valid`` in ``reg_req_t``. The address, write flag, data and
strobes stay stable from that pulse until the response. Every unit decodes its
own address ranges and answers each request in its ranges exactly once, with a
one-cycle pulse of ``ready`` in ``reg_rsp_t``, no earlier than the cycle after
the request. ``error`` and ``rdata`` are valid with ``ready``. A unit drives an
all-zero response at every other time, and the top ORs the responses of all
units. ``dbk_ctrl`` rejects unmapped addresses, physics writes outside IDLE and
accesses during core reset itself and sends no request for them. Range checks
and read-only checks inside a range are made by the owning unit.

.. table:: Address ranges by unit

   ================  =========================================================
   Unit              Ranges
   ================  =========================================================
   dbk_ctrl          0x00000-0x000FF, 0x01000-0x0103F
   dbk_readout       0x00100-0x001FF, 0x01180-0x011BF
   dbk_spy           0x00200-0x002FF, 0x40000-0x5FFFF, 0x60000-0x63FFF
   dbk_link_rx       0x00800-0x00FFF, 0x01040-0x0107F
   dbk_egamma        0x01080-0x010BF
   dbk_jet           0x010C0-0x010FF
   dbk_pileup        0x01100-0x0113F
   dbk_esums         0x01140-0x0117F, 0x04000-0x040FF
   dbk_tower_cal     0x02000-0x03FFF
   ================  =========================================================

Physics registers keep a shadow and an active copy. The shadow is written by
the bus and read back. The active copy drives the logic and is loaded from the
shadow in the cycle of ``cfg_commit``, a one-cycle pulse from ``dbk_ctrl``.
``cnt_clear`` is a one-cycle pulse that clears every error counter.

3. Crossing Schedule
====================

``dbk_ctrl`` registers the timing port and drives ``xing_start`` for one cycle
at phase 0 of every crossing. ``xing_tag`` (data BCN, data orbit and sequence
number) of that crossing is registered and changes in the cycle after
``xing_start``, then holds until the cycle after the next one. ``dbk_ctrl`` also
drives ``phase`` (0 to 8).

``dbk_link_rx`` delivers the aligned words of a crossing on nine consecutive
cycles (``align_valid``, ``align_word`` 0 to 8, ``align_data``), with the
crossing's tag, and the failed-lane mask together with word 8 (``align_last``).
The cycle of ``align_last`` is T0.

``dbk_tower_cal`` calibrates each word as it arrives and loads the stream
register with the whole array and its tag and mask, pulsing ``tower_valid``.
The stream register stays stable for at least nine cycles.

``dbk_tower_stream`` then sends the row groups 0 to NUM_GROUPS - 1 and the
all-zero flush group on consecutive cycles (``rows_valid``, ``rows_group``,
``rows_first`` on group 0, ``rows_flush`` on the flush group), each group four
rows of PHI towers, element 0 being row 4g. Two idle cycles follow.

The finders consume the stream and emit one batch of candidates per core row
group, in group order, each with a valid pulse. A jet batch holds the
JET_BATCH tiles of one tile row and a cluster batch the EG_BATCH tiles of two
tile rows, element i being tile b * BATCH + i. An empty tile is the all-zero
object. ``dbk_sorter`` derives the tile index of a candidate from its batch and
position and pulses its valid with the sorted list. ``dbk_esums`` pulses its
valid with the four sums.

``dbk_out_fmt`` captures each result on its valid and starts the output frame
OUT_START_DELAY cycles after ``rows_first``, so every crossing leaves at the
same cycle whatever the data. It checks by assertion that every result of a
crossing arrived inside its window.

4. Latency Budget
=================

The budget below counts cycles after T0 at the default build. Each pipeline
stage holds one carry-propagate add of up to 32 bits, one multiplier, or two
compare-select levels.

.. table:: Latency budget

   ==============================================  ======  ========
   Stage                                           Budget  Measured
   ==============================================  ======  ========
   Calibration of word 8, stream register load     T0+4    T0+4
   Row groups and flush group sent                 T0+11   T0+11
   Electron/photon batches                         T0+18   T0+16
   Pile-up terms of the last rows                  T0+18   T0+17
   Jet batches with subtraction                    T0+20   T0+19
   Energy sums                                     -       T0+22
   Cluster sorter                                  T0+29   T0+22
   Jet sorter                                      T0+26   T0+25
   First output word                               T0+31   T0+28
   ==============================================  ======  ========

The measured column was read from the top-level simulation (make top-smoke).
``dbk_top`` sets OUT_START_DELAY to 23 cycles after ``rows_first``, the
smallest value that takes the jet list of a crossing inside the formatter's
window.

5. Output Formatter
===================

``dbk_out_fmt`` keeps the tag and failed-lane mask of each crossing from
``rows_first`` in a four-entry queue. A pulse delay line of START_DELAY - 2
cycles marks the load cycle L, in which the captured jet list, cluster list and
sums are assembled into the 20-word record register. The record register drives
``rec_o`` and is read by the word sequencer, which produces words 0 to 7 of all
four lanes in cycles L + 1 to L + 8 and the CRC word in L + 9. The CRC of each
lane is updated by one 64-bit parallel step per word. Each CRC bit is the XOR
of a constant set of data and state bits, and the package builds these tap
matrices from the polynomial at elaboration. The lane receivers use the same
function. The output words are registered once more, so word
0 leaves at L + 2.

The timing of one crossing relative to its ``rows_first`` cycle R is given in the
table below.

.. table:: Output formatter timing

   ==================================  ==========================================
   Event                               Cycle
   ==================================  ==========================================
   Tag and failed-lane mask sampled    R
   Each result valid, exactly once     R + START_DELAY - 11 to R + START_DELAY - 3
   Record load (L)                     R + START_DELAY - 2
   ``rec_valid_o``                     R + START_DELAY - 1
   Word 0 of the output frame          R + START_DELAY
   ==================================  ==========================================

The three results of a crossing must therefore arrive within one window of nine
cycles, and an early branch is delayed upstream. START_DELAY must be at least 3.
Concurrent assertions check the window of every result.

6. Accept Readout
=================

6.1 Structure
-------------

``dbk_readout`` contains the latency buffer (512 x 1280, single port), a copy
engine, the derandomizer (48 x 1280, single port, three rows per slot), a
16-entry descriptor queue, the serializer and its register block. Slots are
allocated and freed in accept order, so slot s is also entry s of the
descriptor queue.

6.2 Accept and copy
-------------------

An accept is taken in the cycle of ``acc_valid`` when a slot is free or is freed
by a last-word handshake in the same cycle. The copy engine then reads rows
q - L1_LATENCY - PRE to q - L1_LATENCY + POST, one per cycle from the next cycle.
A record write takes the latency-buffer port first and delays the remaining
reads by one cycle. Each row read is written into the derandomizer in the
following cycle, and that write takes the derandomizer port before the
serializer. Word 0 of the record of crossing t supplies the crossing number,
orbit and sequence number of the event header. The descriptor is queued with the
last copy write, at most six cycles after the accept, which is before the next
accept can arrive.

6.3 Serializer
--------------

The serializer starts an event when the queue holds a descriptor. It sends the
two header words, then reads each record of the window into a 20-word segment
buffer and sends it from a 64-bit output register. The next record is read in
the cycle in which the last word of the current segment is taken, so one idle
cycle separates segments and one separates events. The sustained rate with the
sink always ready is given below.

.. table:: Readout rate

   ==================================  ==========  ===================
   Case                                Cycles      Measured by
   ==================================  ==========  ===================
   62-word event, back to back         66          make unit-readout
   ==================================  ==========  ===================

7. Unit Boundaries
==================

Every signal that passes between units leaves a register, or enters one through
at most a few gates. A unit can then be synthesized, timed and laid out alone
with the port budgets of the constraint file, and no path between units holds
more logic than one unit would.

``make synth`` checks the rule on the default build after timing it as one
design. For every data output of a unit that has a load in another unit or in
the glue logic of ``dbk_top``, it takes the source delay (the latest arrival at
the driving cell, clock to output included) and the sink delay (the part of the
period used after it, setup included), both at the slow corner. An output meets
the rule when, for each of its bits, one of the two is at most 278 ps, a tenth
of the clock period. Outputs that reach only top-level ports are covered by the
port budgets instead.

The four outputs below are over the limit in the default build. Each still meets
setup at the slow corner with the slack given, which ``make synth`` measured
with the whole build timed as one design.

.. table:: Exceptions to the boundary rule (make synth)

   ===========================  ======  ====  =========  ================================
   Output                       Source  Sink  Slack, SS  Reason
   ===========================  ======  ====  =========  ================================
   dbk_ctrl ``xing_start_o``    599     667   1511.7 ps  Decided from the registered
                                                         strobe in the cycle of use.
                                                         A register would move the
                                                         schedule of every unit.
   dbk_ctrl ``phase_o``         466     527   1785.7 ps  Taken from the same restart
                                                         decision as ``xing_start_o``.
   dbk_ctrl ``acc_valid_o``     1054    407   1317.1 ps  The accept uses the run state
                                                         of its own crossing, which is
                                                         decided in the same cycle.
   dbk_out_fmt ``rec_valid_o``  306     457   2014.8 ps  Driven by ``rec_valid_q``
                                                         alone. The source delay is
                                                         the buffer tree that ABC
                                                         built for its fanout.
   ===========================  ======  ====  =========  ================================

Delays are in ps. ``xing_tag_o`` of ``dbk_ctrl`` leaves a register, as section 3
describes.
