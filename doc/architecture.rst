Giau-TRC microarchitecture
==========================

The block is one clock domain at 384 MHz with eight cycles per bunch crossing. It is split into twelve units, which exchange packed structures defined in ``gt_pkg``. The alignment unit, the latency buffer, the readout inputs, the event builder and the register block follow the crossings through the registered timing broadcast ``tcd_timing``, and units with settings take the active configuration copies of the register block. Resets come from one reset synchronizer in ``gt_top``.

Units
-----

.. list-table::
   :header-rows: 1
   :widths: 12 10 48 30

   * - Unit
     - Instances
     - Function
     - Storage
   * - gt_tcd
     - 1
     - fast commands, phase, bunch, orbit and crossing counters, BC0 and strobe checks, throttle
     - flops
   * - gt_lrx
     - 32
     - trigger link framing at every word position, CRC-16, lock, bad-frame zeroing
     - flops
   * - gt_bxa
     - 1
     - capture, 16-crossing rings, delays, bunch check, occupancy histogram, gap detectors, auto-align
     - flops for the rings, one 256 x 256 macro for the histogram
   * - gt_tpg
     - 1
     - strip map, 20 time-shared FIR engines, peak finder, tower Et and error, fine grain, compression
     - flops
   * - gt_tet
     - 1
     - quadrant and total sums, offset, window bits
     - flops
   * - gt_clu
     - 1
     - local-maximum seeds, 3 x 3 and 2 x 2 sums, isolation, eight compacted electron and photon candidates
     - flops
   * - gt_srp
     - 1
     - classes, halo ports, deadline lookup, 3 x 3 dilation, flags
     - flops
   * - gt_ttx
     - 1
     - three trigger output lanes with CRC-16 and the fixed pad
     - flops
   * - gt_l1b
     - 1
     - latency buffer with SECDED, L1A FIFO, event numbers, lost and flushed runs, slot ring
     - sixteen 256 x 256 macros for the buffer, four 64 x 256 macros for the FIFO records
   * - gt_rin
     - 32
     - readout packet checks, slot matching, zero suppression, kept sums, derandomizer
     - one 256 x 128 macro each
   * - gt_evb
     - 1
     - four row builders with block FIFOs, readout energy filter, decisions, slot release, output handler
     - two 256 x 256 macros per builder
   * - gt_csr
     - 1
     - APB4 registers, staging, active and last-applied copies, parity scrub, counters, spy buffer
     - two 256 x 128 macros for the spy buffer

Port registers
--------------

The fast-command word, its strobe and the trigger links are registered at the top-level ports, so the timing unit and the whole trigger path run one cycle behind the ports. Because the links are delayed with the strobe, every capture takes the same records as a capture at the ports would. The readout links and the halo inputs are taken as they arrive. Readout packets are matched to their slots by event number, and incoming halo words are placed against the tile's own out words, which move with the trigger path.

Three behaviours that :doc:`interface` fixes at the ports are kept:

* The trigger output pad is one cycle shorter, so the first output word still leaves 30 cycles after the capture phase at the ports.
* The timing unit raises the shadow apply in its own strobe cycle of a BC0 in place, which is the cycle after the strobe at the ports. The settings that are read directly rather than through the BC0-tagged crossing (``ORBIT_LEN`` and ``TIMING_CFG`` for the capture and the counters, and ``FORCE_MASK`` at the slot broadcast) reach the units through one more register, so a capture or a slot broadcast that belongs to the apply cycle at the ports still sees the old value.
* ``throttle_o`` carries the state that the throttle takes at the next edge, so the port still shows the conditions of the previous cycle at the ports.

The halo out words leave 19 cycles after the capture phase at the ports.

Trigger path timing
-------------------

Cycle numbers count from the capture cycle ``C`` of a crossing inside the block, which is one cycle after the capture phase at the ports.

.. list-table::
   :header-rows: 1

   * - Step
     - Cycle
   * - last frame word at the link port (delay-0 link captured at once)
     - C - 3
   * - record complete in gt_lrx
     - C
   * - aligned crossing out of gt_bxa
     - C + 2
   * - tower Et and error bits out of gt_tpg
     - C + 16
   * - primitives out of gt_tpg
     - C + 21
   * - halo out words
     - C + 18
   * - sums and window bits out of gt_tet
     - C + 21
   * - candidates out of gt_clu
     - C + 23
   * - snapshot of primitives, sums and candidates in gt_ttx
     - C + 27
   * - first trigger output word
     - C + 29
   * - selective-readout flags at the halo deadline ``D``
     - C + 21 + 8 D

Each FIR engine handles one slot per cycle. The strip map select, the tap products, the sums of tap pairs, the total, and the shift, clamp and peak compare take one cycle each, so slot ``j`` of a crossing leaves the engine at ``C + 7 + j``. Each tap product is formed as two partial products of the low and high bits of the tap, which the pair stage adds. The engine's copy of the strip map is a ring that rotates with the sweep, so the strip select starts from a register. The tower sums follow the last slot.

Compression takes five stages: the compare with every segment start and the choice of segment, the segment select and offset, the partial products of each byte of the offset with each nibble of the slope, their sum, and the base with saturation. The fine-grain bit takes three stages beside it: the partial products of each byte of Et with each nibble of the ratio, their sum together with the best pair, and the compare. The tower stage forms the four adjacent pairs and which pair of each overlapping two is larger, and the fine-grain stage picks the best. The total energy adds pairs of towers, then the quadrants, the total, the offset and the window bits, one stage each.

gt_ttx takes the newest primitives, sums and candidates at ``C + 27``, so each must arrive between ``C + 19`` and ``C + 26``. The cycles from their arrival to ``C + 26`` are the fixed pad of the trigger path, five cycles on the primitives and sums and three on the candidates. A stage added to gt_tpg, gt_tet or gt_clu takes one cycle of the pad, and the first output word stays at ``C + 29``. Lane 2 is formed from the same snapshot as lanes 0 and 1, word for word in the same cycles, with its own CRC-16 and under the same lane valid. The candidates of a crossing therefore leave with its primitives and at the same latency.

Every pipeline stage that uses shadowed settings holds its own copy. The copy is loaded from the register block's active copy when the aligned crossing with the BC0 tag enters that stage, so no crossing mixes old and new settings. The offset and window copies of gt_tet are loaded one stage earlier, as the tagged crossing enters the stage before their use, to keep a select out of the subtract and the compares. The crossing ahead has left the using stage by then, so the effect is the same.

Cluster finder
~~~~~~~~~~~~~~

gt_clu works on all 32 towers in parallel and takes seven stages from the tower energies at ``C + 16`` to the candidates at ``C + 23``. No path in a stage holds more than one full-width carry chain or the multiply, and the registers of a stage are loaded by the valid bit of the crossing. The table gives the cycle in which the registers of each stage hold the crossing.

.. list-table::
   :header-rows: 1
   :widths: 10 12 78

   * - Stage
     - Cycle
     - Work
   * - 1
     - C + 17
     - tower Et and error bits registered
   * - 2
     - C + 18
     - one compare per pair of neighbours and the local-maximum test, the threshold compare, row sums of three towers and adjacent pairs, error and saturation over each 3 x 3
   * - 3
     - C + 19
     - 3 x 3 sums from three row sums, 2 x 2 sums from two pairs, seed count of each row and of the seeds to the left of each tower
   * - 4
     - C + 20
     - energy shifted and saturated, core as the largest of four 2 x 2 sums, isolation product, position of every seed and one select bit per position and tower
   * - 5
     - C + 21
     - isolation compare and the word of every tower
   * - 6
     - C + 22
     - compaction, one AND-OR select of a tower word per position
   * - 7
     - C + 23
     - fine-grain bit of each listed seed, candidates out

Each of the 94 pairs of neighbours is compared once. The later tower passes its side of the rule when it is greater, and the earlier tower passes its side when the later one is not greater, so one compare serves both the strict and the non-strict test. Sums of three terms use a carry-save step ahead of one carry chain. The core and the isolation are formed for the twelve interior towers only, because a seed on the edge is never isolated. The compare ``256 (E - core) < ISO_FRAC E`` is formed as ``(256 - ISO_FRAC) E < 256 core``, which is exact in integers and leaves no subtract in front of the 9 x 20-bit multiply.

Positions come from a prefix count rather than a sort. The position of a seed is the number of seeds before it in tower order, which is the seed count of the rows above plus the seeds to its left in the same row. Each position selects the one tower whose seed holds it, and positions beyond the count select nothing and stay zero. No two seeds touch, so a tile holds at most eight and the count fits in four bits.

The fine-grain bits arrive with the primitives at ``C + 21``. They are held in a register loaded by the valid bit of the primitives, and stage 7 picks the bit of each listed tower by its index.

The seed threshold is copied as the BC0-tagged crossing enters stage 1, for the compare of stage 2. The shift and the isolation fraction are copied as it enters stage 3, for stage 4, and the isolation copy holds ``256 - ISO_FRAC``. ``CLU_SEED`` and ``CLU_CFG`` are shadowed words, and the register block scrubs their active copies as it does every other shadowed word.

Readout path
------------

An L1A reads the latency buffer in phase 2 of its own crossing, and the record is decoded two cycles later. The decoded record enters the L1A FIFO, and a normal event opens a slot, which is broadcast to every readout input together with its flags and the zero-suppression settings. Each readout input parses its link, matches packets to its open slots, suppresses channels as the packet streams past, and writes kept channels into its derandomizer. When a link closes a slot, it reports the kept sum and channel counts to the event builder.

A block builder starts a slot once its eight links have closed it. It reads the kept channels from the derandomizers, writes the block into its block FIFO behind a working pointer, and publishes the block only after the filter has decided the event. A reject rewinds the working pointer. The output handler follows the descriptor stream of gt_l1b in L1A order, which includes empty, lost and flushed events, and merges the header, trigger block, flag block, candidate block and the four published blocks into one fragment with a CRC-32 trailer.

Latency buffer
~~~~~~~~~~~~~~

The record of a crossing is kept in three parts, and each part has a column of ``fakeram7_256x256`` macros behind the RAM wrapper. A column is 1,024 rows deep, one row per crossing index, so every 256 bits of its width take four macros. A part is encoded as it arrives, held in a staging register and written in the next cycle. Cycles count from the capture cycle ``C`` as in `Trigger path timing`_, and ``D`` is the halo deadline in crossings.

.. list-table::
   :header-rows: 1
   :widths: 14 14 12 12 24 24

   * - Part
     - SECDED words
     - Bits
     - Macros
     - Arrives
     - Written
   * - primitive
     - 7
     - 504
     - 8 (4 deep, 2 wide)
     - C + 21, primitives and sums
     - C + 22
   * - candidate
     - 3
     - 216
     - 4
     - C + 23, from gt_clu
     - C + 24
   * - flag
     - 3
     - 216
     - 4
     - C + 21 + 8 D
     - C + 22 + 8 D

Every crossing reads all three columns at the same row in phase 2. A write that falls on that cycle waits one cycle, which a staged part can afford because the next part of its kind comes eight cycles later. Each column therefore sees one write and one read per crossing and never two accesses in a cycle. Writes of different parts may share a cycle because they use different macros. The checker bound to ``gt_l1b_lbuf`` asserts the single access for every column.

The candidate part holds candidates 0 to 3 in word 0, candidates 4 to 7 in word 1, and the count with the upper six bits of the crossing tag in word 2. The candidates of a crossing are written about ``8 D - 2`` cycles before its flags. The smallest legal latency waits for the flag part and therefore also finds the candidate part, and the checker asserts that a read which finds the flag part of a crossing in its row also finds the candidate part there.

Each row has a valid bit per part, cleared by reset and set in the cycle after the write. The three parts are decoded side by side two cycles after the read, each with its own count of corrected words, double-error check and stamp check. A bad candidate part therefore replaces only the candidates of the event, by count 0 and zero positions. Each bad part counts once, and a record whose crossing was never read is committed with all three parts stale. A waiting L1A takes its record as never read only when the lookup of a later crossing arrives. The lookup of a crossing that a resync cut short can still arrive after the L1A of the new crossing, and it is ignored for that L1A.

An L1A FIFO entry is a ``gt_frag_desc_t`` of 782 bits. The event number, type, bunch, orbit, slot and renumbered mark take 75 bits and the record 707, of which the candidates take 134 (count, eight positions and the two candidate status bits). The 64 entries fill four ``fakeram7_64x256`` side by side (1,024 bits), one macro more than the entry would need without the candidates.

Output handler
~~~~~~~~~~~~~~

The output handler sends a normal fragment as the header, the four beats of the trigger block, the two beats of the flag block and the two beats of the candidate block, then the four published blocks and the trailer. The header and the trigger, flag and candidate blocks are formed from the descriptor and the filter decision. The candidate block has a fixed length, so the header length of a normal fragment is 10 beats plus the four block lengths. The candidate count and positions are those of the record as the latency buffer decoded it, which already holds count 0 and zero positions for a bad part. Header word 1 carries format version 1 in every fragment, and the candidate status bits go into every normal, empty and rejected header. The resync truncation, the trailer length and the CRC-32 treat the candidate beats as any other beat. The candidate block does not pass through the block FIFOs and adds nothing to the levels seen by the throttle.

Changes from the plan
---------------------

The plan was followed with these changes, each reflected in :doc:`interface`:

* The primitive part of a latency-buffer record did not fit its seven SECDED words with the classes and error bits in it. The classes, tower error bits and missing-halo bits are stored in the flag part, which has room for them, and are written with the flags at the halo deadline.
* The ASAP7 kit names the 256 x 128 macro ``fakeram_256x128``, without the 7 of the other macros. The derandomizers and the spy buffer use it.
* A strobe carrying resync is accepted at any phase and redefines phase 0, so the block can recover from a shifted strobe without a reset.
* A wrap of the bunch counter without BC0 raises out-of-sync and increments the orbit count, so a lost BC0 cannot leave the orbit number wrong.
* The parity scrubber repairs an active word from a copy of the last applied value, never from the staging copy, so a staged but unapplied setting never becomes active early.
* An event with a link closed as missing, timed out or in error always passes the readout energy filter and is marked incomplete, so one bad link cannot discard an event.
* Lost and flushed events are kept as runs of consecutive event numbers, and a new run starts wherever the numbering breaks, so every L1A keeps its own number across resyncs and event-counter resets.
* A stored halo word is emptied by the lookup that uses it, so a silent neighbour is not taken for one that is on time an orbit later.
* Incoming halo words are buffered by crossing count rather than by bunch stamp. Each stamp is placed at the crossing nearest to the tile's newest out word, using the orbit length, so the bunches on either side of an orbit wrap never share a ring entry and an orbit length that is not a multiple of 16 costs no on-time word.
* Every register access takes one wait state, not only reads of the spy buffer. The address is latched in the setup phase and decoded in the wait state, because the read mux over all register blocks did not fit behind the input delay of ``paddr`` in one cycle.
