Giau-TRC microarchitecture
==========================

The block is one clock domain at 384 MHz with eight cycles per bunch crossing. It is split into fourteen units, which exchange packed structures defined in ``gt_pkg``. The alignment unit, the latency buffer, the readout inputs, the event builder and the register block follow the crossings through the registered timing broadcast ``tcd_timing``, and units with settings take the active configuration copies of the register block. Resets come from one reset synchronizer in ``gt_top``.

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
     - capture, 16-crossing rings, delays, bunch check, occupancy histogram with bunch mask, gap detectors, auto-align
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
   * - gt_met
     - 1
     - transverse-energy sums of the tile with rounding, clamp, saturation and error bits, 16 multipliers shared over four cycles
     - flops
   * - gt_srp
     - 1
     - classes, halo ports, deadline lookup, 3 x 3 dilation, flags
     - flops
   * - gt_ttx
     - 1
     - three trigger output lanes with CRC-16 and the fixed pad
     - flops
   * - gt_cal
     - 1
     - calibration sequence, test-pulse port, pending calibration crossing and its mark
     - flops
   * - gt_l1b
     - 1
     - latency buffer with SECDED, L1A FIFO, event numbers, lost and flushed runs, slot ring
     - sixteen 256 x 256 macros for the buffer, four 64 x 256 macros for the FIFO records
   * - gt_rin
     - 32
     - readout packet checks, slot matching, zero suppression, channel timing, kept sums, derandomizer
     - one 256 x 128 macro each, flops for the channel buffer and the slot settings
   * - gt_evb
     - 1
     - four row builders with block FIFOs and timing words, readout energy filter, decisions, slot release, output handler
     - two 256 x 256 macros per builder
   * - gt_csr
     - 1
     - APB4 registers, staging, active and last-applied copies, parity scrub, counters, calibration commands and counters, spy buffer
     - two 256 x 128 macros for the spy buffer
   * - gt_ldq
     - 1
     - local-DAQ selection, prescale, admission and fill, pair writer, prefetching reader, 32-bit local port
     - two 256 x 256 macros for the buffer, flops for the 1,024 end-of-fragment bits

Port registers
--------------

The fast-command word, its strobe and the trigger links are registered at the top-level ports, so the timing unit and the whole trigger path run one cycle behind the ports. Because the links are delayed with the strobe, every capture takes the same records as a capture at the ports would. The readout links and the halo inputs are taken as they arrive. Readout packets are matched to their slots by event number, and incoming halo words are placed against the tile's own out words, which move with the trigger path.

Three behaviours that :doc:`interface` fixes at the ports are kept:

* The trigger output pad is one cycle shorter, so the first output word still leaves 30 cycles after the capture phase at the ports.
* The timing unit raises the shadow apply in its own strobe cycle of a BC0 in place, which is the cycle after the strobe at the ports. The settings that are read directly rather than through the BC0-tagged crossing (``ORBIT_LEN`` and ``TIMING_CFG`` for the capture and the counters, ``HIST_MASK`` for the capture, and ``FORCE_MASK`` at the slot broadcast) reach the units through one more register, so a capture or a slot broadcast that belongs to the apply cycle at the ports still sees the old value.
* ``throttle_o`` carries the state that the throttle takes at the next edge, so the port still shows the conditions of the previous cycle at the ports.

The halo out words leave 19 cycles after the capture phase at the ports.

RAM wrapper
-----------

Every RAM sits behind ``gt_ram_sp``, a single-port wrapper with one access a cycle. An array of up to 4,096 bits is built from flops, and a larger one is tiled from the ASAP7 fakeram macros of the shape that its parameters name, with a row select registered at each read. A macro gives the word read at one clock edge only until the next edge: after a cycle with ``ce_in`` low its output is unknown, and after a write it shows the old content of the written word. Read data is therefore valid in the cycle after its read only, in both forms, and every unit takes it into a register of its own in that cycle if it needs it later. The flop form holds its read register in the netlist, but in simulation it gives x in every cycle that does not follow a read, and in proofs a free value, so a unit test at a size that falls to flops shows a consumer that relies on more, as the macro models do at full size.

Common library
--------------

Besides ``gt_ram_sp``, the reset synchronizer, the SECDED encoder and decoder and the CRC steps that the units use, the common library holds two modules that no unit instantiates:

* ``gt_fifo_sync`` is a synchronous FIFO of ``DEPTH`` entries. ``count`` holds the entries, ``full`` is ``count`` equal to ``DEPTH``, ``almost_full`` is ``count`` at or above ``ALMOST_FULL``, and ``pop_data`` shows the oldest entry while ``empty`` is low. A push while full or a pop while empty is forbidden, also together with the other in the same cycle.
* ``gt_crc32_w32`` is one step of the zlib CRC-32 over a 32-bit word taken as four bytes, bits ``[7:0]`` first. ``crc_out`` is the next register value and ``crc_final`` its complement.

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
   * - transverse-energy sums out of gt_met
     - C + 25
   * - snapshot of primitives, sums and candidates in gt_ttx
     - C + 27
   * - first trigger output word
     - C + 29
   * - selective-readout flags at the halo deadline ``D``
     - C + 21 + 8 D

Each FIR engine handles one slot per cycle. The strip map select, the tap products, the sums of tap pairs, the total, and the shift, clamp and peak compare take one cycle each, so slot ``j`` of a crossing leaves the engine at ``C + 7 + j``. Each tap product is formed as two partial products of the low and high bits of the tap, which the pair stage adds. The engine's copy of the strip map is a ring that rotates with the sweep, so the strip select starts from a register. The tower sums follow the last slot.

Compression takes five stages: the compare with every segment start and the choice of segment, the segment select and offset, the partial products of each byte of the offset with each nibble of the slope, their sum, and the base with saturation. The fine-grain bit takes three stages beside it: the partial products of each byte of Et with each nibble of the ratio, their sum together with the best pair, and the compare. The tower stage forms the four adjacent pairs and which pair of each overlapping two is larger, and the fine-grain stage picks the best. The total energy adds pairs of towers, then the quadrants, the total, the offset and the window bits, one stage each.

gt_ttx takes the newest primitives, sums, candidates and transverse-energy sums at ``C + 27``, so each must arrive between ``C + 19`` and ``C + 26``. The cycles from their arrival to ``C + 26`` are the fixed pad of the trigger path, five cycles on the primitives and sums, three on the candidates and one on the transverse-energy sums. A stage added to gt_tpg, gt_tet or gt_clu takes one cycle of the pad, and the first output word stays at ``C + 29``. Lane 2 is formed from the same snapshot as lanes 0 and 1, word for word in the same cycles, with its own CRC-16 and under the same lane valid. The candidates and the transverse-energy sums of a crossing therefore leave with its primitives and at the same latency.

Every pipeline stage that uses shadowed settings holds its own copy. The copy is loaded from the register block's active copy when the aligned crossing with the BC0 tag enters that stage, so no crossing mixes old and new settings. The offset and window copies of gt_tet are loaded one stage earlier, as the tagged crossing enters the stage before their use, to keep a select out of the subtract and the compares. The crossing ahead has left the using stage by then, so the effect is the same.

Occupancy histogram
~~~~~~~~~~~~~~~~~~~

gt_bxa updates the histogram in a pipeline beside the delay rings. The occupancy of every link and the ``HIST_MASK`` settings are taken at ``C``, and the crossing tag at ``C + 1``. In that cycle the window start and the mask start are reduced modulo the orbit length by a restoring division of six quotient bits, which covers orbit lengths of 64 to 4,096, and registered at ``C + 2``. This is the longest path of the unit. Synthesis of gt_bxa alone times it from the orbit-length port, with the port budget of the unit tops, at 244 ps of slack at the slow corner. The window index and the masked bit are formed side by side with one subtract, wrap and compare each, and registered at ``C + 3``. A masked capture enters ``C + 4`` with the occupancy of every link cleared. The RAM is read at ``C + 4`` and written at ``C + 6``, so two captures, which are at least eight cycles apart, never meet on its single port. The gap detectors take the updated counts at ``C + 6``, and the capture that ends a run has its phases at ``C + 7`` and its auto-align delays written to the staging copies at ``C + 8``.

A window that ends at the last bunch of the orbit ends less than a crossing before the next BC0, so the apply of that BC0 can come before the delays are staged. gt_csr gives gt_bxa a strobe one cycle after every apply, and gt_bxa notes the strobes from the capture that ends the run on. A strobe in the capture cycle itself stands for an apply in the cycle before, which the ports place after a capture in phase 1. It is noted only with a nonzero ``BX_OFFSET``. With ``BX_OFFSET`` 0 that capture is the BC0-tagged crossing of the apply and has read the old delays, so its result is staged without the flag and waits for the next BC0 like that of a run that ends earlier in the orbit. When an apply has passed, the delay write carries ``bxa_csr_delay_apply`` and gt_csr loads the delays into the active and last-applied copies and the configuration register with the write. gt_csr does the same for a write in the apply cycle or the cycle after it, which the flag cannot cover because the strobe is a cycle late. The delays reach the ring at ``C + 9``, the read of the earliest BC0-tagged crossing (``BX_OFFSET`` 0 and a capture phase of 1 or more), so the trigger path changes at that crossing as if the delays had been staged in time. Only the active copies read over APB change later than the apply cycle, by up to nine cycles, and ``HIST_STATUS.APPLIED`` is then set together with ``DONE``. A run that ends earlier in the orbit stages its delays before the apply as usual.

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

Transverse-energy sums
~~~~~~~~~~~~~~~~~~~~~~

gt_met forms ``EX`` and ``EY`` with 16 multipliers, eight for each component, shared over four cycles of the crossing. The towers are taken in four groups of eight (towers ``8g`` to ``8g + 7`` in group ``g``), one group per cycle. Each group passes two levels of an adder tree, and a three-input add puts its two halves into the crossing sum. The sums leave at ``C + 25`` and reach gt_ttx at ``C + 26``, the last cycle that the lane snapshot at ``C + 27`` accepts. Every stage holds one 16 x 12 multiply or one carry chain of at most 33 bits, the three-input add with a carry-save step in front of its chain. The table gives the cycles in which the registers of each stage hold the crossing.

.. list-table::
   :header-rows: 1
   :widths: 10 18 72

   * - Stage
     - Cycle
     - Work
   * - 1
     - C + 17
     - tower Et, error bits and crossing tag registered, held for the four product cycles
   * - 2
     - C + 18 to C + 21
     - products of group ``g`` at ``C + 18 + g``, each zero unless ``Et > MET_MIN``, the compare running beside the multiply; the error bit and the saturation bits of the towers over all 32 towers at ``C + 18``
   * - 3
     - C + 19 to C + 22
     - four sums of two products per component
   * - 4
     - C + 20 to C + 23
     - two sums of four products
   * - 5
     - C + 21 to C + 24
     - crossing sum, loaded with half a step plus group 0 at ``C + 21`` and accumulating groups 1 to 3
   * - 6
     - C + 25
     - arithmetic shift, clamp to 24 bits, saturation bits, zeros while disabled, sums out

A one-hot step register that follows the valid of the energies selects the group at each multiplier input and loads each stage. Sharing relies on aligned crossings being at least eight cycles apart, which the capture guarantees, and the checker asserts it. Half a step, ``2**(MET_SHIFT - 1)`` or zero, is loaded into the crossing sum in place of the sum so far, so rounding costs no add of its own. The threshold and coefficient copies are taken as the BC0-tagged crossing enters stage 1. The shift and enable copies are taken as it enters stage 4 at ``C + 20``, for the half step and the final shift, when the crossing ahead has already left stage 6.

Two forms were synthesized alone at the slow corner with the synthesis step of ``make pnr-unit PNR_UNIT=met`` (``syn/gt_top.sdc`` with 550 ps held back for the layout, slack reported against the SDC as written). The parallel form registers all 64 products at ``C + 18`` and adds each component in a five-level tree, with half a step in the last add, which puts its sums out at ``C + 24``. It is commit 0b41bd9 of this history.

.. list-table::
   :header-rows: 1

   * - Form
     - Multipliers
     - Cells
     - Area (um2)
     - Registers
     - Worst setup slack
     - Sums out
   * - parallel
     - 64
     - 39,955
     - 5,783.7
     - 5,285
     - +340.1 ps
     - C + 24
   * - shared over four cycles (kept)
     - 16
     - 15,593
     - 2,249.4
     - 2,350
     - +495.2 ps
     - C + 25

The shared form is kept. It meets the clock and the snapshot with 61% fewer cells, because it holds 16 products and a two-level tree instead of 64 products and a five-level tree. Sharing over eight cycles would put the sums out at ``C + 28``, three cycles after the last that the snapshot takes. The layout of the unit was not run.

Readout path
------------

An L1A reads the latency buffer in phase 2 of its own crossing, and the record is decoded two cycles later. The decoded record enters the L1A FIFO, and a normal event opens a slot, which is broadcast to every readout input and to the event builder together with its flags and the zero-suppression and channel-timing settings. Each readout input parses its link, matches packets to its open slots, suppresses channels as the packet streams past, and writes kept channels into its derandomizer. When a link closes a slot, it reports the kept sum and channel counts to the event builder.

A block builder starts a slot once its eight links have closed it. It reads the kept channels from the derandomizers, writes the block into its block FIFO behind a working pointer, and publishes the block only after the filter has decided the event. A reject rewinds the working pointer. The output handler follows the descriptor stream of gt_l1b in L1A order, which includes empty, lost and flushed events, and merges the header, trigger block, flag block, candidate block and the four published blocks into one fragment with a CRC-32 trailer.

The inputs of the event builder come from registers of the sending units, except the meta word and the derandomizer read grant, which gt_rin forms in the cycle of the request. The descriptor register of gt_l1b holds the head of the output order of its own cycle. It is loaded from the head that the run queue and the L1A FIFO will have after the commands of the cycle, a pop included, so the next descriptor is shown in the cycle after a pop. The L1A FIFO RAM has a single port, and the commit of each L1A's record takes it for one cycle. The entries after a shown entry of the FIFO (from the head when none is shown) are read ahead into a stage of two registers. The RAM gives read data only in the cycle after the read, so every read is taken into the stage in that cycle, behind the entries already there, and the descriptor register loads only from the older register of the stage. A read in flight counts as one of the two entries. The stage reads the next committed entry in every cycle without a commit in which it has room or the descriptor register takes an entry from it. An entry committed at the head of the output order, with the FIFO otherwise empty, is shown four cycles after its commit. A run of two-beat fragments takes one entry every two cycles, so a commit costs the stage at most the one read it displaces, and the entry after a popped one is in the stage when the pop comes. The output handler sends a header beat in the cycle it takes the descriptor (or the decision of a normal event), so two-beat fragments leave back to back. A resync turns the head into a flushed descriptor at once and the register one cycle later. The output handler takes no descriptor in a resync cycle, and a pop in that cycle belongs to a fragment whose header has already been presented. A readout input sends its close valid straight from the close register, so a close registered in the cycle before a resync reaches the event builder in the resync cycle, and the slot table drops it there.

The event builder keeps one channel-timing bit per slot, set from the broadcast when ``TIME_CFG.MODE`` is not 0 and written on the same edge at which the readout inputs open the slot. Every close of the slot therefore comes after it. A builder copies the bit with the link results when it starts the slot. With the bit set, the block header and the eight tower words are followed by the eight timing words, taken from the late masks of the link results, and the block length counts them. The lead words are 9 words without timing and 17 with it. Both end one word into a beat, and the timing words add exactly two beats. A block that starts on an odd beat holds the tail beat of the block before it in front of its lead words, and the row accumulator is three rows (24 words) deep to take the 21 words of that case. The filter reads the bit of the slot as it decides and queues it with the decision. The slot can be released and opened again before its fragment is sent, so the output handler takes the bit from the decision queue and never from the slot.

Calibration events
~~~~~~~~~~~~~~~~~~

The calibration sequencer decides which crossing is the calibration crossing and whether its L1A came, and the latency buffer follows that decision from registers of the sequencer. ``gt_cal`` sends ``gt_cal_crossing_t`` to ``gt_l1b``, and every bit of it leaves a register:

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Field
     - Meaning
   * - ``begins``
     - the registered compare of the pending record: a crossing that starts in this cycle is the calibration crossing
   * - ``open``
     - set in the cycle after the start of the calibration crossing when no L1A came with that start
   * - ``word``
     - step, pulse and amplitude of the pending record

``gt_l1b`` forms the mark of each cycle with its own ``xing_start``. It takes ``begins`` at a crossing start and ``open`` in any other cycle, and an L1A in a marked cycle is a calibration event. ``open`` is set only in the cycle after a crossing start. That cycle is the decision cycle of the sequencer, unless a resync begins another crossing there, and then ``xing_start`` selects ``begins`` instead. The mark is therefore the one that the sequencer counts as taken or missed from the same two registers, in every case, a resync strobe away from phase 0 included. No input of ``gt_cal`` reaches ``gt_l1b`` in the same cycle, and the port check of ``make pnr`` times this connection like the others between units. The sequencer keeps the decision because a crossing-count match in the latency buffer would have to repeat its rules for a crossing cut by a resync, a firing with ``DELAY`` 1 and the first L1A only. A crossing-start signal registered in ``gt_tcd`` would have to be known a cycle ahead, which a resync strobe is not. The checker ``gt_top_cal_chk``, bound to ``gt_top``, asserts that in every calibration crossing the latency buffer pulses exactly one outcome or the sequencer one missed pulse, never both.

The latency buffer copies the mark (``gt_cal_mark_t``, the calibration bit with the step, pulse and amplitude of the firing) into the waiting L1A and from there into its L1A FIFO entry. The mark of every other L1A is zero, and lost and flushed descriptors never carry one. The slot table holds a calibration bit per slot. When a calibration slot is broadcast, ``CAL_CFG.ZS_MODE`` takes the place of ``ZS_CFG.MODE`` and the channel-timing mode is 0, both chosen in the cycle that fires the broadcast, so the readout inputs treat the slot as any other. In the cycle after a marked L1A the latency buffer pulses its outcome to the sequencer, refused when the event is empty or lost.

The event builder keeps a calibration bit per slot beside the timing bit, written from the same broadcast. The filter clears the reject of a calibration event and forms its status bits as usual. The output handler sets header status bit 12 from the descriptor mark in normal and empty fragments and places the calibration word in word 3 of flag-block beat 1. Because a calibration slot has timing off, its fragment carries version 1.

Channel timing in the readout inputs
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each readout input forms ``S`` and ``W`` of every channel while its pairs stream past, and decides the channel in a fixed pipeline that starts when the last pair of the channel is in the token register (stage s1). The running peak and the threshold compare are formed in s1. A complete channel then enters the decision pipeline with its slot, its channel-buffer entry and a bit that marks channel 0 of the packet, and leaves it five cycles later.

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Stage
     - Work
   * - s1
     - running peak, threshold compare, write of the pair into the channel buffer, entry into the decision pipeline
   * - s2
     - pair register, subtraction of ``P`` and clamp at zero for both samples
   * - s3
     - accumulation of ``S`` and ``W``, restarted by pair 0 of a channel
   * - s4
     - the products ``TLO x S`` and ``THI x S`` (8 x 19 bits), and ``S > A``
   * - s5
     - compare of both products with ``32 x W``, giving the out-of-window bit
   * - s6
     - retire: derandomizer write, kept sum and counts, kept and late mask bits

The pedestal is read in s2 and not in s1, because the first data pair of a packet reaches s1 in the same cycle as the tag word is matched, so the slot and its pedestal are known only one cycle later. To keep the decision five cycles behind s1, the pair weights are not given a stage of their own. Pair ``j`` holds samples ``2j`` and ``2j + 1``. For ``j`` of 1 and 2 the weight ``2j`` is a shift by ``j``, so ``W`` takes both amplitudes of the pair shifted and the high amplitude once more, and pair 0 adds only its high amplitude. The three terms of ``S`` and the four terms of ``W`` are compressed in carry-save form and end in one carry-propagate add each, which is shorter than the multiply of s4. ``S`` is held in 19 bits and ``W`` in 20, one bit more than :doc:`interface` needs, so that a sample with bit 15 set still sums exactly.

Whether a channel is judged and whether it may be dropped are settled in s1 and kept beside its samples. Both come from two bits per slot that the slot table resolves for its link at the broadcast: the judge bit (timing mode and suppression mode both not off) and the drop bit (suppress mode, with the flag LOW in selective mode or not FORCED in global mode). The channel is judged when the judge bit is set and its peak exceeds its threshold, and it is droppable when the drop bit is set and its force-mask bit is clear. At s6 a judged channel whose out-of-window bit is set is late, and a late droppable channel is dropped. A channel is written to the derandomizer when the threshold rule keeps it and it is not dropped. The write is formed from registers only, so the read grant that it blocks stays off the window compare.

The channel buffer has three entries, each with the six samples, the peak, the channel number and the keep, forced, judged and droppable bits. Entries are taken in turn on every last pair, across packets and without a reset at a packet start. Channel ``c`` is decided five cycles after its last pair, when the buffer holds ``c``, all of ``c + 1`` and the first pair of ``c + 2``, and the first pair of ``c + 3`` comes two cycles after that at the earliest. The derandomizer entry, its 8 x 32 entries and its rate of at most one write every third cycle are unchanged.

The kept sum, the forced and other counts and the count of late channels are accumulated as decisions retire, and restart with channel 0 of a packet. The decisions of one packet have all retired three cycles after its trailer is applied, and the first decision of the next packet retires eight cycles after it at the earliest, so the sums of two packets never mix. The kept and late masks are kept per slot and set bit by bit as decisions retire. A close with an error or a timeout empties both masks of its slot, and a broadcast empties them for the new event.

Slot states
^^^^^^^^^^^

A packet leaves the set of open slots when it ends, but its slot is closed only when its last decision has retired. A good trailer therefore moves the slot to ``ENDED``, which takes part in no match and no timeout.

.. list-table::
   :header-rows: 1
   :widths: 14 56 30

   * - State
     - Event
     - Next state
   * - ``FREE``
     - slot broadcast
     - ``OPEN``
   * - ``OPEN``
     - matching tag word with a good length field
     - ``FILLING``
   * - ``OPEN``
     - a younger open slot matched, the timeout, or a matching tag word with a bad length field
     - ``CLOSED`` missing, timed out or in error
   * - ``FILLING``
     - trailer with a good length and CRC
     - ``ENDED``
   * - ``FILLING``
     - the timeout, a header marker, a trailer marker before word 77, a word 77 without the marker, or a CRC mismatch
     - ``CLOSED`` timed out or in error, and the slot's decisions in s2 to s5 are dropped
   * - ``ENDED``
     - no decision of the slot left in s2 to s5
     - ``CLOSED`` normally, with the sums of its packet
   * - ``CLOSED``
     - release of the oldest slot
     - ``FREE``
   * - any
     - resync
     - ``FREE``, with the decision pipeline emptied

A decision in s6 retires in its cycle even when its slot is closed early in that cycle, and the close then empties the masks. An ``ENDED`` slot closes in the cycle that its last decision retires, which is at most two cycles after it enters ``ENDED``. Only one slot can be ``ENDED`` at a time, and only one slot is ever ``FILLING``.

A closed slot waits in the close queue, so the close reaches the event builder two cycles after the slot is closed. Counted from the trailer on the link, a normal close comes 8 cycles later when the trailer follows the last data word at once, 7 cycles later after one idle cycle and 6 cycles later after two or more. The last decision of a packet retires 7 cycles after its last data word is on the link. ``RL_COUNT_E.LISTED`` receives the late count of a normal close in the cycle of the close.

The flops that channel timing adds to each readout input are listed below, 1,098 in all or 35,136 for the 32 links. The settings of eight slots are the largest part. A single slot-indexed copy of ``P``, ``A``, ``TLO`` and ``THI`` beside the slot ring, read by slot index, would save 400 flops per link, at the cost of routing the 400 bits of that copy to every link.

.. list-table::
   :header-rows: 1
   :widths: 60 20

   * - Part
     - Flops
   * - timing settings of eight slots (``P``, ``A``, ``TLO``, ``THI``, 50 bits)
     - 400
   * - late masks of eight slots
     - 200
   * - channel buffer growth (three entries with their channel fields, less the old single entry)
     - 260
   * - pair, amplitude, accumulator and product registers of s2 to s6
     - 187
   * - decision pipeline (valid, first, slot and entry in s2 to s6), buffer index
     - 37
   * - judge and drop bits of eight slots, third state bit of eight slots
     - 24
   * - late counts in the sums, the result register and the close register, less the old kept mask of the sums
     - -10

Latency buffer
~~~~~~~~~~~~~~

The record of a crossing is kept in three parts, and each part has a column of ``fakeram7_256x256`` macros behind the RAM wrapper. A column is 1,024 rows deep, one row per crossing index, so every 256 bits of its width take four macros. A part is encoded as it arrives, held in a staging register and written in the next cycle, and the candidate part waits for the transverse-energy sums of its crossing as well. Cycles count from the capture cycle ``C`` as in `Trigger path timing`_, and ``D`` is the halo deadline in crossings.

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
     - C + 23 from gt_clu, sums at C + 26 from gt_met
     - C + 27
   * - flag
     - 3
     - 216
     - 4
     - C + 21 + 8 D
     - C + 22 + 8 D

Every crossing reads all three columns at the same row in phase 2. A write that falls on that cycle waits one cycle, which a staged part can afford because the next part of its kind comes eight cycles later. Each column therefore sees one write and one read per crossing and never two accesses in a cycle. Writes of different parts may share a cycle because they use different macros. The checker bound to ``gt_l1b_lbuf`` asserts the single access for every column.

The candidate part holds candidates 0 to 3 in word 0, candidates 4 to 7 in word 1, and the count, the upper six bits of the crossing tag and the transverse-energy sums (``gt_met_sums_t``) in word 2:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Word 2 data bits
     - Content
   * - 3:0
     - candidate count
   * - 9:4
     - stamp, bits 15:10 of the crossing tag
   * - 33:10
     - ``ey``
   * - 57:34
     - ``ex``
   * - 58, 59, 60, 61
     - ``saturated_y``, ``saturated_x``, ``error``, ``enable``
   * - 63:62
     - zero

The part is written in the cycle after both the candidates and the sums of its crossing have arrived, so it follows whichever comes later, and it does not depend on the three cycles between them. The sums are encoded on their own when they arrive, and their code word is added (XOR) to word 2 of the candidates at the write. This gives the right check bits because the code is linear and the two halves of word 2 never share a bit, and it keeps both encoders at the inputs. With the feature disabled the sums and their code word are zero, so every row is written as before. With the wait for the read phase the part is written by C + 28, at least ``8 D - 6`` cycles before the flags of its crossing. ``INJECT.WORD`` chooses the word of the candidate part that an injection flips, and the primitive and flag parts always take it in word 0. The smallest legal latency waits for the flag part and therefore also finds the candidate part, and the checker asserts that a read which finds the flag part of a crossing in its row also finds the candidate part there.

Each row has a valid bit per part, cleared by reset and set in the cycle after the write. The three parts are decoded side by side two cycles after the read, each with its own count of corrected words, double-error check and stamp check. A bad candidate part therefore replaces only the candidates and sums of the event, by count 0, zero positions and zero sums. Each bad part counts once, and a record whose crossing was never read is committed with all three parts stale. A waiting L1A takes its record as never read only when the lookup of a later crossing arrives. The lookup of a crossing that a resync cut short can still arrive after the L1A of the new crossing, and it is ignored for that L1A.

An L1A FIFO entry is a ``gt_frag_desc_t`` of 858 bits. The event number, type, bunch, orbit, slot and renumbered mark take 75 bits, the calibration mark 24 and the record 759, of which the candidates and sums take 186 (count, eight positions, the 52 bits of the sums and the two candidate status bits). The 64 entries fill four ``fakeram7_64x256`` side by side (1,024 bits), one macro more than the entry would need without the candidates and sums.

Output handler
~~~~~~~~~~~~~~

The output handler sends a normal fragment as the header, the four beats of the trigger block, the two beats of the flag block and the two beats of the candidate block, then the four published blocks and the trailer. The header and the trigger, flag and candidate blocks are formed from the descriptor and the filter decision. The candidate block has a fixed length, so the header length of a normal fragment is 10 beats plus the four block lengths. The candidate count and positions, and the two sum words in words 1 and 2 of the first candidate beat, are those of the record as the latency buffer decoded it, which already holds count 0, zero positions and zero sums for a bad part. Header word 1 carries format version 2 in a normal fragment whose decision has the timing bit set and version 1 in every other fragment, and the candidate status bits and the enable bit of the sums (status bit 13) go into every normal, empty and rejected header. The resync truncation, the trailer length and the CRC-32 treat the candidate beats as any other beat. The candidate block does not pass through the block FIFOs and adds nothing to the levels seen by the throttle.

Calibration sequencer
---------------------

``gt_cal`` is a short pipeline on the timing broadcast. It acts once per crossing, in the cycle in which ``tcd_timing`` shows phase 2, which is phase 3 at the ports because the broadcast runs one cycle behind them. Cycle numbers below count from the strobe ``S`` of a crossing at the ports.

.. list-table::
   :header-rows: 1
   :widths: 10 12 78

   * - Cycle
     - Broadcast phase
     - Work
   * - S + 1
     - 0
     - the timing unit takes the strobe and raises the shadow apply of a BC0
   * - S + 2
     - 1
     - new bunch, crossing count and commands in the broadcast, new settings of a BC0 at ``gt_cal``. Registered compares: bunch with 0, bunch with ``FIRE_BUNCH``, ``FIRE_BUNCH`` with ``N``, ``DELAY`` and ``PERIOD`` at most 1, ``DELAY - 1`` and ``PERIOD - 1``, the settings of the current step, the ECR seen before the crossing, and a register of phase 1 that gives the decision cycle. First cycle of the calibration mark
   * - S + 3
     - 2
     - decision: start or stop, the pending calibration crossing, the due firing and the schedule advance. Second cycle of the mark
   * - S + 4
     - 3
     - ``tp_valid_o``, ``tp_amplitude_o``, ``tp_tower_mask_o``, the counter pulses and the status leave their registers

Every decision input is a register or a bit of the broadcast, and each stage holds one compare or one counter. The decision cycle comes from the phase-1 register, cancelled by ``xing_start`` when a resync begins a crossing there, so no phase compare lies on the decision path. The advance compares ``pulse + 1`` with the step's ``COUNT`` from a register that holds ``pulse + 1``, and ``step + 1`` with ``STEPS`` from a 4-bit register that holds ``step + 1``, so neither compare follows an incrementer. A ``COUNT`` of 0 needs no clamp because ``pulse + 1`` is never below 1, and a ``STEPS`` above 8 ends the pass through bit 3 of ``step + 1``. The orbit countdown is loaded with ``PERIOD - 1`` at the first crossing of a firing orbit and counts down at every other bunch-0 crossing. A flag set beside it at zero marks the next bunch-0 crossing as a firing orbit, so the zero compare runs a stage ahead.

The firing loads the test-pulse registers at the decision edge, so the pulse is high in cycle ``S + 4``, phase 4 at the ports. The settings applied at a BC0 reach ``gt_cal`` at ``S + 2``, through the register of ``gt_csr`` that follows the apply, so the compares of that cycle already use them. ``csr_timing_cfg`` must therefore be the copy of the register block, not the copy delayed for the timing unit, or ``N`` applied at a BC0 would reach the compare with ``FIRE_BUNCH`` one crossing late.

The pending record holds the step, the pulse number and the crossing count ``F + DELAY - 1`` of the crossing before the calibration crossing. Its amplitude and mask are those of the port registers, which no other firing can load while a record is pending. The record is compared with the broadcast count in every cycle, and the registered result is high through the crossing before the calibration crossing. It leaves the unit as ``begins``, and a register of the first cycle of the calibration crossing, cleared by an L1A, leaves as ``open``. ``gt_l1b`` picks one of the two with ``xing_start`` (see `Calibration events`_). A firing with ``DELAY`` 1 sets the compare register directly, because a resync can begin the next crossing in the cycle after the decision. The calibration crossing is decided in the cycle after its start even when a resync begins a new crossing in that cycle, so a record is always freed.

A start or stop pulse is held in a command register until the next decision. The start pulse also clears the ECR flag, and an ECR or resync broadcast after the pulse sets it. The flag is sampled at each crossing start, so an ECR in the crossing's own first cycle does not count for that crossing. The start crossing must follow the decision that took the start.

.. list-table::
   :header-rows: 1
   :widths: 40 12 48

   * - Registers
     - Bits
     - Content
   * - command, ECR flag and its sample
     - 4
     - start or stop waiting for the decision
   * - stage compares and clamps
     - 23
     - bunch, ``FIRE_BUNCH`` and ``N`` compares, ``DELAY - 1``, ``PERIOD - 1``, the two ``at most 1`` bits
   * - current step
     - 52
     - amplitude, count and tower mask of the current step
   * - run state and firing orbit
     - 6
     - decision cycle, armed, running, last firing made, done, firing orbit
   * - orbit countdown
     - 9
     - count and its zero flag
   * - schedule
     - 39
     - step and ``step + 1``, pulse and ``pulse + 1``, pass count
   * - pending record
     - 28
     - pending bit, step, pulse, crossing count before the calibration crossing
   * - calibration mark
     - 3
     - compare result, first-cycle and open-mark registers
   * - test pulse and counter pulses
     - 51
     - ``tp_valid_o``, amplitude, mask and six counter pulses

The unit has 215 flops in the RTL, all with an asynchronous reset. Synthesis of the unit alone keeps 212 of them, because flops with the same input, such as the fired pulse and ``tp_valid_o``, are merged, and gives 1,025 cells. Its layout estimate meets the 2,604 ps clock with 130 ps to spare, with the unit's ports timed as top-level ports. The latest path runs from ``xing_start`` of the broadcast through the decision to the enable of the pass count.

Local-DAQ port
--------------

``gt_ldq`` copies selected fragments from the event output to the local port. It sees the main stream only through a register of the beats transferred (``m_axis_tvalid`` and ``m_axis_tready`` high), the same signals that the spy buffer taps, and it drives nothing back, so the event builder and the throttle do not depend on it. It never sees a resync. A cut fragment reaches it as a short fragment whose trailer comes early.

The unit is split into the tap register and the RAM in ``gt_ldq``, the selection and accounting in ``gt_ldq_admit``, the pair writer in ``gt_ldq_writer`` and the reader in ``gt_ldq_reader``. The buffer is ``gt_ram_sp`` of 512 words of 256 bits, two ``fakeram7_256x256`` one above the other. A word holds a pair of beats, beat ``2j`` in the low half, and 512 pairs of end bits in flops record whether the pair ends a fragment in its low or its high beat. Every fragment starts in a new pair.

Cycle numbers count from the transfer of a beat on the main port in cycle ``T``.

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Cycle
     - Work
   * - T + 1
     - The beat is in the tap register. A header is decided with the settings, the write pulse and the fill of this cycle. A beat of an admitted copy enters the pair writer, and the beat that ends a pair (an odd beat, or a trailer) closes it.
   * - T + 2
     - ``ldq_csr_copied`` or ``ldq_csr_dropped`` pulses for a header, and the reservation is in the fill. The closed pair waits for a write slot, at most two pairs waiting.
   * - T + 3
     - The unused reservation of a cut copy has left the fill, for a trailer transferred in ``T``.
   * - T + 4
     - Latest cycle in which a pair closed at ``T + 1`` is written.
   * - T + 6 or T + 7
     - Word 0 of the pair at the local port, when nothing is ahead of it and ``ldq_axis_tready`` is high, for a pair whose last beat was transferred in ``T``.

Selection and admission
~~~~~~~~~~~~~~~~~~~~~~~

The prescale count runs down from ``PRESCALE - 1`` to zero, so a physics normal fragment is picked by a compare with zero and no remainder is formed. A physics normal header loads ``PRESCALE - 1`` (0 for a prescale of 0 or 1) when the count is zero or a write pulse comes with it, and counts down by one otherwise. A write pulse without such a header sets the count to zero. The pulse of a write in the decision cycle therefore restarts the count before that header, as ``csr_ldq_cfg_write`` comes one cycle after the APB access completes and the tap register delays the header by the same cycle. Types 5 to 7 are never selected.

The fill and the room (512 pairs less the fill) are kept as two counters of pairs. The fill is always even in beats, so a header of ``L`` beats fits when ``L`` is at most twice the room, which is one compare with no round-up before it. An admitted header adds ``ceil(L / 2)`` pairs, a pair released on the port takes one away in the cycle after its last word is taken, and the cycle after a trailer the pairs that the copy reserved but never began leave as well. The three changes meet in one 10-bit adder per counter. A countdown loaded with ``ceil(L / 2) - 1`` at the header and lowered at each even beat of the copy gives the pairs left at the trailer. ``ldq_csr_fill`` is the fill counter in beats and ``ldq_csr_copied`` and ``ldq_csr_dropped`` are registers, so ``gt_csr`` keeps the high-water mark and the counters from registers only.

Pair writer
~~~~~~~~~~~

The even beat of a pair waits in a 128-bit register for its partner. The odd beat, or a trailer in the even position, closes the pair into one of two waiting entries, which hold the 256 bits and the two end bits until the pair is written. A pair closed by a trailer alone is written with the trailer in both halves, and the high half is never sent.

Writes and reads alternate on the single port. A read may take only an odd cycle, and a write takes every even cycle and every odd cycle that no read takes. With strict alternation a pair closed early by a trailer would cost half a write slot that never comes back, and back-to-back fragments of odd length, which the output handler sends without a gap, would fill any number of waiting entries. Pairs close at most twice in three cycles, because a trailer alone in a pair follows a full pair and a header needs its second beat, and the reader takes at most one read slot in four cycles once it runs, because a pair gives at least four words. Two waiting entries are therefore enough, and the checker of ``gt_ldq_writer`` asserts this limit and the write by ``T + 4`` in every simulation. Pairs are written in order, so the write address is a counter of the pairs written.

Reader
~~~~~~

The reader reads pair after pair up to the pairs written, so no RAM word written before reset or never written reaches the port. Read data of the macros is valid in the cycle after the read only, so every pair read is taken in that cycle. The 256-bit next-pair register loads the RAM output in every such cycle, and the current-pair register takes the RAM output directly when it is empty or sends its last word in that cycle, and the next-pair register otherwise. A read is made only while the next-pair register holds no pair, and the pair's end bits are registered at the read. Because reads fall in odd cycles only, the register is always free in the cycle after a read. The current-pair register sends its words, low beat first and word 0 of each beat first, into the port register through an eight-way multiplexer. A pair whose low beat is a trailer ends after word 3. The port register loads whenever it is empty or its word is taken, and the current-pair register loads the next pair in the same cycle as its last word moves on, so the port sends one word every cycle across pairs and fragments while ``ldq_axis_tready`` is high. After the current-pair register takes a pair, the next read comes within two cycles and its data is in the next-pair register from the fourth cycle, which is the earliest cycle in which the four words of the shortest pair have left, so the prefetch stays ahead.

A pair is released when the port register holds its last word and ``ldq_axis_tready`` is high. That release reaches the fill counters through one AND gate and the carry input of their adders, which is the only path from a port input into the accounting.

Timing
~~~~~~

Every stage is one compare, one count or one multiplexer: the header decision is the compare of ``L`` with the room beside the prescale compare with zero, the counters take one 10-bit add, the end bits are read through a 512-way multiplexer into a register at the read, the current-pair register takes the RAM output or the next-pair register through a two-way multiplexer, and the port word is one eight-way multiplexer from the current-pair register. ``ldq_axis_tready`` drives the load enables of the port and current-pair registers, about 290 flops. The next-pair register loads on the registered read alone, so the port input does not reach its enables.

Synthesis of the unit alone gives 9,052 cells, 2,176 of them flops, beside the two macros. Its layout estimate meets the 2,604 ps clock with 147 ps to spare, with the unit's ports timed as top-level ports, and the latest path runs from ``ldq_axis_tready`` to the load enable of the current-pair register.

Shadow hold
-----------

gt_csr gates the apply of gt_tcd with ``CTRL.SHADOW_HOLD`` as stored, so a write of ``CTRL`` that completes in the apply cycle acts from the next BC0. The gated apply loads the active and last-applied copies and the configuration register, and its registered copy is the apply strobe of gt_bxa, which sets ``HIST_STATUS.APPLIED`` from it. No other unit sees the apply. Units copy their settings from the configuration register when the BC0-tagged crossing reaches them, and while the hold is set that register keeps the values in use, so every tagged crossing copies the same settings again. Staged words, auto-align delays included, stay in the staging copies, and the first BC0 after the hold is cleared loads them all in one cycle. The scrubber and error injection act on the active copies as usual while the hold is set.

Local-DAQ registers
-------------------

``LDQ_CFG`` is a shadowed word that is applied at its write. The write that completes in cycle ``W`` loads the staging, active and last-applied copies and the configuration register at the end of ``W``, so ``csr_ldq_cfg`` carries the new value from ``W + 1``. A write has priority over the BC0 apply and over a repair of the word in the same cycle, and the hold does not gate it, so the apply at BC0 only loads the value again. Parity, scrub and injection treat the word like any other shadowed word. ``gt_csr_shadow`` finds such words in the constant ``SHADOW_APPLY_WRITE`` of the register package. ``csr_ldq_cfg_write`` is registered from the write decode and is high in ``W + 1`` only, whatever the strobes, because gt_ldq restarts its prescale count on every write.

``gt_csr_ldq`` holds ``LDQ_STATUS`` and the two counters. The fill and the copied and dropped pulses of gt_ldq are registered at the block edge like every other event, and ``FILL`` reads the registered fill. The high-water register compares the fill at the port, so it is never below ``FILL`` except in the cycle after a write of ``LDQ_STATUS`` has cleared it. ``LDQ_COPIED`` and ``LDQ_DROPPED`` are 32-bit saturating counters whose clear wins over a count, and the registered drop pulse sets ``IRQ_STATUS.LDQ_DROP`` two cycles after the pulse at the port.

Changes from the plan
---------------------

The plan was followed with these changes, each reflected in :doc:`interface`:

* The primitive part of a latency-buffer record did not fit its seven SECDED words with the classes and error bits in it. The classes, tower error bits and missing-halo bits are stored in the flag part, which has room for them, and are written with the flags at the halo deadline.
* The ASAP7 kit names the 256 x 128 macro ``fakeram_256x128``, without the 7 of the other macros. The derandomizers and the spy buffer use it.
* A strobe carrying resync is accepted at any phase and redefines phase 0, so the block can recover from a shifted strobe without a reset.
* A wrap of the bunch counter without BC0 raises out-of-sync and increments the orbit count, so a lost BC0 cannot leave the orbit number wrong.
* The parity scrubber repairs an active word from a copy of the last applied value, never from the staging copy, so a staged but unapplied setting never becomes active early.
* Every shadowed word reaches the logic through a register of ``gt_csr`` that takes the last applied copy while the active word's parity is bad, so a unit that copies a setting before the scrubber reaches the word still takes the right value. The apply loads that register together with the active copy, so no setting reaches a unit later than before.
* An event with a link closed as missing, timed out or in error always passes the readout energy filter and is marked incomplete, so one bad link cannot discard an event.
* Lost and flushed events are kept as runs of consecutive event numbers, and a new run starts wherever the numbering breaks, so every L1A keeps its own number across resyncs and event-counter resets.
* A stored halo word is emptied by the lookup that uses it, so a silent neighbour is not taken for one that is on time an orbit later.
* Incoming halo words are buffered by crossing count rather than by bunch stamp. Each stamp is placed at the crossing nearest to the tile's newest out word, using the orbit length, so the bunches on either side of an orbit wrap never share a ring entry and an orbit length that is not a multiple of 16 costs no on-time word.
* The calibration crossing is decided in its phase 3 at the ports, so only the L1A of a strobe at phase 0 or 1 of that crossing reaches the latency buffer in time to be marked. An L1A of a later misplaced strobe is a physics event.
* A crossing that a resync strobe cuts short before its phase 3 still decides a pending calibration crossing, so a record can never wait 65,536 crossings for its count to come round, but it fires nothing and does not count as the start of an orbit.
* The local-DAQ buffer lends an odd cycle that no read takes to a waiting pair, because writes on even cycles alone cannot keep up with back-to-back fragments of odd length.
* The macros give read data only in the cycle after the read, so the L1A FIFO read-ahead and the local-DAQ reader, which the plan let keep an entry at the RAM output, take every read into registers of their own in that cycle. An entry written into an empty L1A FIFO read-ahead reaches the descriptor register 4 cycles after its commit.
* Every register access takes one wait state, not only reads of the spy buffer. The address is latched in the setup phase and decoded in the wait state, because the read mux over all register blocks did not fit behind the input delay of ``paddr`` in one cycle.
