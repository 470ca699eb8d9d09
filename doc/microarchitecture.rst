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
   dbk_egamma        Electron/photon finder and tau finder (two instances), 2x2
                     tile candidates
   dbk_jet           Jet finder, 4x4 tile candidates, pile-up subtraction
   dbk_pileup        Row densities and per-row subtraction terms
   dbk_sorter        Feed-forward partial sorting network (three instances)
   dbk_esums         ET, HT, Ex and Ey
   dbk_out_fmt       Output lane frames and the readout record
   dbk_readout       Latency buffer, derandomizer, AXI4-Stream serializer
   dbk_spy           Input and output spies, playback
   dbk_top_glue      Accept register, register response merge, jet objects
   ================  ===========================================================

The electron/photon finder ``u_egamma`` and the tau finder ``u_tau`` are two
instances of ``dbk_egamma`` on the same row-group stream. The parameter LAYER
selects the layer of the seeds and clusters, EG_LAYER_EM for ``u_egamma`` and
EG_LAYER_TOTAL for ``u_tau``, and each instance has its own register block.

``dbk_top`` holds only instances and wiring. The little logic between units is
placed in ``dbk_top_glue``: the register that carries each accept to the
readout, the OR of the register bus responses and the object fields that the
jet sorter takes from the jet candidates.

``dbk_link_rx`` and ``dbk_jet`` are too large to be laid out whole at the small
build, so they contain only instances and wiring, and their modules are laid
out one by one. The modules of ``dbk_link_rx`` are listed in the Link Receive
and Alignment Unit datasheet, section 1. The table below lists those of
``dbk_jet`` with their cell counts at the small build before layout, as
``make synth-unit SYN_CONFIG=small UNIT=dbk_jet`` reported them at commit
3f6595c (109,181 cells in all, none in ``dbk_jet`` or ``dbk_jet_seed``
themselves). The counts of
unchanged modules can differ by a few tens of cells from one synthesis run to
the next.

.. table:: Modules of dbk_jet

   ==================  ===================================================  ======
   Module              Function                                             Cells
   ==================  ===================================================  ======
   dbk_jet_feed        Tower totals, row taps, seed block and window frame  10,438
   dbk_jet_seed        Seed stage, instances and wiring only                0
   dbk_jet_seed_frame  3x3 sums and the frame of three row groups           17,560
   dbk_jet_seed_vmax   Vertical maximum of one column slice (two slices)    16,020
   dbk_jet_seed_hmax   Horizontal maximum, own row and threshold tests      14,231
   dbk_jet_seed_flag   Seed flags                                           4,371
   dbk_jet_sum         Window sums from vertical and horizontal strips      28,025
   dbk_jet_batch       Valid, first flag and tile row of each batch stage   140
   dbk_jet_tile        Seed, sum, saturation and pile-up term of each tile  1,379
   dbk_jet_cand        Pile-up subtraction and candidate fields             577
   dbk_param_regs      JET_SEED_THRESHOLD                                   420
   ==================  ===================================================  ======

The seed stage is split at its pipeline registers, so every module of it drives
its outputs from registers and the six stages of SEED_STAGES are unchanged. The
vertical maximum is independent in every column, and all keys of one column
share the column rank. It is therefore computed in two slices of equal width
that leave the column rank out, and ``dbk_jet_seed_hmax`` puts it back before
the horizontal maximum. Both slices have the same parameters, so one layout of
``dbk_jet_seed_vmax`` serves both. ``dbk_jet_seed_flag`` builds the key of the
own position from its sum and position. That key equals the column winner's
whenever the winner is the position itself, and the flag is clear otherwise.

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
and read-only checks inside a range are made by the owning unit. ``dbk_ctrl``
also clears the read data of every write and every refused access, so PRDATA is
0 for them whatever ``rdata`` the unit returns. The address ranges of the units
are given below.

.. table:: Address ranges by unit

   ================  =========================================================
   Unit              Ranges
   ================  =========================================================
   dbk_ctrl          0x00000-0x000FF, 0x01000-0x0103F
   dbk_readout       0x00100-0x001FF, 0x01180-0x011BF
   dbk_spy           0x00200-0x002FF, 0x40000-0x5FFFF, 0x60000-0x63FFF
   dbk_link_rx       0x00800-0x00FFF, 0x01040-0x0107F
   dbk_egamma        0x01080-0x010BF (``u_egamma``), 0x011C0-0x011FF (``u_tau``)
   dbk_jet           0x010C0-0x010FF
   dbk_pileup        0x01100-0x0113F
   dbk_esums         0x01140-0x0117F, 0x04000-0x040FF
   dbk_tower_cal     0x02000-0x03FFF
   ================  =========================================================

The first and last address of every range are constants of the register
package (for example LINK_PHYS_BASE and LINK_PHYS_END), and the register header
repeats them for software.

Physics registers keep a shadow and an active copy. The shadow is written by
the bus and read back. The active copy drives the logic and is loaded from the
shadow in the cycle of ``cfg_commit``, a one-cycle pulse from ``dbk_ctrl``.
``cnt_clear`` is a one-cycle pulse that clears every error counter.

The scalar physics registers of ``dbk_egamma``, ``dbk_jet`` and ``dbk_pileup``,
and HT_THRESHOLD with the COS and SIN table of ``dbk_esums``, are held in one
parameterized block, ``dbk_param_regs``. Each unit passes it a field list
(address, width, reset value and sign extension on read) and its address ranges,
and takes the active copies back as one vector in the layout of its own packed
configuration struct. An address inside the ranges that matches no field is
answered with an error. The byte strobes are merged once, with the word read
back for the addressed field, and only that field is loaded. The calibration
table keeps its own block, because one address comparator per field would not
scale to its 2 x NUM_TOWERS words. The table below gives, in cycles after the
request, when each block loads the shadow and when its response is ready.

.. table:: Register block timing

   ================  ==================  =============  ==============
   Unit              Request registered  Shadow loaded  Response ready
   ================  ==================  =============  ==============
   dbk_egamma        no                  1              1
   dbk_jet           no                  1              1
   dbk_pileup        no                  1              1
   dbk_esums         yes                 2              2
   dbk_tower_cal     yes                 2              3
   ================  ==================  =============  ==============

3. Crossing Schedule
====================

``dbk_ctrl`` registers the timing port and drives ``xing_start`` for one cycle
at phase 0 of every crossing. ``xing_tag`` (data BCN, data orbit and sequence
number) of that crossing is registered and changes in the cycle after
``xing_start``, then holds until the cycle after the next one. ``dbk_ctrl`` also
drives ``phase`` (0 to 8).

The BCN wrap of a crossing is decided in the cycle before its start, from the
ORBIT_LENGTH register of that cycle. A write requested on the register bus in
cycle w is held from cycle w + 1, so it acts from the crossing that starts in
cycle w + 2 or later. When the crossing before lasted only one cycle, the wrap
is decided at the start of that crossing, from the ORBIT_LENGTH of the cycle
before it.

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
JET_BATCH tiles of one tile row and a cluster or tau batch the EG_BATCH tiles
of two tile rows, element i being tile b * BATCH + i. The tau batches leave
``u_tau`` in the same cycles as the cluster batches leave ``u_egamma``. An
empty tile is the all-zero object. ``dbk_sorter`` derives the tile index of a
candidate from its batch and position and pulses its valid with the sorted
list. ``dbk_esums`` pulses its valid with the four sums.

``dbk_out_fmt`` captures each result on its valid and starts the output frame
OUT_START_DELAY cycles after ``rows_first``, so every crossing leaves at the
same cycle whatever the data. It checks by assertion that every result of a
crossing arrived inside its window.

4. Latency Budget
=================

The budget below gives the cycle after T0 at which each stage ends in the
default build as built. Each pipeline stage holds one carry-propagate add of up
to 32 bits, one multiplier, or two compare-select levels. The first output word
leaves at T0+32 in the default build (make top-smoke) and at T0+22 in the small
build (make top-small), the same for every crossing and inside the 45 cycles
that the specification allows.

.. table:: Latency budget

   ==============================================  =========
   Stage                                           Ends at
   ==============================================  =========
   Calibration of word 8, stream register load     T0+4
   Row groups and flush group sent                 T0+11
   Electron/photon and tau batches                 T0+16
   Pile-up terms of the last rows                  T0+17
   Jet batches with subtraction                    T0+19
   Energy sums                                     T0+22
   Jet sorter                                      T0+27
   Cluster and tau sorters                         T0+29
   First output word                               T0+32
   ==============================================  =========

The stage cycles were read from the top-level simulation (make top-smoke) of
the build without the tau finder, and the sorter rows follow from the sorter
latency of section 7.3. The tau finder and its sorter are the cluster pipeline
at the other layer, so the tau rows equal the cluster rows. Assertions in
``dbk_top``, checked in every top-level test, require the tau batches and the
tau list to be valid in exactly the cycles of the cluster ones. ``dbk_top``
derives OUT_START_DELAY from constants that each unit package defines in
cycles after ``rows_first``, and from the sorter latencies. The constants are
given in the table below.

.. table:: Unit timing constants

   ============================  ================  ==================================
   Constant                      Package           Cycle after ``rows_first``
   ============================  ================  ==================================
   EG_LAST_BATCH_DELAY           dbk_egamma_pkg    Last cluster and tau batch
   JET_LAST_BATCH_DELAY          dbk_jet_pkg       Last jet batch
   ESUMS_DONE_DELAY              dbk_esums_pkg     ``sums_valid_o``
   ============================  ================  ==================================

The formatter must hold every result three cycles before word 0 (section 5), so
OUT_START_DELAY is the latest result plus 3. The latest results are the
cluster and tau lists in the default build and the sums in the small build,
which gives 27 cycles after ``rows_first`` in the default build and 17 in the
small build. The tau list shares the delay of the cluster list, so it adds no
term to OUT_START_DELAY.

``dbk_esums`` sums the towers of a core row group in ESUMS_ROW_STAGES register
stages and the jet batches in ESUMS_HT_STAGES stages, both in
``dbk_esums_pkg``. The stages are listed in the table below.

.. table:: Energy sum stages

   =====  ===========================================  ===============================
   Stage  Row sums (ET, Ex, Ey)                        HT
   =====  ===========================================  ===============================
   1      Column sums of the group                     Threshold
   2      Cosine and sine products, ET tree            Carry-save tree and add into
                                                       the accumulator
   3      Ex and Ey trees, carry-save accumulation     Output register with the row
                                                       sums at the queue head
   4      Carry-propagate add, shift, clamp and the    -
          result queue write
   =====  ===========================================  ===============================

The trees of stages 2 and 3 reduce their operands to a sum and a carry word.
The row accumulators hold both words and add the two words of each group with
a 4:2 compressor, so no carry-propagate add is in the accumulation loop. The
result queue has four entries. The rows of a crossing reach it in the cycle in
which the HT of the crossing before takes its entry, so at most one entry is
in use. ESUMS_DONE_DELAY is JET_LAST_BATCH_DELAY +
ESUMS_HT_STAGES. Assertions in ``dbk_esums`` check that ``sums_valid_o``
follows the last jet batch by ESUMS_HT_STAGES cycles and that the queue write
follows the last core group by ESUMS_ROW_STAGES - 1 cycles. The build stops at
elaboration when the row sums would reach the queue later than the HT of
their crossing.

``dbk_pileup`` sends the terms of a core row group PU_LATENCY cycles after the
group (``dbk_pileup_pkg``), which is its seven register stages plus one cycle
for the next group, whose densities the window needs. ``dbk_jet`` selects the
terms SEED_LAG_GROUPS + SEED_STAGES cycles after the group, and
``dbk_top_glue`` stops the build at elaboration when the two differ.

A jet batch leaves ``dbk_jet`` JET_STAGES cycles after its row group arrives:
SEED_STAGES for the seed test, one for the tile select and one for the
subtraction. The last batch belongs to the flush group, so JET_LAST_BATCH_DELAY
is the index of that group plus JET_STAGES, which is CORE_GROUPS + 10 cycles
after ``rows_first``. An assertion in ``dbk_jet`` checks that the last batch
leaves exactly then.

5. Output Formatter
===================

``dbk_out_fmt`` keeps the tag and failed-lane mask of each crossing from
``rows_first`` in a four-entry queue, an instance of the common flip-flop FIFO
cell ``dbk_fifo``. A pulse delay line of START_DELAY - 2 cycles marks the load
cycle L, in which the captured jet, cluster and tau lists and the sums are
assembled into the 28-word record register. The record register drives ``rec_o``
and is read by the word sequencer, which produces words 0 to 7 of all four lanes
in cycles L + 1 to L + 8 and the CRC word in L + 9. The CRC of each lane is
updated by one 64-bit parallel step per word. Each CRC bit is the XOR of a
constant set of data and state bits, and the package builds these tap matrices
from the polynomial at elaboration. The lane receivers use the same function.
The output words are registered once more, so word 0 leaves at L + 2.

The timing of one crossing relative to its ``rows_first`` cycle R is given in
the table below.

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

The four results of a crossing must therefore arrive within one window of nine
cycles, and an early branch is delayed upstream. START_DELAY must be at least 3.
Concurrent assertions check the window of every result.

6. Accept Readout
=================

6.1 Structure
-------------

``dbk_readout`` contains only the instances below and the wiring between
them. Each instance is laid out as a block of its own.

.. table:: Modules of dbk_readout

   ====================  =====================  ==============================================
   Instance              Module                 Function
   ====================  =====================  ==============================================
   ``u_regs``            ``dbk_readout_regs``   Readout registers and status counters
   ``u_copy``            ``dbk_readout_copy``   Slot allocation, copy job, event descriptor,
                                                requests of both RAMs
   ``u_latency_buffer``  ``dbk_ram_sp_staged``  Latency buffer, request taken on the falling
                                                edge
   ``u_derandomizer``    ``dbk_ram_sp``         Derandomizer
   ``u_ser``             ``dbk_readout_ser``    16-entry descriptor queue (``dbk_fifo``) and
                                                AXI4-Stream serializer
   ====================  =====================  ==============================================

Every row of both RAMs holds the whole 28-word record of one crossing, and the
derandomizer has three rows per slot. Slots are allocated and freed in accept
order, so the descriptor at the head of the queue always belongs to the slot
after the one taken from the queue last, and the serializer counts that slot
itself.

Both RAMs are single-port. With ``DBK_ASAP7_MACROS`` the ``dbk_ram_sp`` wrapper,
which ``dbk_ram_sp_staged`` contains, maps them onto the macros below, 21 in
all.

.. table:: Readout RAMs

   ==============  ============  ================  ======  ======================================
   RAM             Rows x bits   Macro             Macros  Arrangement
   ==============  ============  ================  ======  ======================================
   Latency buffer  512 x 1792    fakeram7_256x256  14      Two banks of 256 rows, seven columns
   Derandomizer    48 x 1792     fakeram7_64x256   7       One bank, seven columns, rows 48 to 63
                                                           unused
   ==============  ============  ================  ======  ======================================

A derandomizer of 20-word rows with a separate 8-word tau row per slot would
also take seven macros (five for 48 x 1280 and two for 16 x 512), so the
derandomizer keeps whole records and the serializer needs one read per
crossing of a window.

The RAM wrappers (``dbk_ram_sp`` and ``dbk_ram_1r1w``) give valid read data
only in the cycle after an enabled read. In every other cycle, also after a
write, the read data is unknown, because the macros do not hold their output.
A requester must use or register the data in that cycle, as the copy module
and the serializer do.
Outside synthesis the behavioral model drives a new pseudo-random word in each
of those cycles, so that a requester that relies on held data fails in
simulation.

The latency-buffer macros are clocked later than any register of their block,
so a request driven straight from rising-edge registers would change inside
their hold window. ``dbk_ram_sp_staged`` therefore takes each request (enable, write enable,
address and write data) into a register on the falling edge, half a cycle
before the macros sample it, and reads and writes keep the timing of
``dbk_ram_sp``. The request must come from rising-edge registers and settle
within half a cycle (section 8). ``dbk_readout_copy`` decodes it from its own
registers, ``rec_valid`` and ``rec_seq`` alone, and the record data comes from
the record register of ``dbk_out_fmt``.

Record data passes from the latency buffer to the derandomizer directly.
``dbk_readout_copy`` receives only bits 52:0 of word 0 of each record read
(data BCN, data orbit and sequence number), so no 1792-bit bus passes through
its block.

6.2 Accept and copy
-------------------

An accept is taken in the cycle of ``acc_valid`` when a slot is free or is
freed by a last-word handshake in the same cycle, and the last accept taken
came at least nine cycles earlier. ``dbk_readout_copy`` then reads rows
q - L1_LATENCY - PRE to q - L1_LATENCY + POST, one per cycle from the next
cycle. A record write takes the latency-buffer port first and delays the
remaining reads by one cycle. Each row read is written into the derandomizer
in the following cycle, and that write takes the derandomizer port before the
serializer. Word 0 of the record of crossing t supplies the crossing number,
orbit and sequence number of the event header. The descriptor is queued with
the last copy write, and the copy job ends in that cycle. With record writes at
least nine cycles apart, as ``dbk_top`` makes them, this is at most five cycles
after the accept is taken (three reads, one of them delayed by a record write).
The next accept is taken nine cycles after the last at the earliest, so the
copy job is idle for at least three cycles before it. ``make formal`` proves
the bound of five cycles in the proof readout and reaches it in readout_cov.
In simulation ``copy_time_bounded_a`` of ``dbk_readout_chk`` allows one cycle
per row, one per record write since the accept and one for the last
derandomizer write. Only a phase move brings two accepts closer than nine
cycles. The later one is then dropped like one that finds no free slot, so a
copy never starts while another runs.

6.3 Serializer
--------------

The serializer has a loader and an output stage. The loader takes the
descriptor at the head of the queue into a header register and reads the
records of that event from the derandomizer, oldest first, into a 28-word
prefetch buffer. The output stage holds the 64-bit output register and a
27-word segment buffer. In the cycle in which the last word of a segment is
taken, the next segment is loaded, from the header register at the start of
an event and from the prefetch buffer otherwise. The header is sent as two
words, the record of crossing t as its 28 words and every other record as
words 0 to 19.

The loader reads a record in the cycle after the prefetch buffer is emptied,
so the read has the whole segment in progress, at least 20 words, to win the
derandomizer port, which a copy holds for at most three cycles in a row. A
descriptor leaves the queue as soon as the header register is free and every
read of the event ahead is issued. The next event's header is therefore ready
before the last word of the current event whenever its copy finished at least
one cycle before that word, and its first record follows the header directly.
Read data from the derandomizer is registered in the prefetch buffer, and the
output register loads only from registers.

An event keeps its slot until its last word is taken, so the slot timing of
the Dubreka-CJT Interface, section 9.1, does not depend on the prefetch. At
most two events are past the queue at any time, the one on the port and the
one in the header register, and the slot count of RO_STATUS includes both.

The rates below were measured by ``make unit-readout`` (seed 1). A pair of
events counts when the second accept was taken no later than the first word
of the first event, and the rate is the mean spacing of the last words. With
the sink always ready, the test fails on any idle cycle inside such a pair, on
last words that are not exactly the length of the second event apart and on a
mean other than the figure in the table. At any sink, it fails on a cycle with
the sink ready and no word inside an event or inside such a pair.

.. table:: Readout rate

   ===========  =====  ===============  ===============  =================
   Window       Words  Cycles, sink     Cycles, sink     Measured by
                       always ready     ready half the
                                        cycles
   ===========  =====  ===============  ===============  =================
   1 crossing   30     30 (536 pairs)   59 (60 pairs)    make unit-readout
   2 crossings  50     50 (216 pairs)   97 (71 pairs)    make unit-readout
   3 crossings  70     70 (514 pairs)   139 (589 pairs)  make unit-readout
   ===========  =====  ===============  ===============  =================

With eight accepts in consecutive crossings every 128 crossings, 3-crossing
windows and the sink ready in a random half of the cycles, the eight events
take about 8 x 140 = 1,120 of the 1,152 cycles of 128 crossings. The
same test measured 15 such bursts from the first word of the first event to
the last word of the eighth, 1,136 cycles on average and 1,211 at most, with
``busy_o`` never asserted. A burst that runs past 1,152 cycles leaves its last
event queued when the next burst starts.

7. Object Sorter
================

7.1 Sort key
------------

``dbk_sorter`` is a feed-forward network of compare-exchange elements. One
instance sorts the jet candidates, one the cluster candidates and one the tau
candidates, and all three come from the one module, whose shape follows from
BATCH, NUM_BATCHES and NUM_OUT. The tau sorter ``u_tau_sorter`` has the
parameters of the cluster sorter ``u_eg_sorter``, so its shape and latency are
those of the cluster rows below.

Every compare-exchange orders two entries by the key {valid, E_T, inverted tile
index} and places the larger key on the lower-numbered wire. The tile index is
carried beside each entry as the batch number followed by the position in the
batch, which orders the tiles exactly as the tile index of the Dubreka-CJT
Interface (section 6.7, Sorting). Every valid key is therefore unique, and
the output list does not depend on the arrangement of the comparators. An
empty tile is cleared to the all-zero object with index 0 as it enters, so all
empty keys are equal and below every valid key, and an empty output slot is
zero.

7.2 Structure
-------------

One batch network sorts the batches of a crossing in turn, one per cycle. It is
a Batcher odd-even merge sort on the power of two at or above BATCH, with
constant empty entries on the extra wires. Compare-exchanges whose outputs
cannot reach the first KEEP = min(BATCH, NUM_OUT) wires are removed, and an
exchange with a constant empty input is reduced to wiring.

Every sorted batch except the last is written into its own holding register.
When the last batch leaves the network, a tree of top-K merges combines it with
the held batches. A merge node takes two sorted lists A and B, padded with
empty entries to P, the power of two at or above its output length, and places
the larger of A[i] and B[P-1-i] on wire i. This gives the P largest entries as a
bitonic list, which the half-cleaners of a bitonic merge then sort. The node is
pruned to its output length like the batch network. Where both lists fit in P
wires, the first level is wiring only. A node without a right child merges its
list with an all-empty one, so that all nodes of a tree level have the same
latency.

The first tree stage takes the holding registers together with the last
batch. Batch 0 of the next crossing overwrites its holding register at the
earliest on the edge at which that stage samples the old contents, so the
batches of consecutive crossings can follow each other without a gap.

7.3 Pipeline and latency
------------------------

A register follows every second compare level, counted along the path of the
last batch through the batch network and the tree, and the output list is
registered. A level that is wiring only after pruning is not counted. Each
stage therefore contains at most two compare-exchange levels, each one
comparison of a key of 1 + 16 + index bits and a multiplexer of the object and
its index. The latency from the cycle of the last batch on ``in_valid_i`` to
``out_valid_o`` is the number of registers on that path. The package
``dbk_sorter_pkg`` computes it (``sorter_latency``), and ``dbk_top`` derives
OUT_START_DELAY from it. No input can stall the sorter or change its latency.

The shapes of the shipped instances are given in the table below. The batch
network and tree columns give comparators and compare levels, the tree as
nodes times comparators per node for each tree level.

.. table:: Sorter instances

   ========  ========  ==========  ============  ================  ===========  ======  =======
   Build     Instance  Batches     Batch net     Merge tree        Comparators  Levels  Stages
   ========  ========  ==========  ============  ================  ===========  ======  =======
   default   jet       4 x 8       19, 6         2 x 32, 1 x 48    131          15      8
   default   cluster   4 x 32      174, 15       2 x 48, 1 x 48    318          25      13
   default   tau       4 x 32      174, 15       2 x 48, 1 x 48    318          25      13
   small     jet       1 x 2       1, 1          none              1            1       1
   small     cluster   1 x 8       19, 6         none              19           6       3
   small     tau       1 x 8       19, 6         none              19           6       3
   ========  ========  ==========  ============  ================  ===========  ======  =======

The stages column is also the sorter latency in cycles. The default build keeps
16 objects and the small build 8. A default-build merge node of two 16-entry
lists has 16 selecting comparators and 32 in four half-cleaner levels, and a
node of two 8-entry lists has the 32 half-cleaner comparators only.
``make unit-sorter`` prints the levels, comparators and latency of every shape
it tests.

The jet and cluster instances of the default build were synthesized in the
whole build (make synth, commit b7e1435) and timed alone with the input and
output budgets of the block constraints (make synth-unit UNIT=dbk_sorter,
figures recorded at commit 9a9020d, which had no tau sorter). The results are
given in the table below.

.. table:: Sorter synthesis, default build

   ==============================  =========  =========  ===============================
   Result                          Cluster    Jet        Measured by
   ==============================  =========  =========  ===============================
   Cells                           144,869    59,178     make synth
   Flip-flops                      14,608     5,762      make synth
   Worst setup slack, slow corner  1410.3 ps  1437.5 ps  make synth-unit UNIT=dbk_sorter
   Worst hold slack, fast corner   36.7 ps    36.7 ps    make synth-unit UNIT=dbk_sorter
   ==============================  =========  =========  ===============================

The worst setup paths start at the candidate inputs, with their 556 ps input
budget, and run through the comparators of the batch network.

7.4 Checks
----------

Concurrent assertions in the sorter check that the output list is ordered by
the key including the tile index, that valid entries come before empty ones and
empty entries are zero, and that ``out_valid_o`` follows the last batch of a
crossing after exactly the latency of section 7.3. Each network checks the
order of its own output list, and the nodes of one tree level check that they
run in step.

8. Unit Boundaries
==================

Every signal that passes between units leaves a register, or enters one through
at most a few gates. A unit can then be synthesized, timed and laid out alone
with the port budgets of the constraint file, and no path between units holds
more logic than one unit would.

``make synth`` checks the rule on the default build after timing it as one
design. For every data output of a unit that has a load in another unit or in
``dbk_top_glue``, it takes the source delay (the latest arrival at
the driving cell, clock to output included) and the sink delay (the part of the
period used after it, setup included), both at the slow corner. An output meets
the rule when, for each of its bits, one of the two is at most 278 ps, a tenth
of the clock period. Outputs that reach only top-level ports are covered by the
port budgets instead.

The four outputs below are over the limit in the default build. Each still meets
setup at the slow corner with the slack given, which ``make synth`` measured
at commit 2f60003 with the whole build timed as one design (Dubreka-CJT
Synthesis and Timing, section 4.2).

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

The record path from ``dbk_out_fmt`` into the latency buffer has half a cycle
(1389 ps) instead of a whole one. The latency buffer takes its request on the
falling edge to keep it out of the hold window of the macros, which are clocked
later than any register of their block (section 6.1). The request must
therefore settle from the rising edge to the stage registers of
``dbk_ram_sp_staged`` within half a cycle. It starts at registers only:
``rec_valid_q``, the record register behind ``rec_o`` and ``rec_seq_o``, and
the copy job registers of ``dbk_readout_copy``. The copy block adds only its
request selection, which gives the record write priority over a copy read.
``rec_valid`` selects the address between ``rec_seq`` and the copy row and
forms the enable and write enable, and the 1792-bit record goes to the stage
with no logic.

The figures of the table above were measured before the stage was added. The
boundary report counts the half period before a falling-edge register as sink
delay, so the sink delay of ``rec_valid_o``, ``rec_o`` and ``rec_seq_o`` now
includes it. Their delays and slack with the stage have not been measured.

9. Tower Calibration
====================

9.1 Structure
-------------

``dbk_tower_cal`` holds instances and wiring only. Its sub-modules are listed
in the table below.

.. table:: Sub-modules of dbk_tower_cal

   =======================  ========  ==================================================
   Module                   Count     Function
   =======================  ========  ==================================================
   dbk_tower_cal_regs       1         Instances and wiring of the port and the banks
   dbk_tower_cal_port       1         Request register, read select, response
   dbk_tower_cal_bank       per 32    Shadow and active words of 32 towers, write
                            towers    decode, read select, clock gates
   dbk_tower_cal_ctrl       1         Control pipeline, words seen, tag and mask outputs
   dbk_tower_cal_select     per lane  Data capture, one-hot word select, table select,
                                      two ``dbk_tower_cal_layer`` slices per slot
   dbk_tower_cal_assemble   per lane  Assembly buffer (words 0 to 7), failed-lane and
                                      unseen-word masking, stream register
   =======================  ========  ==================================================

9.2 Calibration table
---------------------

The table holds a shadow and an active word (29 bits) per tower and layer, in
banks of 32 towers (NUM_TOWERS / 32 banks rounded up, the last one partial
when NUM_TOWERS is not a multiple of 32). Its flip-flops have no load
multiplexer, because they are clocked through ``dbk_clock_gate``. The gate is
the ASAP7 cell ``ICGx1_ASAP7_75t_R`` under ``DBK_ASAP7_MACROS``, and otherwise a
latch open while the clock is low followed by an AND.

The shadow copy has one gate per word. A write reads the addressed word
through the read select of the bank, merges the byte lanes of PSTRB into it
once per bank, and opens the gate of that word only. A write without strobes
opens no gate.

The active copy has one gate per bank, opened by ``cfg_commit``, which loads
every active word of the bank from its shadow word.

All gates are open while the reset is asserted, through the test enable of the
cell, so that the reset is applied at clock edges as for registers on
``clk_i``. The asynchronous reset alone clears the table in hardware. The table
below gives the timing of an access.

.. table:: Calibration table timing, cycles after the request

   ==========================  =====  ==================================================
   Event                       Cycle  Note
   ==========================  =====  ==================================================
   Request registered          1      Range decode only before the register
   Shadow word loaded          2      Gated clock edge of the word
   Response ready              3      PRDATA is the word before the write
   Active copy loaded          -      Edge of the cycle of ``cfg_commit``. A shadow
                                      write on the same edge misses that commit
   ==========================  =====  ==================================================

Gate enables come from registers on the rising edge of ``clk_i`` (the request
register, ``cfg_commit``). The gated edge is the ``clk_i`` edge itself, so the
table samples the same values as registers on ``clk_i`` at that edge. OpenSTA
times the enable of each gate against its clock pin from the Liberty setup and
hold arcs of the cell.

10. Electron/Photon Finder
==========================

10.1 Pipeline
-------------

``dbk_egamma`` contains its register block and the sub-blocks below, which
form one feed-forward pipeline over the row-group stream. Every output of a
sub-block leaves a register, except the window batch control, which passes a
few gates after the line buffer registers. The sub-blocks are listed in the
table below, with the register stages each one adds.

.. table:: Electron/photon sub-blocks

   =================  ======  ===================================================
   Sub-block          Stages  Function
   =================  ======  ===================================================
   dbk_egamma_row     1       Quantities of one array row (one per group row)
   dbk_egamma_window  0       Line buffer, eight-row window, batch number
   dbk_egamma_maxima  1       3x3 local maxima, seed threshold, saturation
   dbk_egamma_sums    1       2x2 EM sums, 3x3 hadronic sums, ring sums
   dbk_egamma_tile    1       Seed of each 2x2 tile, cluster energy
   dbk_egamma_cut     3       Fraction products, veto and isolation, candidates
   =================  ======  ===================================================

``dbk_egamma_maxima`` and ``dbk_egamma_sums`` read the same window and run in
parallel. Each row instance reduces its row to the per-column quantities that
the 3x3 and 5x5 neighbourhoods need (EM value, the row maximum of three, the
three-tower hadronic sum, the five-tower total, the two outer totals and the
saturation flag), together with the EM sums of adjacent column pairs. The
maxima and sums then add these over rows.

10.2 Tile candidates
--------------------

At most one seed lands in a 2x2 tile, so ``dbk_egamma_tile`` builds each field
of a tile (seed flag, saturation, hadronic and ring sums, row and column inside
the tile) as a one-hot AND-OR over its four positions. It also selects the four
2x2 sums that contain the seed and takes their maximum as the cluster energy.
The two fraction products (EG_HAD_FRACTION and EG_ISO_FRACTION times the cluster
energy) and the two comparisons against 128 times the hadronic and ring sums are
therefore formed once per tile, which gives 2 x EG_BATCH multipliers (64 in the
default build) in the electron/photon finder. A tile without a seed carries
zeros and leaves as the all-zero object.

10.3 Timing
-----------

Group g of the stream is on the input in cycle R + g, where R is the cycle of
``rows_first``. The window of core group b is complete when group
EG_FIRST_GROUP + b has been registered, and its batch leaves the stages of
section 10.1 after that. ``dbk_egamma_pkg`` adds the stage counts of the
sub-blocks (EG_WINDOW_STAGES, EG_SEED_STAGES, EG_TILE_STAGES and
EG_CUT_STAGES) to the group of the last batch to give EG_LAST_BATCH_DELAY,
which ``dbk_top`` uses to place the output formatter. The figures are given in
the table below.

.. table:: Electron/photon batch timing

   =====================  ==========================  =============  ===========
   Event                  Cycle                       Default build  Small build
   =====================  ==========================  =============  ===========
   Batch of core group b  R + EG_FIRST_GROUP + b + 6  R + 8 + b      R + 8
   Last batch             R + EG_LAST_BATCH_DELAY     R + 11         R + 8
   =====================  ==========================  =============  ===========

An assertion in ``dbk_egamma`` checks that the last batch is valid exactly
EG_LAST_BATCH_DELAY cycles after every ``rows_first``, and the sub-blocks take
their batch control through delay lines of their own stage counts.

10.4 Size
---------

The small build of ``dbk_egamma`` was synthesized with its hierarchy kept
(make synth-unit SYN_CONFIG=small UNIT=dbk_egamma, commit ee19c00, before the
finder layer). The cell counts of the sub-blocks are given in the table
below.

.. table:: Electron/photon cells, small build

   ==============================  ======
   Block                           Cells
   ==============================  ======
   dbk_egamma_row (each of four)   6,952
   dbk_egamma_window               20,472
   dbk_egamma_maxima               3,436
   dbk_egamma_sums                 15,361
   dbk_egamma_tile                 5,446
   dbk_egamma_cut                  9,532
   dbk_param_regs                  514
   dbk_egamma, whole               82,569
   ==============================  ======

The worst setup slack of the unit timed alone at the slow corner is 1105 ps,
on the row quantities of ``dbk_egamma_row``.

10.5 Finder layer
-----------------

The parameter LAYER (type eg_layer_e of ``dbk_egamma_pkg``) of ``dbk_egamma``
and of each sub-block selects the value that the finder seeds and clusters on.
EG_LAYER_EM, the default, gives the electron/photon finder of the sections
above. EG_LAYER_TOTAL gives the tau finder, which runs the same seed, 3x3
maxima and 2x2 cluster on the tower total. The ring sum, the isolation test,
the candidate word and the batch timing of section 10.3 are common to both
layers, so tau batches leave in the same cycles as cluster batches. The
differences are listed in the table below.

.. table:: Finder layers

   ======================  ===========================  ===========================
   Item                    EG_LAYER_EM                  EG_LAYER_TOTAL
   ======================  ===========================  ===========================
   Seed and cluster value  EM value, 10 bits            Tower total, 11 bits
   Pair and cluster sums   11 and 12 bits               12 and 13 bits
   Saturation flag         EM value of 1023 in the 3x3  Either layer 1023 in the 3x3
   Hadronic sum and veto   Built                        Not built
   Fraction multipliers    2 x EG_BATCH                 EG_BATCH (isolation only)
   Registers               EG_SEED_THRESHOLD,           TAU_SEED_THRESHOLD,
                           EG_HAD_FRACTION,             TAU_ISO_FRACTION
                           EG_ISO_FRACTION
   ======================  ===========================  ===========================

The row, tile and width types of a layer are held in the parameterized class
eg_types of ``dbk_egamma_pkg``, which serves only as a type container for the
ports. A packed struct member cannot be empty, so the hadronic fields of the
total layer keep one bit tied to zero, which synthesis removes. Conditions on
the layer are written as procedural if statements, because a conditional
operator adds cells to the elaborated design even when its condition is
constant.
