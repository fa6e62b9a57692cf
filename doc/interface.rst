Giau-TRC interface specification
================================

Giau-TRC concentrates the trigger and readout data of one tile of 4 x 8 calorimeter towers. Tower ``t`` (0 to 31) sits at row ``t / 8`` and column ``t % 8``. Row 0 is the north edge of the tile and column 0 its west edge. Each tower has one trigger link (link ``t``), carrying five 14-bit strip sums per bunch crossing, and one readout link (link ``t``), carrying 25 crystal channels of six 16-bit samples per accepted event.

The trigger path turns the 160 strips into 32 trigger primitives, four quadrant sums, a total energy with three window bits, up to eight electron and photon candidates and the selective-readout classes, and sends them on three trigger output lanes at a fixed latency. The readout path keeps the trigger record of every crossing in a latency buffer. On a Level-1 accept (L1A) it collects one packet from each readout link, zero-suppresses it according to the selective-readout flags, filters the event on its readout energy and emits exactly one fragment per L1A on a 128-bit AXI4-Stream.

This document specifies everything that is visible at the ports and registers. The reference model and the tests are written from it.

Conventions
-----------

All arithmetic on unsigned fields is exact unless saturation or clamping is stated. ``clamp(x, lo, hi)`` limits ``x`` to the closed range. "Exceeds" and "above" mean strictly greater. Bit ``k`` of a field is its bit of weight ``2**k``. A 32-bit word is written ``{a, b}`` with ``a`` in the high bits, in the usual SystemVerilog concatenation order.

CRC-16 is CRC-16-CCITT with polynomial 0x1021, initial value 0xFFFF, no reflection and no final XOR (the CRC-16/IBM-3740 parameter set, check value 0x29B1 for the ASCII string ``123456789``). Each 32-bit word is fed most significant bit first. CRC-32 is the zlib CRC-32 (``zlib.crc32``).

Clock, reset and crossings
--------------------------

There is one clock, ``clk``, at 384 MHz. A bunch crossing is exactly 8 cycles. ``rst_n`` is an asynchronous active-low reset whose release is synchronized internally, so logic leaves reset on the second rising edge of ``clk`` after ``rst_n`` rises.

While reset is asserted and in the cycle it is released, no port accepts a transfer: ``pready``, ``m_axis_tvalid``, ``ldq_axis_tvalid`` and both trigger lane valids are low, and the link, halo and fast-command inputs are ignored. Reset clears every control state, counter, FIFO pointer, slot and histogram run, and returns every register to its reset value. RAM contents are not cleared. A RAM word that has not been written since reset never reaches an output or a decision (see `Latency buffer`_). There is one clock domain, so reset of the whole block is the only reset.

The first fast-command strobe after reset starts crossing 0 at phase 0. From then on the phase counter runs 0 to 7 freely, and a crossing begins at every phase 0. Each crossing has a bunch count, an orbit count and a 16-bit crossing count (incremented by one per crossing, wrapping). These hold from the first cycle of the crossing to its last. The rules that change them are in `Timing and fast commands`_.

Top-level ports
---------------

.. list-table::
   :header-rows: 1
   :widths: 28 10 8 54

   * - Port
     - Width
     - Dir
     - Meaning
   * - ``clk``
     - 1
     - in
     - core clock, 384 MHz
   * - ``rst_n``
     - 1
     - in
     - asynchronous active-low reset
   * - ``tl_data_i``
     - 32 x 32
     - in
     - trigger link words, link ``i`` in bits ``[32i+31:32i]``
   * - ``tl_valid_i``
     - 32
     - in
     - one bit per trigger link, word present this cycle
   * - ``rl_data_i``
     - 32 x 32
     - in
     - readout link words, link ``i`` in bits ``[32i+31:32i]``
   * - ``rl_valid_i``
     - 32
     - in
     - one bit per readout link
   * - ``fc_cmd_i``
     - 4
     - in
     - fast-command word, sampled with ``fc_strobe_i``
   * - ``fc_strobe_i``
     - 1
     - in
     - command strobe, once per crossing
   * - ``halo_<d>_in_valid_i``
     - 1
     - in
     - halo word present, ``<d>`` is one of n, ne, e, se, s, sw, w, nw
   * - ``halo_<d>_in_stamp_i``
     - 12
     - in
     - bunch count of the halo word
   * - ``halo_<d>_in_edge_i``
     - 8, 4 or 1
     - in
     - edge bits (8 for n and s, 4 for e and w, 1 for corners)
   * - ``halo_<d>_out_valid_o``
     - 1
     - out
     - this tile's halo word for neighbour ``<d>``
   * - ``halo_<d>_out_stamp_o``
     - 12
     - out
     - bunch count of the crossing
   * - ``halo_<d>_out_edge_o``
     - 8, 4 or 1
     - out
     - high-interest bits of this tile's edge towers
   * - ``tt_data_o``
     - 3 x 32
     - out
     - trigger output lanes, lane ``k`` in bits ``[32k+31:32k]``
   * - ``tt_valid_o``
     - 2
     - out
     - word valid of all three lanes, both bits equal
   * - ``m_axis_tdata``
     - 128
     - out
     - event fragment beat
   * - ``m_axis_tkeep``
     - 16
     - out
     - always 0xFFFF while ``m_axis_tvalid`` is high
   * - ``m_axis_tlast``
     - 1
     - out
     - last beat of a fragment
   * - ``m_axis_tvalid``
     - 1
     - out
     - beat valid
   * - ``m_axis_tready``
     - 1
     - in
     - downstream ready
   * - ``throttle_o``
     - 3
     - out
     - throttle state (`Throttle`_)
   * - ``psel``, ``penable``, ``pwrite``
     - 1
     - in
     - APB4 control
   * - ``paddr``
     - 16
     - in
     - APB4 byte address
   * - ``pwdata``
     - 32
     - in
     - APB4 write data
   * - ``pstrb``
     - 4
     - in
     - APB4 byte strobes
   * - ``pprot``
     - 3
     - in
     - APB4 protection, ignored
   * - ``prdata``
     - 32
     - out
     - APB4 read data
   * - ``pready``
     - 1
     - out
     - APB4 ready
   * - ``pslverr``
     - 1
     - out
     - APB4 error
   * - ``irq_o``
     - 1
     - out
     - interrupt, level, high while any enabled status bit is set
   * - ``tp_valid_o``
     - 1
     - out
     - test pulse, high for one cycle in a firing crossing (`Calibration sequencer`_), reset 0
   * - ``tp_amplitude_o``
     - 12
     - out
     - pulse amplitude of the latest firing, held until the next one, reset 0
   * - ``tp_tower_mask_o``
     - 32
     - out
     - towers whose front ends inject, tower ``t`` in bit ``t``, of the latest firing, held until the next one, reset 0
   * - ``ldq_axis_tdata``
     - 32
     - out
     - local-DAQ word (`Local-DAQ port`_)
   * - ``ldq_axis_tlast``
     - 1
     - out
     - last word of a fragment
   * - ``ldq_axis_tvalid``
     - 1
     - out
     - word valid
   * - ``ldq_axis_tready``
     - 1
     - in
     - local DAQ ready

The stream holds ``m_axis_tdata``, ``m_axis_tkeep`` and ``m_axis_tlast`` stable while ``m_axis_tvalid`` is high and ``m_axis_tready`` is low, and never lowers ``m_axis_tvalid`` before the beat is taken. The local-DAQ stream follows the same rules for ``ldq_axis_tdata`` and ``ldq_axis_tlast``.

``tp_valid_o`` is high in the fourth cycle after the strobe of the firing crossing at the ports (phase 4 at the ports), and ``tp_amplitude_o`` and ``tp_tower_mask_o`` take the values of the firing in that same cycle. All three come straight from registers.

Timing and fast commands
------------------------

The fast-command word is sampled in the cycle of ``fc_strobe_i``:

.. list-table::
   :header-rows: 1

   * - Bit
     - Command
   * - 0
     - L1A
   * - 1
     - BC0
   * - 2
     - resync
   * - 3
     - event-counter reset (ECR)

A strobe belongs to the crossing that begins in its cycle. A strobe is expected at phase 0 of every crossing. A strobe at another phase that does not carry resync, or phase 0 without a strobe, raises out-of-sync (``OOS_CAUSE.STROBE_PHASE`` or ``OOS_CAUSE.STROBE_MISSING``). The L1A, resync and ECR of a misplaced strobe are executed in the crossing in progress. Its BC0 is ignored, because that crossing already has its bunch count. A crossing without a strobe has no commands.

A strobe that carries resync is accepted at any phase and redefines phase 0, so the timing can be recovered after the timing receiver relocks. The crossing then in progress is cut short, and the strobe begins a new crossing. The trigger path skips the capture of any crossing that would begin less than 8 cycles after the previous capture, so one crossing may have no trigger output frame and no latency-buffer record. An L1A that later reads that record finds it stale (see `Latency buffer`_). The phase shift also moves the trigger output frames by the same number of cycles.

Bunch and orbit counts change at the start of every crossing except the first after reset, which has bunch 0, orbit 0 and crossing count 0. With ``N`` the applied orbit length (register ``ORBIT_LEN``, 64 to 4,096) and ``b`` the previous bunch count:

* A crossing whose strobe carries BC0 has bunch count 0. If the timing has been synchronized by an earlier BC0 and ``b`` is not ``N - 1``, out-of-sync is raised (``OOS_CAUSE.BC0_EARLY``).
* A crossing without BC0 has bunch count ``b + 1``, or 0 when ``b`` is ``N - 1``. If the timing is synchronized and the count wraps to 0 without BC0, out-of-sync is raised (``OOS_CAUSE.BC0_MISSING``).
* The orbit count increments at every crossing whose bunch count is 0, whether reached by BC0 or by the wrap.
* The first BC0 after reset synchronizes the timing and raises nothing.

Out-of-sync sets the throttle to ``OUT_OF_SYNC`` until the next resync. ``STATUS.RUNNING`` is set once the first strobe has arrived and ``STATUS.SYNCED`` once the first BC0 has.

Shadowed registers are applied in the cycle after the strobe of a crossing carrying BC0 (see `Registers`_). The trigger path applies them on the aligned crossing that carries BC0, as described in `Configuration changes at BC0`_.

Trigger links
-------------

Each trigger link delivers at most one 32-bit word per cycle, with ``tl_valid_i`` high. Words with valid low are ignored and do not count. A frame is 8 consecutive valid words:

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Word
     - Content
   * - 0
     - header: ``{8'hBC, 11'b0, bc0, bunch[11:0]}``
   * - 1 to 5
     - strip ``k = word - 1`` in bits ``[13:0]``, other bits zero
   * - 6
     - reserved, zero
   * - 7
     - ``{16'b0, crc[15:0]}``, the CRC-16 of words 0 to 6

A frame is good when word 0 carries the marker 0xBC in bits ``[31:24]`` and the CRC-16 of words 0 to 6 equals bits ``[15:0]`` of word 7. The marker bits are zero in every other word, so any word can be tested as a header. Bits that the table shows as zero are not checked beyond the CRC.

Framing is defined on the valid words of a link, numbered from reset. The frame ending at word ``k`` is words ``k - 7`` to ``k``, and its position is ``k mod 8``. The receiver evaluates the frame ending at every word, so every position is tested at once.

* The hunter keeps a count of consecutive good frames for each of the 8 positions. A good frame at a position adds one, saturating at 3, and a bad frame sets it to 0.
* An unlocked link locks on a good frame after which its position's count is 3, a saturated count included. That frame is delivered as good.
* A locked link delivers a record for every frame at its locked position. A good frame resets the consecutive bad count. A bad frame gives zero strips with the error flag and adds one to the consecutive bad count. When that count reaches ``LRX_CFG.UNLOCK_COUNT`` (1 to 15, 0 acts as 1), the link unlocks, and that bad frame's record carries both the error and unlocked flags.
* While locked, a good frame at another position after which that position's count is 3 moves the lock there at once, and that frame is delivered as good. With two framings good at once the lock therefore moves on every frame. A word slip therefore recovers on the third clean frame, whatever the unlock count.
* An unlocked link presents a record with zero strips, bunch 0 and the unlocked flag.

A record carries the five strips, the header's bunch count and BC0 flag, the error flag and the unlocked flag. A frame at the locked position completes its record two cycles after its word 7 arrives. Every bad frame at the locked position counts in the link's ``BAD_FRAMES`` counter, and every unlock counts in ``LOCK_LOSSES``, sets the link's bit in ``LRX_LOCK_LOST`` and raises ``IRQ_STATUS.LOCK_LOST``. ``LRX_LOCKED`` shows the lock state of every link.

Alignment
---------

Once per crossing, in the cycle whose phase equals ``TIMING_CFG.CAPTURE_PHASE``, the newest record of every link is captured. The newest record includes one that completes in the capture cycle. A locked link that has delivered no new record since the previous capture is captured again with its previous record. This is the capture of crossing ``X``, where ``X`` is the crossing count of the capture cycle. Capture starts in the first crossing after reset. A capture is made only 8 or more cycles after the previous one, so lowering ``CAPTURE_PHASE`` at an apply leaves one crossing without a capture, and raising it never gives a crossing two.

Each link has a delay ``d`` of 0 to 15 crossings (registers ``LINK_DELAY0`` to ``LINK_DELAY3``). The aligned crossing of capture ``X`` takes, for every link, the record captured ``d`` captures earlier. Captures before the first after reset give an unlocked record. The aligned crossing carries:

* the tag crossing count ``X``,
* the aligned bunch count ``B = (bunch(X) - TIMING_CFG.BX_OFFSET) mod N``,
* the BC0 tag, set when ``B`` is 0,
* for every link, the five strips and a link flag that is set when the record is in error or unlocked or has a bunch mismatch.

A link has a bunch mismatch when its record is neither in error nor unlocked and its bunch count differs from ``B``. A mismatch keeps the strips as received, sets the link flag and counts in the link's ``MISMATCHES`` counter.

Histogram alignment
~~~~~~~~~~~~~~~~~~~

A histogram run measures the phase of every link from an orbit gap. It starts on the first BC0 whose strobe comes no earlier than two cycles before the write of ``CMD.HIST_START`` completes, and lasts ``HIST_CFG.ORBITS`` orbits (1 to 255, 0 acts as 1). ``HIST_STATUS.BUSY`` is set from the write until the run ends. A run ends nine cycles after the capture that ends it, when ``DONE`` is set and its delays are staged, and a write before then abandons it.

The window has ``W = min(256, N)`` positions. The window index of a capture is ``i = (bunch(X) - HIST_CFG.WINDOW_START) mod N``, and the capture is inside the window when ``i < W``. A link's captured record (before its delay) is occupied when any of its strips exceeds ``HIST_GAP.OCC_LEVEL`` and the record is neither in error nor unlocked. For every capture inside the window, every link's count at index ``i`` is updated. In the first orbit of the run the count is set to 0 or 1. In later orbits one is added if occupied, saturating at 255. The run counts orbits from its starting BC0 by the orbit count. Pass ``k`` of the run starts at window index 0 in orbit ``O0 + k`` and continues past BC0 when the window crosses it, so a bunch below ``WINDOW_START mod N`` belongs to the pass of the previous orbit. ``DONE`` and ``APPLIED`` clear on every write of ``CMD.HIST_START``, and ``APPLIED`` is then set only for the delays of a later run. Delays that a run staged before the write stay staged, and the next BC0 applies them as any staged word. A write during a run abandons that run at the command, and the new run starts at a BC0 as above. ``DONE`` then stays clear and ``BUSY`` set until the new run ends, the phases of the previous run stay readable until then, and the abandoned run stages no delays.

During the last orbit of the run each link has a gap detector that sees its updated counts in window order. A position is near empty when its count is at most ``HIST_GAP.NEAR_EMPTY``. The link's phase is the first window index ``i`` at which a position that is not near empty follows at least ``HIST_GAP.GAP_LEN`` consecutive near-empty positions, all within this orbit's window pass. A link with no such index has no gap and sets its bit in ``HIST_NO_GAP``. Phases are readable in ``HIST_PHASE0`` to ``HIST_PHASE7`` once ``HIST_STATUS.DONE`` is set, which also raises ``IRQ_STATUS.HIST_DONE``.

When ``HIST_CFG.AUTO_ALIGN`` is set, the run computes ``P``, the largest phase among links with a gap, and gives each such link the delay ``P - phase``. A link whose new delay would exceed 15 sets its bit in ``HIST_OUT_OF_RANGE`` (only with auto-align) and keeps its active delay. All 32 delays, the kept ones included, are written to the staging copies of ``LINK_DELAY0`` to ``LINK_DELAY3``, which replaces any value that software staged, and applied at the first BC0 whose apply is not earlier than the capture that ends the run, when ``HIST_STATUS.APPLIED`` is set. An apply in the cycle of that capture counts when ``BX_OFFSET`` is at least 1, and one in an earlier cycle of the same crossing does not. The delays are staged nine cycles after that capture. When the apply comes before them, which happens only for a window that ends within a crossing of BC0, they are loaded into the active copies together with the staging write, at most nine cycles after the apply cycle, and ``APPLIED`` is set together with ``DONE``. Either way they take effect from the BC0-tagged aligned crossing of that BC0.

With a window that ends at bunch 0 and ``CAPTURE_PHASE`` 1, the capture that ends the run is in the apply cycle of its own BC0. With ``BX_OFFSET`` of 1 or more the BC0-tagged aligned crossing of that BC0, ``BX_OFFSET`` crossings later, is the first to use the new delays. With ``BX_OFFSET`` 0 the capture that ends the run is itself the BC0-tagged aligned crossing and has taken the old delays, which is why that apply does not count. The delays are then written to the staging copies only, nine cycles after that capture. ``DONE`` is set, while ``APPLIED`` stays clear and the active copies keep the old delays. The apply of the next BC0, one orbit later, loads the staging copies into the active copies and sets ``APPLIED``, and the delays take effect from the BC0-tagged aligned crossing of that BC0, which is its capture in the apply cycle. A write to ``LINK_DELAY0`` to ``LINK_DELAY3`` between the staging write and that apply changes the staged bytes that it writes, as for any staged word, and the apply loads the result and sets ``APPLIED`` all the same.

The histogram RAM is not cleared. The first orbit of a run writes without reading, so no count from before the run is used.

Test pulses fired in the orbit gap would split the run of near-empty positions. ``HIST_MASK`` therefore names a window of bunch positions in which a capture counts as not occupied. A capture with bunch count ``bunch(X)`` is masked when ``HIST_MASK.ENABLE`` is set and ``(bunch(X) - HIST_MASK.START) mod N < HIST_MASK.LENGTH``. Its counts are then updated as for a record with no strip above ``OCC_LEVEL``, for every link. ``HIST_MASK`` is shadowed, and each capture uses the value active in its cycle. With ``ENABLE`` clear the histogram is as above.

Primitive generator
-------------------

The primitive generator works on the aligned crossing. Raw strip ``r = 5 * link + k`` is strip ``k`` of a link, and its flag is the link flag. Slot ``s`` (0 to 159) takes raw strip ``STRIP_MAP[s]``. A map entry of 160 or more gives the slot a zero sample and no flag. The map resets to ``STRIP_MAP[s] = s``. Tower ``t`` owns slots ``5t`` to ``5t + 4`` in order.

Each slot keeps its own history of input samples ``x[n]`` and filtered values ``f[n]``, where ``n`` counts aligned crossings. Reset clears the history to zero. The FIR output is:

.. code-block:: text

   y[n] = sum(tap[i] * x[n - i] for i in 0..5)      (tap[5] is taken as 0 in 5-tap mode)
   f[n] = clamp(y[n] >> TPG_CFG.SHIFT, 0, 65535)     (arithmetic shift of the signed sum)

Taps are signed 10-bit two's-complement values. ``f`` equals ``scipy.signal.lfilter(taps, [1], x)`` shifted and clamped. The peak finder gives:

.. code-block:: text

   p[n] = f[n - 1]   if f[n - 1] > f[n - 2] and f[n - 1] >= f[n]
   p[n] = 0          otherwise

so the primitive of crossing ``n`` reports the peak of crossing ``n - 1``. This one-crossing offset is part of the definition, as the FIR's own delay is.

For tower ``t`` with peaks ``p0`` to ``p4`` of its slots:

* ``Et = min(65535, p0 + p1 + p2 + p3 + p4)``.
* The tower is in error at crossing ``n`` when any of its slots had its flag set in any of crossings ``n - 7`` to ``n``.
* ``best = max(p0 + p1, p1 + p2, p2 + p3, p3 + p4)``. The fine-grain bit is set when ``Et > TPG_FG_MIN`` and ``256 * best < TPG_CFG.FG_RATIO * Et``. A ratio of 230 stands for 0.90.
* The compressed energy uses the 16 segments of ``SEGMENT_A`` and ``SEGMENT_B`` (index 0 to 15). Segment ``j`` is the largest index with ``START[j] <= Et``. If no segment qualifies, the result is 0. Otherwise ``cet = min(255, BASE[j] + (((Et - START[j]) * SLOPE[j]) >> 8))``.

The primitive of a tower is ``cet`` (8 bits) and the fine-grain bit. The reset table is ``START[j] = 4096 j``, ``BASE[j] = 16 j`` and ``SLOPE[j] = 1``, which gives ``cet = Et >> 8``.

Total energy
------------

The quadrant sums add the linear ``Et`` of eight towers each:

.. list-table::
   :header-rows: 1

   * - Quadrant
     - Towers
   * - 0
     - rows 0 and 1, columns 0 to 3 (towers 0 to 3 and 8 to 11)
   * - 1
     - rows 0 and 1, columns 4 to 7 (towers 4 to 7 and 12 to 15)
   * - 2
     - rows 2 and 3, columns 0 to 3 (towers 16 to 19 and 24 to 27)
   * - 3
     - rows 2 and 3, columns 4 to 7 (towers 20 to 23 and 28 to 31)

Each quadrant sum is 19 bits. The total is ``clamp(q0 + q1 + q2 + q3 - TET_OFFSET, 0, 2**21 - 1)``, where ``TET_OFFSET`` is a signed 22-bit value. The window bits are ``above_min = total > TET_MIN``, ``above_max = total > TET_MAX`` and ``in_window = above_min and not above_max``.

Cluster finder
--------------

The cluster finder looks for electron and photon candidates in every aligned crossing. Its inputs are the linear ``Et``, the tower error bits and the fine-grain bits that the primitive generator forms for that crossing, and towers outside the tile count as ``Et`` 0. The neighbours of tower (r, c) are the in-tile towers at most one row and one column away. Those before it are (r - 1, c - 1), (r - 1, c), (r - 1, c + 1) and (r, c - 1), and those after it are (r, c + 1), (r + 1, c - 1), (r + 1, c) and (r + 1, c + 1).

Tower ``t`` is a seed when ``Et[t] > CLU_SEED`` and ``Et[t]`` is greater than the ``Et`` of every neighbour before it and not less than the ``Et`` of every neighbour after it. Of two equal neighbours only the one with the lower index can be a seed. No two seeds are neighbours, so a tile holds at most eight seeds.

For a seed at (r, c):

* ``E`` is the sum of the ``Et`` of the seed and its in-tile neighbours, at full width (20 bits).
* The energy is 255 when any tower of the in-tile 3 x 3 has ``Et`` 65,535, and ``min(255, E >> CLU_CFG.SHIFT)`` otherwise.
* The core is the largest of the four 2 x 2 sums that contain the seed, over rows ``{r - 1, r}`` or ``{r, r + 1}`` and columns ``{c - 1, c}`` or ``{c, c + 1}``.
* The isolation bit is set when the seed is not on the tile edge (it lies in row 1 or 2 and in column 1 to 6) and ``256 * (E - core) < CLU_CFG.ISO_FRAC * E``. A seed on the edge always has isolation 0, because part of its 3 x 3 lies in another tile.
* The error bit is set when any tower of the in-tile 3 x 3 is in error.
* The fine-grain bit is that of the seed tower.

A candidate is the 16-bit word ``{tower[4:0], fine_grain, isolation, error, energy[7:0]}``. The candidates of a crossing fill positions 0 to ``count - 1`` of eight positions in ascending tower order, where ``count`` (0 to 8) is the number of seeds. Unused positions are zero.

``CLU_SEED`` and ``CLU_CFG`` are trigger-path settings and change at the BC0-tagged crossing (`Configuration changes at BC0`_). With ``CLU_SEED`` at 65,535 no tower is a seed.

Transverse-energy sums
----------------------

The tile forms the two components of its transverse energy in every aligned crossing, so the downstream trigger can add the components of every tile and form the missing transverse energy. The inputs are the linear ``Et`` and the tower error bits that the primitive generator forms for that crossing. Each tower ``t`` has two signed 12-bit coefficients, ``CX[t]`` and ``CY[t]`` (``MET_COEF[t]``), with 10 fraction bits, so 1,024 stands for 1.0 and the range is -2.0 to 2047/1024. Software loads them with the cosine and sine of the tower's azimuth, times an energy scale where one is wanted.

A tower takes part when ``Et[t] > MET_CFG.MIN``. With ``s = MET_CFG.SHIFT``:

.. code-block:: text

   SX = sum(CX[t] * Et[t] for every tower t that takes part)     (exact, signed)
   RX = SX + 2**(s - 1) if s > 0, else SX
   EX = clamp(RX >> s, -2**23, 2**23 - 1)                          (arithmetic shift)

and ``EY`` likewise with ``CY``. Adding half a step before the shift rounds to nearest, with exact halves rounded up (towards positive values). The sums carry four bits:

* ``saturated_x`` is set when the clamp of ``EX`` acted, or when a tower that takes part has ``CX[t]`` not zero and ``Et[t]`` 65,535, because the true energy of a saturated tower is unknown. ``saturated_y`` likewise for ``EY``.
* ``error`` is set when any tower whose ``CX[t]`` or ``CY[t]`` is not zero is in error, whatever its ``Et``. A tower with both coefficients zero never sets it.
* ``enable`` is ``MET_CFG.ENABLE``.

While ``MET_CFG.ENABLE`` is clear, ``EX``, ``EY`` and all four bits are zero, and so is every output word that carries them. ``MET_COEF`` and ``MET_CFG`` are trigger-path settings and change at the BC0-tagged crossing (`Configuration changes at BC0`_).

The sum word of a component is ``{enable, error, saturated, 5'b0, E[23:0]}``, with ``E`` in two's complement. It is sent on lane 2 and kept in the fragment.

Trigger output
--------------

Each lane sends 8 words per aligned crossing, one per cycle, while ``tt_valid_o`` is high. All three lanes send their word ``w`` in the same cycle. Lanes 0 and 1 carry the primitives and sums:

.. list-table::
   :header-rows: 1
   :widths: 8 46 46

   * - Word
     - Lane 0
     - Lane 1
   * - 0 to 3
     - ``cet`` of towers ``4w`` to ``4w + 3``, tower ``4w + j`` in bits ``[8j+7:8j]``
     - ``cet`` of towers ``16 + 4w`` to ``16 + 4w + 3``, same packing
   * - 4
     - fine-grain bits, tower ``t`` in bit ``t``
     - ``{11'b0, total[20:0]}``
   * - 5
     - ``{bc0_tag, bunch[11:0], q0[18:0]}``
     - ``{13'b0, q2[18:0]}``
   * - 6
     - ``{in_window, above_max, above_min, 10'b0, q1[18:0]}``
     - ``{13'b0, q3[18:0]}``
   * - 7
     - ``{tower_error[15:0], crc[15:0]}``
     - ``{tower_error[31:16], crc[15:0]}``

Lane 2 carries the candidates of the same aligned crossing:

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Word
     - Lane 2
   * - 0
     - ``{bc0_tag, bunch[11:0], 15'b0, count[3:0]}``
   * - 1 to 4
     - candidate ``2(w - 1)`` in bits ``[15:0]`` and candidate ``2(w - 1) + 1`` in bits ``[31:16]``
   * - 5
     - sum word of ``EX``, ``{enable, error, saturated_x, 5'b0, EX[23:0]}``
   * - 6
     - sum word of ``EY``, ``{enable, error, saturated_y, 5'b0, EY[23:0]}``
   * - 7
     - ``{16'b0, crc[15:0]}``

Each lane's CRC-16 covers its words 0 to 6 followed by the 16 bits ``[31:16]`` of its word 7, most significant bit first. The bunch count and BC0 tag are those of the aligned crossing.

Latency
~~~~~~~

Word 0 of the output frame of capture ``X`` leaves exactly 30 cycles after the capture cycle. A frame completes its record two cycles after its last word, so for a link at delay 0 whose last word of crossing ``n`` arrives two cycles before the capture, the first output word leaves 32 cycles after that last word. The latency is the same for all three lanes and holds on every crossing, with bad frames, unlock and mismatch included. After reset, output frames start with the first capture, and ``tt_valid_o`` is high for 8 cycles of every crossing from then on, except across a resync phase shift.

Configuration changes at BC0
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The trigger-path settings (``LINK_DELAY*``, ``TPG_*``, ``STRIP_MAP*``, ``SEGMENT_A*``, ``SEGMENT_B*``, ``TET_*``, ``CLU_*``, ``MET_*``, ``SRP_THR*``) take effect for the whole aligned crossing that carries the BC0 tag and for every later one, so no crossing mixes old and new values. The aligned crossing with the BC0 tag follows the crossing that applied the shadow copies by ``BX_OFFSET`` crossings, and ``BX_OFFSET`` must stay below the orbit length minus 8. With ``CAPTURE_PHASE`` 0 the capture of the BC0 crossing comes before the apply, so ``BX_OFFSET`` must then be at least 1. The filter histories are kept across a change.

Selective readout
-----------------

Each tower is classed from its ``Et`` against its own thresholds in ``SRP_THR0`` to ``SRP_THR31``: high when ``Et > HIGH``, medium when ``Et > LOW`` and not high, low otherwise. A tower in error is treated as high interest. Its class is still formed from ``Et`` alone, and its error shows in its error bit and in the FORCED flags around it.

The high-interest set ``H`` holds the high towers and the towers in error. The halo ports extend the tile with virtual towers around it:

.. list-table::
   :header-rows: 1

   * - Port
     - Edge bits
     - Out bit ``k`` is set when
     - In bit ``k`` stands for position
   * - n
     - 8
     - tower (0, k) is in ``H``
     - (-1, k)
   * - s
     - 8
     - tower (3, k) is in ``H``
     - (4, k)
   * - e
     - 4
     - tower (k, 7) is in ``H``
     - (k, 8)
   * - w
     - 4
     - tower (k, 0) is in ``H``
     - (k, -1)
   * - ne
     - 1
     - tower (0, 7) is in ``H``
     - (-1, 8)
   * - se
     - 1
     - tower (3, 7) is in ``H``
     - (4, 8)
   * - sw
     - 1
     - tower (3, 0) is in ``H``
     - (4, -1)
   * - nw
     - 1
     - tower (0, 0) is in ``H``
     - (-1, -1)

Positions are (row, column). Every out port sends one word per aligned crossing, with ``valid`` high for one cycle, ``stamp`` equal to the aligned bunch count and the edge bits. All eight out ports send in the same cycle, a fixed number of cycles after the capture.

An in port keeps its words in a ring of 16 entries that follows the crossing count, so the words on either side of an orbit wrap never share an entry, whatever the orbit length. A word with stamp ``s`` is placed relative to the newest out word sent no later than the cycle after the word arrives, with tag ``X`` and aligned bunch count ``b``. The word goes to entry ``(X + d) mod 16``, where ``d`` is ``s - b``, less ``N`` when ``s - b`` is at least ``N - floor(N / 2)``, and plus ``N`` when ``s - b`` is below ``-floor(N / 2)``. This is the entry of the crossing that the stamp names, taken within half an orbit of the newest out word. Until the first out word after reset, the entry is ``s mod 16``. Each entry keeps the newest word placed in it. A stored word is emptied by the lookup that finds it on time, or else by the second lookup of its entry after it arrived, so a neighbour that stops sending is never taken for one that is on time an orbit later.

The halo of the aligned crossing with tag ``X`` and bunch count ``B`` is looked up ``SRP_CFG.HALO_DEADLINE`` crossings (1 to 15, 0 acts as 1) after the tile's own out words for that crossing are sent, in the same cycle of the crossing. The port's halo is on time when the word in entry ``X mod 16`` has stamp ``B`` and arrived before the lookup cycle. Otherwise the halo is missing, which counts in the port's ``HALO_COUNT``, sets its bit in ``HALO_MISSING`` and raises ``IRQ_STATUS.HALO_MISSING``. A port whose bit in ``SRP_CFG.HALO_ENABLE`` is clear contributes nothing and is never missing. After ``HALO_DEADLINE`` is lowered, crossings whose lookup cycle has already passed get no flag part, so an L1A that reads them finds a stale flag part and forces every flag. After ``HALO_DEADLINE`` is raised, a crossing not yet looked up is looked up at the new deadline, so every crossing is looked up once.

A word for crossing ``X`` that arrives after the lookup of crossing ``X - 16`` and before its own lookup is therefore on time unless a later word is placed in its entry. A word outside that window shares its entry with the word of crossing ``X - 16`` or ``X + 16``, and one of the two halos can be missing. Either way readout is widened and never narrowed.

A tower's 3 x 3 neighbourhood holds the positions at most one row and one column away. The flag of tower (r, c) is the first that applies:

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Flag
     - Rule
   * - FORCED (3)
     - a tower in error lies in its 3 x 3, or an enabled port with a missing halo has any position in its 3 x 3
   * - HIGH_NB (2)
     - a high tower lies in its 3 x 3, or an on-time halo bit of an enabled port is set at a position in its 3 x 3
   * - MEDIUM (1)
     - the tower is medium
   * - LOW (0)
     - otherwise

A missing halo on port n thus forces the whole of row 0, and one on a corner port forces the corner tower. LOW towers are read at the normal zero-suppression threshold. MEDIUM, HIGH_NB and FORCED towers are read at the minimal threshold.

Latency buffer
--------------

The latency buffer keeps, for every aligned crossing, a record at index ``X mod 1024``, where ``X`` is the crossing's tag. The primitive part holds the 32 primitives, the quadrant sums, the total, the window bits, the aligned bunch count and BC0 tag. The flag part holds the 32 flags, the 32 classes, the 32 tower error bits and the missing-halo bits, and is written after the halo deadline. The candidate part holds the candidate count and the eight candidate positions of the cluster finder in codewords 0 and 1, and the transverse-energy sums with their four bits in codeword 2. Each part is protected by (72, 64) SECDED words and carries the upper six bits of ``X`` as a stamp. A valid bit per row and part is cleared by reset and set by the write.

An L1A in crossing ``C`` reads the record of tag ``C - L1B_LATENCY`` (modulo 2**16). ``L1B_LATENCY`` may range from ``HALO_DEADLINE + 4`` to 960. A shorter latency can read records that are not yet written. Each part is then found or reported stale on its own, depending on the latency and ``CAPTURE_PHASE``. Each part is decoded on its own:

* A single-bit error is corrected and counted in ``L1B_ECC_SINGLE`` (one count per corrected word of a part that is not bad), and the header status records it.
* A double error, a row not written since reset or a stamp that differs from the expected tag makes the part bad. It counts once, in ``L1B_ECC_DOUBLE`` when any word has a double error and otherwise in ``L1B_STALE``, raises ``IRQ_STATUS.ECC_DOUBLE`` for a double error, and sets the part's bad status bit in the fragment header.
* A bad primitive part gives zeros in the trigger block, except its tower-error word, which comes from the flag part.
* A bad flag part gives every flag FORCED and every class 0 in the flag block and in zero suppression, and zero tower-error and missing-halo bits, so an error widens readout.
* A bad candidate part gives count 0, eight zero positions and two zero sum words in the candidate block, and changes no flag.

``INJECT`` flips one or two bits of codeword 0 of the next written part for tests. For the candidate part, ``INJECT.WORD`` selects codeword 0 (candidates 0 to 3), 1 (candidates 4 to 7) or 2 (the sums), and 3 flips nothing. ``BIT_A`` and ``BIT_B`` number bits 0 to 71 of the codeword. Equal values flip one bit, and a value of 72 or more flips nothing.

Events
------

Every L1A gets a 24-bit event number, the next in sequence, and exactly one fragment. An ECR sets the next event number to 0, before an L1A in the same crossing. An L1A is:

* lost when the L1A FIFO (64 entries) is full or an earlier L1A was lost since the last resync,
* normal when the throttle is ``READY`` or ``WARNING`` and one of the 8 derandomizer slots is free,
* empty otherwise.

Normal and empty events take one L1A FIFO entry, which holds the event number, type, the bunch and orbit counts of the L1A crossing, the slot of a normal event and the trigger record (all three parts) read from the latency buffer. An entry leaves the FIFO in the cycle its fragment's header beat is first presented on the stream.

The first lost L1A sets the throttle to ``FULL``, and from then on every L1A is lost until the next resync. Lost events are recorded as runs of consecutive event numbers in the order of the output, so every lost L1A still gives a lost fragment with its own number in its place. After a lost L1A an ECR is deferred to the next resync, which zeroes the event number anyway. The run structure is given in :doc:`event_protocol`.

Run queue limit
~~~~~~~~~~~~~~~

Every pending L1A belongs to one run of the run queue, which holds at most 16 runs. An L1A starts a new run when no L1A is pending or when it is the first L1A after a resync or after an ECR that was not deferred. Any other L1A joins the newest run. While the queue holds 16 runs, the throttle is ``FULL``. An L1A that needs a new run while the queue holds 16 runs, after the resync and the fragment selection of the same cycle, merges runs instead:

* if the second oldest run is flushed, the two oldest runs become one merged run and the L1A starts a new run,
* otherwise the L1A joins the newest run, which becomes a merged run.

A merge keeps one fragment per L1A in L1A order. Normal, empty and rejected fragments keep their own event numbers. A lost or flushed fragment carries the number of the fragment before it in the same run plus one (modulo ``2**24``). The first fragment taken from a run carries the number of the run's first L1A, and a merge of two runs keeps that of the older one. In a merged run a lost or flushed fragment may therefore carry another number than its L1A's own. Every fragment of a merged run that is selected for output after the merge carries header status bit 9 (renumbered), whatever its type, with one exception. A fragment whose own header beat, or that of the fragment before it, is first presented no later than 8 cycles after the strobe of the merging L1A may carry the bit or not, and then carries its own number. Every merge adds one to ``RUN_MERGES`` and raises ``IRQ_STATUS.RUN_MERGE``.

A merge needs 16 resyncs or ECRs, each followed by an L1A, while events from before the first of them are still pending, which only a stopped output allows.

Slots are allocated and released in event order, as a ring of 8. A normal event broadcasts its slot, event number, bunch count and the 32 flags of its record to every readout input. The ring index, event number and bunch of every open slot are held centrally. A slot is released when every builder has passed its event and the energy filter has decided it.

Calibration sequencer
---------------------

The calibration sequencer fires test pulses into the tile's front ends in the orbit gaps, so that the response of every channel and strip can be measured in normal running. The calibration L1A that reads a pulse out is sent by the central trigger on the fast-command input, ``CAL_FIRE.DELAY`` crossings after the firing. The central trigger and every tile run the same schedule from the same fast command, so event numbers stay those of the central system and no local L1A is ever made. The schedule depends only on the settings, the commands and the timing, never on what becomes of an event.

A sequence is a table of eight steps. Step ``j`` has a 12-bit amplitude and a pulse count in ``CAL_STEP[j]`` and a tower mask in ``CAL_MASK[j]``. A sequence runs steps 0 to ``CAL_CFG.STEPS - 1``, ``COUNT`` pulses each, once or, with ``CAL_CFG.LOOP`` set, again and again.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Setting
     - Meaning
   * - ``CAL_CFG.STEPS``
     - steps per pass, 1 to 8, 0 acts as 1 and values above 8 act as 8
   * - ``CAL_CFG.LOOP``
     - start again at step 0 after the last step
   * - ``CAL_CFG.ZS_MODE``
     - zero-suppression mode of calibration events, coded as ``ZS_CFG.MODE``
   * - ``CAL_CFG.PERIOD``
     - orbits from one firing orbit to the next, 1 to 255, 0 acts as 1
   * - ``CAL_FIRE.FIRE_BUNCH``
     - bunch count of the firing crossing
   * - ``CAL_FIRE.DELAY``
     - crossings from a firing to its calibration crossing, 1 to 1,023, 0 acts as 1
   * - ``CAL_STEP[j].AMPLITUDE``
     - pulse amplitude of step ``j``
   * - ``CAL_STEP[j].COUNT``
     - pulses of step ``j``, 1 to 255, 0 acts as 1
   * - ``CAL_MASK[j]``
     - towers that inject in step ``j``, tower ``t`` in bit ``t``

All of them are shadowed. The sequencer acts once per crossing, in phase 3 at the ports, with the active values of that cycle, which include those applied at a BC0 of the same crossing.

Start and stop
~~~~~~~~~~~~~~

``CMD.CAL_START`` arms the sequencer. It clears ``CAL_STATUS.DONE``, the step, the pulse and the pass count, and ends a sequence in progress as a stop does. An armed sequencer waits for the first ECR or resync whose strobe at the ports comes in the cycle before the write completes or later, which is the command at which the central system starts its own schedule. An ECR that is deferred after a lost L1A still counts. The sequence then starts in the first later crossing whose bunch count is 0, called the start crossing. ``CMD.CAL_STOP`` ends firing at once and disarms. A crossing already pending is still decided and still marks its L1A. A write with both bits set acts as a stop. A start or stop takes effect at the next phase 3 after its write. A stop leaves the step, the pulse number and the pass count as they are. A start or stop in the crossing that would end a single sequence ends it without setting ``DONE``.

Once started, the sequencer is running until it ends or is stopped. ECRs and resyncs change neither the schedule nor a pending crossing. A resync strobe at phase 1 or 2 at the ports cuts the crossing short for the sequencer. That crossing still decides a pending calibration crossing that it is, but it fires nothing and is not counted as the first crossing of an orbit or as the start crossing, so a resync that cuts a crossing of bunch count 0 delays the schedule by an orbit. A resync strobe at phase 3 or later at the ports does not cut the crossing short for the sequencer.

Firing
~~~~~~

The orbit of the start crossing is a firing orbit. After each firing orbit the next one begins ``PERIOD`` orbits later, with the ``PERIOD`` active at the first crossing of that firing orbit, and orbits are counted at every crossing with bunch count 0. In a firing orbit a firing is due in the crossing whose bunch count equals ``FIRE_BUNCH``. When ``FIRE_BUNCH`` is at or above the applied orbit length ``N``, the firing is instead due in the first crossing of the firing orbit, and it is skipped.

In every crossing the sequencer first decides a pending calibration crossing (below) and then handles a due firing:

* A firing is skipped when a calibration crossing is still pending or when ``FIRE_BUNCH`` is at or above ``N``. A skipped firing counts in ``CAL_COUNT_C.SKIPPED`` and changes neither the step nor the pulse.
* Otherwise the sequencer fires. ``tp_valid_o`` pulses and ``tp_amplitude_o`` and ``tp_tower_mask_o`` take the amplitude and mask of the current step. The step, the pulse number, the amplitude and the mask are latched into the pending record, together with ``DELAY``, and the firing counts in ``CAL_COUNT_A.FIRED``.
* The schedule then advances. The pulse number becomes ``pulse + 1``. When that is at least the step's ``COUNT``, the pulse number becomes 0 and the step ``step + 1``. When the step is then at least ``STEPS``, the pass ends. Both compares are "at least", so a count or ``STEPS`` lowered below the current position ends the step or the pass at the next firing instead of wrapping.
* At the end of a pass with ``LOOP`` set, the step and pulse return to 0 and ``CAL_STATUS.PASS`` adds one (modulo ``2**16``). Without ``LOOP`` the sequencer fires no more, and the sequence ends when the calibration crossing of this last firing has been decided. ``CAL_STATUS.DONE`` is then set, ``RUNNING`` cleared, and ``IRQ_STATUS.CAL_DONE`` raised.

Calibration crossings
~~~~~~~~~~~~~~~~~~~~~

The calibration crossing of a firing in crossing ``F`` is the crossing with crossing count ``F + DELAY``, counted in crossings and so possibly in a later orbit. At most one calibration crossing is pending at a time, so ``DELAY`` must not exceed ``PERIOD x N`` if no firing is to be skipped. ``DELAY`` equal to ``PERIOD x N`` works, because the calibration crossing is decided before the firing in the same crossing.

The calibration crossing is decided in its phase 3 at the ports. The first L1A of a strobe at phase 0 or 1 at the ports of that crossing is a calibration event, marked with the pending record, and the pending record is freed. An L1A of a misplaced strobe later in the crossing is a physics event. The calibration event counts in ``CAL_COUNT_A.READ_OUT`` when it becomes a normal event and in ``CAL_COUNT_B.REFUSED`` when it becomes an empty or lost event. A resync in the same crossing is applied first, so the L1A is event 0 and classified as after every resync. When no such L1A has come, the pulse counts in ``CAL_COUNT_B.MISSED`` and the pending record is freed. An L1A in any other crossing is a physics event. Nothing is fired again, and the counters and the calibration word let software find refused, missed and flushed pulses and run them again.

The front end must delay the pulse so that it appears in the data of the crossing that a calibration L1A reads. With a front-end pulse offset of ``K`` crossings, the pulse fired in crossing ``F`` appears in the trigger frames and readout samples of crossing ``F + K``, and ``DELAY`` is ``L1B_LATENCY + K``.

Calibration events
~~~~~~~~~~~~~~~~~~

A calibration event is classified as normal, empty or lost exactly as a physics event, and takes an event number and an L1A FIFO entry the same way. Its slot opens with ``CAL_CFG.ZS_MODE`` in place of ``ZS_CFG.MODE`` and with ``TIME_CFG.MODE`` 0, each taken as active in phase 3 of the crossing after the L1A crossing. The thresholds and the force mask are those of physics events. The readout energy filter never rejects a calibration event. Its fragment is a normal fragment of version 1, with header status bit 12 set and the calibration word in word 3 of flag-block beat 1. An empty calibration fragment carries status bit 12. Lost and flushed fragments are as for any other event.

The calibration word is ``{5'b0, step[2:0], pulse[7:0], 4'b0, amplitude[11:0]}`` of the pending record.

Status and counters
~~~~~~~~~~~~~~~~~~~

``CAL_STATUS`` shows ``ARMED`` from the phase 3 at which the start command takes effect until the start crossing, ``RUNNING`` from the start crossing until the sequence ends or is stopped, ``DONE`` from the end of a single sequence until the next start command, ``PENDING`` while a calibration crossing is pending, and the step and pulse number of the next firing (0 and 0 from the last firing of a single sequence on), with ``PASS``. The five counters ``FIRED``, ``READ_OUT``, ``REFUSED``, ``MISSED`` and ``SKIPPED`` are 16 bits, saturate and clear on ``CMD.COUNTER_CLEAR``. A counter clear and a counted event in the same cycle leave the counter at zero.

Readout links
-------------

A readout link delivers at most one 32-bit word per cycle with ``rl_valid_i`` high. A packet is 78 valid words:

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Word
     - Content
   * - 0
     - header: ``{8'hA5, event[23:0]}``
   * - 1
     - ``{8'h00, bunch[11:0], length[11:0]}``, length is the number of data words, 75
   * - 2 to 76
     - data word ``2 + 3c + j`` of channel ``c`` (0 to 24) holds samples ``2j`` (bits ``[15:0]``) and ``2j + 1`` (bits ``[31:16]``) for ``j`` in 0 to 2
   * - 77
     - trailer: ``{8'hDA, 8'h00, crc[15:0]}``, the CRC-16 of words 0 to 76

Front ends keep bit 15 of every sample clear, so that no data word carries a marker. A word whose bits ``[31:24]`` equal 0xA5 is a header wherever it appears. The front end sends one packet per L1A, in L1A order, including L1As that this tile made empty or lost, with the bunch count of the L1A crossing. It starts a packet no earlier than 3 crossings after the L1A crossing.

Packet checks
~~~~~~~~~~~~~

When word 1 has arrived, the event number and bunch count are compared with every open slot of the link at once. A slot is open from its broadcast until its packet ends or the link closes it. A packet ends in the cycle of its trailer, of a header marker inside it, or of a word 77 without the trailer marker. From then on its slot takes part in no match and no timeout. A packet that ends with a good trailer closes its slot normally once the last channel decision of the packet has retired (see `Channel timing`_), at most 8 cycles after the trailer, so a packet that follows at once never closes the previous slot as missing. A packet that ends in error closes its slot with that error at once, and the decisions of its channels still in flight are dropped. A timeout of a slot whose packet is in progress, and a resync, drop the decisions in flight in the same cycle, so no decision ever reaches a slot opened later.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Case
     - Outcome
   * - matches the oldest open slot
     - the packet fills that slot
   * - matches a younger open slot
     - every older open slot is closed as missing (counted in ``MISSING``), then the packet fills the matched slot
   * - matches no open slot
     - the packet is discarded, counted in ``HEADER_MISMATCH``
   * - length field not 75, trailer marker not at word 77, or a header marker inside the packet
     - the slot is closed with error and its data dropped, counted in ``LENGTH``. A header marker starts the new packet. A bad length field closes the slot when word 1 is checked, and the words up to the packet's end are discarded and not counted in ``STRAY_WORDS``
   * - CRC mismatch
     - the slot is closed with error and its data dropped, counted in ``CRC``
   * - a word that is not a header outside a packet
     - discarded, counted in ``STRAY_WORDS``
   * - slot still open ``RIN_TIMEOUT`` crossings (values below 2 act as 2) after its L1A crossing
     - closed as timed out at the start of that crossing, counted in ``TIMEOUT``

A trailer marker ends the packet where it appears, so a trailer before word 77 is a length error and the words after it are outside the packet. The rest of a packet dropped by a resync or by its slot's timeout, up to its trailer, is discarded and not counted. CRC and LENGTH count only packets that fill a slot. A packet with both a length and a CRC error counts as a length error. A packet whose trailer arrives within 4 cycles of its slot's timeout may close either way. A closed slot with any error raises ``IRQ_STATUS.READOUT_ERROR``.

Zero suppression
~~~~~~~~~~~~~~~~

The settings in force for an event (mode, thresholds and force mask) are those active in phase 3 of the crossing after its L1A crossing, when its slot is opened. The apply of a BC0 comes earlier in that crossing, so an L1A in the crossing just before a BC0 takes the values applied at that BC0. For a calibration event ``CAL_CFG.ZS_MODE`` stands in for ``ZS_CFG.MODE`` throughout this section and the next. A channel's peak is the largest of its six samples. The channel is kept when:

* ``ZS_CFG.MODE`` is 0 (off), or
* its bit in the link's ``FORCE_MASK`` is set (a forced channel), or
* the mode is 1 (global) and the peak exceeds ``ZS_THR.NORMAL``, or
* the mode is 2 or 3 (selective) and the peak exceeds ``ZS_THR.NORMAL`` for a LOW flag, ``ZS_THR.MINIMAL`` for any other flag.

For each event and link, the readout input keeps the kept mask, the late mask (see `Channel timing`_), the sum of the peaks of all kept channels, the number of forced channels and the number of other kept channels. A channel dropped by channel timing is in none of these except the late mask.

Channel timing
~~~~~~~~~~~~~~

Every readout input forms an amplitude-weighted time for the channels of an event and can flag or drop channels that are out of time (pile-up from other crossings, and spikes). The settings are ``TIME_CFG.MODE``, ``TIME_CFG.TLO``, ``TIME_CFG.THI``, ``TIME_PED.PEDESTAL`` (``P``) and ``TIME_AMP.MIN`` (``A``). They are staged and shadowed like the zero-suppression settings, and those in force for an event are the active values in phase 3 of the crossing after its L1A crossing, when its slot is opened, as for the zero-suppression settings. For a channel with samples ``s0`` to ``s5``:

.. code-block:: text

   a_i = max(s_i - P, 0)          for i = 0 to 5
   S   = a_0 + a_1 + a_2 + a_3 + a_4 + a_5
   W   = 1 a_1 + 2 a_2 + 3 a_3 + 4 a_4 + 5 a_5
   timed    = S > A
   in_time  = TLO * S <= 32 * W <= THI * S

``S`` fits 18 bits and ``W`` 19 bits. ``TLO`` and ``THI`` are in 1/32 of a sample, so a channel is in time when its mean sample index ``W / S`` lies in ``[TLO / 32, THI / 32]``. No quotient is formed, and a window with ``TLO`` above ``THI`` has every timed channel out of time. A calibration event is taken with ``TIME_CFG.MODE`` 0.

A channel is judged when ``TIME_CFG.MODE`` is not 0, ``ZS_CFG.MODE`` is not 0 and its peak exceeds the threshold of the zero-suppression rule for its tower (``ZS_THR.NORMAL`` in global mode or for a LOW flag, ``ZS_THR.MINIMAL`` for any other flag in selective mode). Its force-mask bit does not matter for judging. A judged channel that is timed and not in time is late, and its bit is set in the link's late mask. Channels that are not judged, including forced channels below the threshold and every channel with ``S`` at or below ``A``, are never late.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - ``TIME_CFG.MODE``
     - Late channel
   * - 0 (off)
     - nothing is judged and the late mask is empty
   * - 1 (flag)
     - kept, and listed in the late mask
   * - 2 or 3 (suppress)
     - dropped and listed where dropping is allowed, otherwise kept and listed

Dropping is allowed where the channel was judged at the normal threshold and nothing else holds it: the tower's flag is LOW in selective mode, or the mode is global and the tower's flag is not FORCED, and in both cases the channel's force-mask bit is clear. A channel of a MEDIUM, HIGH_NEIGHBOURHOOD or FORCED tower in selective mode is therefore never dropped by timing, so no crystal of a medium tower or of a high-interest 3 x 3 is suppressed past the minimal threshold, and a forced tower or a force-mask channel never loses a channel. A dropped channel is not written to the derandomizer and adds nothing to the kept sum, the forced count or the other count, so the readout energy filter sees only what is kept. A listed channel that was kept is in both the kept mask and the late mask, and a dropped one only in the late mask.

A link whose slot closes as missing, timed out or with an error has an empty late mask, as its kept mask is. ``RL_COUNT_E.LISTED`` adds the number of channels in the late mask of every slot that the link closes normally, saturating at 0xFFFF.

Readout energy filter
---------------------

When every link has closed a slot, the event's readout energy is:

.. code-block:: text

   E = clamp(sum of kept peaks - forced * FILTER_PEDESTAL + others * FILTER_THR_LOSS, 0, 2**28 - 1)

summed over links whose packet closed without error. The bits ``above_min = E > FILTER_MIN``, ``above_max = E > FILTER_MAX`` and ``in_window`` are formed from the active pair, which ``CMD.FILTER_LATCH`` copies from ``FILTER_MIN_STAGE`` and ``FILTER_MAX_STAGE``. An event with any link closed as missing, timed out or in error is incomplete: it always passes and its header status says so. When ``FILTER_CFG.ENABLE`` is set and a complete event that is not a calibration event is not in window, the event is rejected. A calibration event is never rejected, and its status bits 4 to 8 are formed as for any other event. Its blocks are discarded, its slot is released and a two-beat rejected fragment is sent. The decision uses the active pair at the time the last link closes, so software latches new thresholds while no event is pending or accepts either pair for events in flight. ``REJECT_COUNT`` counts every reject decision, also that of an event whose fragment a later resync turns into a flushed one.

Fragments
---------

A fragment is a sequence of 128-bit beats with ``tkeep`` 0xFFFF and ``tlast`` on its last beat. Word ``k`` of a beat occupies ``tdata[32k+31:32k]``. For the CRC-32, the bytes of a beat are taken in order ``tdata[7:0]`` first, ``tdata[127:120]`` last, so the CRC is ``zlib.crc32`` of ``b''.join(beat.to_bytes(16, 'little'))``.

Header beat:

.. list-table::
   :header-rows: 1

   * - Word
     - Content
   * - 0
     - ``{8'hF0, event[23:0]}``
   * - 1
     - ``{type[2:0], version[3:0], 13'b0, bunch[11:0]}``, bunch count of the L1A crossing
   * - 2
     - orbit count of the L1A crossing
   * - 3
     - ``{status[15:0], length[15:0]}``, length in beats including header and trailer

Types: 0 normal, 1 empty, 2 rejected, 3 lost, 4 flushed. The format version names the layout of the fragment. A normal fragment whose event has ``TIME_CFG.MODE`` not 0 in force carries version 2, and every other fragment carries version 1. Version 2 differs from version 1 only by the timing words of its data blocks. Version 0 is the earlier layout, without the candidate block and the candidate status bits.

Status bits:

.. list-table::
   :header-rows: 1

   * - Bit
     - Meaning
   * - 0
     - primitive part had a corrected single error
   * - 1
     - primitive part bad
   * - 2
     - flag part had a corrected single error
   * - 3
     - flag part bad
   * - 4
     - filter enabled when decided
   * - 5, 6, 7
     - readout energy above_min, above_max, in_window
   * - 8
     - readout energy incomplete
   * - 9
     - renumbered, the fragment belongs to a merged run (`Run queue limit`_)
   * - 10
     - candidate part had a corrected single error
   * - 11
     - candidate part bad
   * - 12
     - calibration event (`Calibration sequencer`_)
   * - 13
     - the record's transverse-energy sums have their enable bit set (`Transverse-energy sums`_), 0 when the candidate part is bad
   * - 15, 14
     - zero

Lost and flushed fragments carry bunch and orbit zero, and status zero except bit 9. Empty fragments carry their L1A's bunch and orbit, the latency-buffer status bits (0 to 3, 10, 11 and 13), bit 9 and bit 12. Rejected fragments also carry bits 4 to 8.

A normal fragment is the header, the trigger block (4 beats), the flag block (2 beats), the candidate block (2 beats), the data blocks of builders 0 to 3 and the trailer. Empty, rejected, lost and flushed fragments are the header and the trailer.

Fragments follow one another without idle cycles while ``m_axis_tready`` is high and the next fragment is ready. A lost or flushed fragment is ready as soon as the fragment before it has left, and an empty fragment once its L1A FIFO entry holds the record. A run of empty, lost or flushed fragments therefore leaves one two-beat fragment every two cycles, and the header beat of each follows the trailer of the one before in the next cycle. Records that the latency buffer writes into the L1A FIFO while such a run leaves do not slow it.

Trigger block:

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Beat
     - Content
   * - 0
     - ``cet`` of towers 0 to 15, tower ``t`` in byte ``t`` (word ``t / 4``, bits ``[8(t%4)+7:8(t%4)]``)
   * - 1
     - ``cet`` of towers 16 to 31, same packing
   * - 2
     - word 0 fine-grain bits, word 1 tower error bits, word 2 ``{in_window, above_max, above_min, 16'b0, bc0_tag, bunch[11:0]}`` of the record, word 3 ``{11'b0, total[20:0]}``
   * - 3
     - words 0 to 3 ``{13'b0, q0}`` to ``{13'b0, q3}``

Flag block:

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Beat
     - Content
   * - 0
     - words 0 and 1 the flags of towers 0 to 15 and 16 to 31 (2 bits per tower, tower ``t`` at bits ``[2(t%16)+1:2(t%16)]``), words 2 and 3 the classes packed the same way (0 low, 1 medium, 2 high)
   * - 1
     - word 0 ``{4'b0, E[27:0]}``, word 1 ``{forced[15:0], others[15:0]}`` summed over the complete links, word 2 ``{24'b0, halo_missing[7:0]}``, word 3 the calibration word of a calibration event and zero otherwise

Candidate block:

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Beat
     - Content
   * - 0
     - word 0 ``{8'hC0, 20'b0, count[3:0]}``, words 1 and 2 the sum words of ``EX`` and ``EY`` as read from the latency buffer, word 3 zero
   * - 1
     - word ``k`` holds candidate ``2k`` in bits ``[15:0]`` and candidate ``2k + 1`` in bits ``[31:16]``, as read from the latency buffer

A data block holds 32-bit words packed four to a beat, in order, the last beat padded with zero words:

* a block header ``{8'hB0 + b, beats[7:0], status[15:0]}``, where ``b`` is the builder (row), ``beats`` the block length including its header beat, and ``status`` two bits per link ``8b + j`` at bits ``[2j+1:2j]``: 0 closed normally, 1 missing, 2 timed out, 3 error,
* for each tower ``8b + j`` in order, a tower word ``{flag[1:0], ded, 4'b0, kept_mask[24:0]}``, where ``ded`` is set when a derandomizer double error was seen in one of its entries,
* in a version 2 fragment only, for each tower ``8b + j`` in order, a timing word ``{7'b0, late_mask[24:0]}``,
* the channel words, three for each kept channel (``{s1, s0}``, ``{s3, s2}``, ``{s5, s4}``), for tower ``8b`` first and within a tower in ascending channel order.

All eight tower words, and in version 2 the eight timing words, come before the first channel word, so the timing words add exactly two beats to a block. A link closed with missing, timeout or error has an empty kept mask and an empty late mask. The flag in the tower word is the one used for suppression.

Trailer beat:

.. list-table::
   :header-rows: 1

   * - Word
     - Content
   * - 0
     - CRC-32 of all preceding beats of the fragment
   * - 1
     - ``{8'hF1, 8'h00, length[15:0]}``, beats actually sent including the trailer
   * - 2
     - bit 0 truncated, other bits zero
   * - 3
     - zero

Every L1A gives exactly one fragment, in L1A order, with consecutive event numbers since the last resync or ECR.

Local-DAQ port
--------------

The local-DAQ port sends a copy of selected fragments to a local DAQ, such as a calibration or monitoring computer, on a 32-bit AXI4-Stream master port (``ldq_axis_tdata``, ``ldq_axis_tlast``, ``ldq_axis_tvalid`` and ``ldq_axis_tready``) in the core clock. The main port stays the lossless path in every run. The local port never slows it, so the main stream, the throttle and every other output are the same whatever the local port does, and a selected fragment that does not fit the local buffer is dropped whole and counted.

Every beat transferred on the main port (``m_axis_tvalid`` and ``m_axis_tready`` high) is seen by the local-DAQ logic, a trailer marked truncated included. The first beat transferred after reset and the first after each beat with ``tlast`` is a header. A copy is the fragment exactly as the main port sent it. Beat ``b`` of a fragment gives four words on the local port, word 0 (``tdata[31:0]``) first, and ``ldq_axis_tlast`` is high with word 3 of the trailer beat, so ``zlib.crc32`` of the local words in order, each taken as four little-endian bytes, up to the trailer, equals trailer word 0 as on the main port. The port has no ``tkeep``, because every word is whole.

Selection
~~~~~~~~~

``LDQ_CFG`` holds an enable, one select bit per kind of fragment and a 16-bit prescale. A fragment is a calibration fragment when header status bit 12 is set, whatever its type, and otherwise of the kind given by its type (normal, empty, rejected, lost or flushed). A normal fragment without status bit 12 is a physics normal fragment. Types 5 to 7 do not occur and are never selected, whatever their status bit 12. A fragment is selected when ``ENABLE`` is set and:

* it is a calibration fragment and ``SEL_CAL`` is set, or
* it is a physics normal fragment, ``SEL_NORMAL`` is set and ``n mod P`` is 0, where ``P`` is ``PRESCALE`` (0 acts as 1) and ``n`` is the number of physics normal fragments whose headers were transferred on the main port before this one since the later of reset and the last write of ``LDQ_CFG``, or
* it is an empty, rejected, lost or flushed fragment and the bit of its kind is set.

``n`` counts every physics normal fragment on the main port, whether the port is enabled, ``SEL_NORMAL`` set or the fragment admitted, so the selection can be reproduced from the main stream since the last write. Every write of ``LDQ_CFG`` restarts the count, whatever its data and strobes. The settings in force when the header is transferred decide for the whole fragment, so a write in the middle of a fragment never splits it. A write whose access completes in cycle ``W`` (``pready`` high) is in force, and has restarted the count, for every header transferred in cycle ``W`` or later. Clearing ``ENABLE`` stops new copies from the next header, the copy in progress is completed, and the fragments already buffered still leave the port. Setting it starts copies at the next header.

Admission and buffer
~~~~~~~~~~~~~~~~~~~~

The buffer holds 1,024 beats. A fragment is stored from an even beat position, so a fragment of ``L`` beats needs ``S = 2 ceil(L / 2)`` beats of it. The fill is the number of beats that admitted fragments hold or still reserve. A selected fragment with the length ``L`` of its header word 3 is admitted when the fill plus ``S`` is at most 1,024, and its ``S`` beats are then reserved. It is then written whole, and it adds one to ``LDQ_COPIED``. A selected fragment that does not fit is not written at all. It adds one to ``LDQ_DROPPED`` and raises ``IRQ_STATUS.LDQ_DROP``. The local port therefore never carries a partial fragment other than the copy of a main fragment truncated by a resync. The local DAQ finds a drop from ``LDQ_DROPPED`` and from the event numbers.

Beats ``2j`` and ``2j + 1`` of a fragment (beat 0 is the header) form a pair, and the pair's two beats leave the fill when the last of its words has been taken on the local port. A fragment truncated by a resync sends fewer beats than its header gives, and the part of its reservation beyond its own ``S`` for the beats actually sent leaves the fill in time for every header transferred two or more cycles after the trailer (not for a header in the cycle right after it). The decision for a header transferred in cycle ``T`` is made with the fill of cycle ``T + 1``, which counts every release of cycle ``T`` and earlier. A fragment whose ``S`` is exactly the room left is therefore admitted when the local port is stopped, and one beat more is dropped.

While ``ldq_axis_tready`` is high and a word of an admitted fragment that has reached the buffer is waiting, the port sends one word every cycle, across fragment boundaries too. A fragment may begin to leave before its trailer has been transferred on the main port. A pair whose second beat, or whose trailer alone, is transferred on the main port in cycle ``T`` is in the buffer by cycle ``T + 4``. When the buffer holds nothing ahead of a pair and ``ldq_axis_tready`` is high, word 0 of the pair is presented on the local port at most 8 cycles after the transfer of its second beat, or of its first beat alone when that is the trailer.

``LDQ_STATUS.FILL`` shows the fill and ``HIGH_WATER`` the largest fill since reset or since the last write of ``LDQ_STATUS``. A write of ``LDQ_STATUS``, of any value, clears ``HIGH_WATER``, which from the next cycle on is the largest fill seen since. ``LDQ_COPIED`` and ``LDQ_DROPPED`` are 32 bits, saturate and clear on ``CMD.COUNTER_CLEAR``. A counter clear and a counted event in the same cycle leave the counter at zero.

Resync and reset
~~~~~~~~~~~~~~~~

A resync does not clear the local buffer, because every fragment in it has already left the main port. The copy of a fragment truncated on the main port is truncated identically, and the flushed fragments after it are selected by ``SEL_FLUSHED``. On the local port the fragments of the new sequence follow the ones still buffered, at most 1,024 beats, which is 4,096 words and 4,096 cycles (512 crossings) without backpressure. The recovery target is met on the main port.

A reset clears the buffer, the reservations, the prescale count, ``LDQ_STATUS`` and both counters, and returns ``LDQ_CFG`` to its reset value (disabled, every select bit clear, prescale 1). ``ldq_axis_tvalid`` is low in reset and in the cycle reset is released, and after reset it stays low until a fragment is admitted.

Throttle
--------

``throttle_o`` and ``STATUS.THROTTLE`` carry the state:

.. list-table::
   :header-rows: 1

   * - Code
     - State
     - Condition
   * - 0
     - READY
     - no other condition
   * - 1
     - WARNING
     - the warning level is held
   * - 2
     - BUSY
     - the busy level is held
   * - 3
     - FULL
     - an L1A was lost since the last resync, or the run queue holds 16 runs (`Run queue limit`_)
   * - 4
     - OUT_OF_SYNC
     - out-of-sync was raised since the last resync

The highest code that applies is shown. The three occupancies are the open slots, the L1A FIFO entries and the output occupancy, which is the fill, in beats, of the fullest block FIFO, counting blocks being written. ``OCCUPANCY`` shows it with its high-water mark.

The warning and busy levels have hysteresis. Each level has a threshold ``T`` per occupancy, in the fields of ``THROTTLE_WARN`` and ``THROTTLE_BUSY``, and both levels share a margin ``H`` per occupancy in the fields of ``THROTTLE_HYST``. A level is held in a cycle when:

* any occupancy ``x`` has ``x >= T``, or
* the level was held in the previous cycle, any occupancy has ``x + H >= T``, and the cycle is not the strobe cycle of a resync.

A level that is released moves the state down at once, from BUSY to WARNING if the warning level is still held. With ``H`` 0 a level follows its thresholds without hysteresis, and with ``H`` at or above ``T`` for some occupancy a level once set is kept until the next resync. The levels are kept whatever state is shown, so FULL and OUT_OF_SYNC take effect at once and, when a resync clears them, the state falls to the levels then held. ``THROTTLE_HYST`` resets to 1 slot, 4 L1A FIFO entries and 32 beats, so an occupancy that moves by one around a threshold does not make ``throttle_o`` toggle.

``throttle_o`` shows the state of the conditions of the previous cycle, and the conditions follow a lost L1A, a merge or a change of occupancy within 4 cycles of its cause. ``IRQ_STATUS.FULL`` is raised by every lost L1A, ``IRQ_STATUS.RUN_MERGE`` by every merge of the run queue and ``IRQ_STATUS.OUT_OF_SYNC`` by every out-of-sync cause, whichever state is shown.

Resync
------

A resync in crossing ``C`` is applied before an L1A in the same crossing, so that L1A becomes event 0 of the new sequence and is classified as if the throttle were READY with every slot free:

1. A fragment in transmission (header beat presented on the stream, trailer not yet) ends after the beat being presented, which is still sent, with a trailer whose truncated bit is set, holding the CRC-32 of the beats before it and the number of beats sent, the trailer included. The beat at which a fragment is cut depends on the cycle of the resync and on backpressure, so a checker accepts any prefix that contains the header beat.
2. Every pending event, including lost runs, becomes a flushed event, and the L1A FIFO is freed at once. Each flushed event later gives a two-beat flushed fragment with its own event number, in order, ahead of the new events.
3. The builders abort, the block FIFOs and slots are cleared, and the readout inputs drop packets in progress and close nothing.
4. The next event number is 0, and the throttle returns to READY unless the run queue still holds 16 runs, which keeps it FULL until the output has taken the fragments of the oldest run. The L1A of the resync crossing is classified as if the throttle were READY in either case.

The readout inputs take a resync 2 cycles after its strobe cycle ``R`` at the ports. The check of a packet's word 1, and of the word that ends the packet, takes effect 3 cycles after that word arrives on the link. In cycles at the link input, a packet with its header in cycle ``H`` and its word 1 in cycle ``W`` is handled as follows:

* with ``W <= R - 2`` it was checked against the slots open before the resync, and counts as `Packet checks`_ gives (in ``HEADER_MISMATCH`` when it matched no slot),
* with ``H >= R + 2`` it is checked against the slots opened after the resync, so a packet of an event before the resync matches no slot, is discarded and counts in ``HEADER_MISMATCH``,
* any other packet (``H <= R + 1`` and ``W >= R - 1``) is dropped up to its trailer without a check and counts nowhere.

A packet of an event before the resync that has the event number and bunch count of an event after it cannot be told from that event's packet, so the front end must send it before that event's L1A. A header that arrives while the rest of a dropped packet is being discarded starts a new packet, which these rules place by its own ``H`` and ``W``. A packet that filled a slot before the resync counts in ``CRC`` or ``LENGTH`` only when the word that ends it (its trailer, a misplaced trailer marker or the next header) arrives in cycle ``R - 2`` or earlier. ``STRAY_WORDS`` is not affected by a resync. ``MISSING`` and ``TIMEOUT`` count a close when it leaves the link. Closes leave one per cycle, oldest slot first, from 2 cycles after the close, and a close that has not left by cycle ``R + 1`` is dropped and not counted. A slot passed by a packet is closed as missing 3 cycles after the packet's word 1, and a slot that times out at the start of a crossing is closed 3 cycles after that crossing's strobe at the ports, one slot per cycle. An ECR without resync only zeroes the next event number.

Registers
---------

The register map is given in :doc:`registers`, which is generated from the register description together with the C header and the SystemVerilog register package. All registers are 32 bits wide at word-aligned byte addresses. ``pstrb`` selects the bytes written. Reads of unmapped or misaligned addresses and writes to unmapped, misaligned or read-only addresses complete with ``pslverr`` and change nothing. Every access takes one wait state, in which the address latched in the setup phase is decoded, so ``pready`` is first high in the second cycle of the access phase. Reads of the spy window take a second wait state. An access whose setup phase falls in reset is started in its first access cycle out of reset, so it takes one more wait state, or two when its setup phase is the cycle in which ``rst_n`` rises.

Shadowed registers have a staging copy, which software reads and writes, and an active copy, which the logic uses. The active copy is loaded from the staging copy in the cycle after the strobe of a crossing carrying BC0 (auto-align delays that follow the apply are loaded as `Histogram alignment`_ gives), and software reads it at the register's address plus 0x8000. A write in the same cycle as the apply lands in staging and takes effect at the next BC0. A separate copy of the last applied value is kept beside each active word.

While ``CTRL.SHADOW_HOLD`` is set, no BC0 applies any staged word, and the first BC0 after it is cleared applies every staged word together, so a set of settings written over several crossings (33 words of transverse-energy coefficients take about 100 cycles) never takes effect in part. This holds for staged words written by auto-align too, and ``HIST_STATUS.APPLIED`` is set at the BC0 that applies them. The apply cycle uses the value of ``SHADOW_HOLD`` before a write in that cycle, so a write that clears the hold in the apply cycle lets the next BC0 apply. With ``SHADOW_HOLD`` clear, its reset value, the apply is as above.

Every active word carries a parity bit. A scrubber checks one active word per cycle in address order. A word with bad parity is reloaded from its last applied copy, which counts in ``PARITY_STATUS`` and raises ``IRQ_STATUS.PARITY``. A staged value that has not been applied is never used for a repair. In every cycle in which an active word has bad parity, the units are given its last applied copy in its place, so a corrupted value is never copied into the trigger pipeline at the BC0-tagged crossing nor into a slot broadcast. An apply replaces a corrupted word with the staged value as it replaces any other. A read of the active address returns the active copy as stored, with the corrupted bit, until the scrubber has reloaded it.

``LDQ_CFG`` is a shadowed word whose apply is the write. A write loads its staging copy, its active copy and its last applied copy together, so the value is in force from the write on (`Selection`_), ``CTRL.SHADOW_HOLD`` has no effect on it, and the apply at BC0 loads the same value again. A write that meets an apply or a repair of the word in the same cycle is in force as any other write. Its active copy carries parity, is scrubbed and is read at its address plus 0x8000 as for every other shadowed word.

Error counters are 16 bits, saturate and clear on ``CMD.COUNTER_CLEAR``, which also clears ``PARITY_STATUS.COUNT`` and the occupancy high-water mark. Status bits marked W1C clear when written with 1. Where requests meet in one cycle the outcome is:

* a W1C write and an event that sets the same bit leave the bit set,
* a counter clear and a counted event leave the counter at zero,
* an auto-align delay write and a software write to ``LINK_DELAY`` leave the bytes that software wrote, and the other bytes from auto-align,
* ``CMD.SPY_ARM`` and a stream beat restart the spy, and the beat is not stored.
* a write of ``LDQ_CFG`` in the cycle in which a header is transferred on the main port is in force for that header, as `Selection`_ gives,
* a write of ``LDQ_STATUS`` and a change of the fill in the same cycle leave ``HIGH_WATER`` cleared, and the new fill counts from the next cycle,
* a write to ``INJECT`` in the cycle in which its pending target is used is cleared with that use, and a write in any later cycle is kept, so software writes ``INJECT`` only while ``TARGET`` reads 0.

``ORBIT_LEN`` reads back as written, and the clamped value is used. ``INJECT`` target 4 acts when written and reads back as 0. ``INJECT_ADDR`` may name the staging or the active address of a shadowed register, and a bit outside its fields flips nothing. ``PARITY_STATUS.LAST_ADDR`` holds the staging address of the repaired word.

Spy buffer
~~~~~~~~~~

``CMD.SPY_ARM`` arms the spy for the event number in ``SPY_CFG.EVENT``. The first 512 beats of that event's fragment are stored, whatever its type. ``SPY_STATUS`` reports armed, done, the number of beats stored and a truncation bit for a longer fragment. Beat ``b`` word ``k`` is read at ``0x2000 + 16 b + 4 k``. Beats not yet stored read as zero. Done raises ``IRQ_STATUS.SPY_DONE``.

Errors
------

.. list-table::
   :header-rows: 1
   :widths: 28 36 18 18

   * - Error
     - Block response
     - Counter
     - Status
   * - bad trigger frame while locked
     - zero strips, error flag, tower in error
     - ``BAD_FRAMES``
     -
   * - lock lost
     - zero strips, unlocked flag
     - ``LOCK_LOSSES``
     - ``IRQ LOCK_LOST``
   * - bunch mismatch
     - strips kept, tower in error
     - ``MISMATCHES``
     -
   * - BC0 early or missing, strobe misplaced or missing
     - throttle OUT_OF_SYNC
     -
     - ``OOS_CAUSE``, ``IRQ OUT_OF_SYNC``
   * - halo late, missing or wrongly stamped
     - edge towers FORCED
     - ``HALO_COUNT``
     - ``HALO_MISSING``, ``IRQ HALO_MISSING``
   * - latency-buffer single error
     - corrected
     - ``L1B_ECC_SINGLE``
     - header status
   * - latency-buffer double error, stale row
     - part bad, with every flag FORCED for a bad flag part and no candidates for a bad candidate part
     - ``L1B_ECC_DOUBLE``, ``L1B_STALE``
     - header status, ``IRQ ECC_DOUBLE``
   * - L1A FIFO full
     - lost fragment, throttle FULL
     - ``LOST_COUNT``
     - ``IRQ FULL``
   * - run queue at 16 runs
     - throttle FULL, a further run merges two runs
     - ``RUN_MERGES``
     - header status bit 9, ``IRQ RUN_MERGE``
   * - readout header mismatch
     - packet discarded
     - ``HEADER_MISMATCH``
     -
   * - readout CRC or length
     - slot closed with error
     - ``CRC``, ``LENGTH``
     - block status, ``IRQ READOUT_ERROR``
   * - readout missing or timeout
     - slot closed
     - ``MISSING``, ``TIMEOUT``
     - block status, ``IRQ READOUT_ERROR``
   * - derandomizer single error
     - corrected
     - ``DERAND_SINGLE``
     -
   * - derandomizer double error
     - data sent as read with at most two bits changed, tower marked
     - ``DERAND_DOUBLE``
     - tower word ``ded``
   * - local-DAQ buffer without room for a selected fragment
     - fragment not copied, main port unchanged
     - ``LDQ_DROPPED``
     - ``IRQ LDQ_DROP``
   * - configuration parity
     - last applied copy used until the word is reloaded from it
     - ``PARITY_STATUS``
     - ``IRQ PARITY``

Targets and test conditions
---------------------------

Orbits of 64 to 256 crossings are used in every test.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Target
     - Condition
   * - primitive latency
     - 32 cycles from the last word of crossing ``n`` on a delay-0 link whose record completes in the capture cycle to word 0 of the output frame, on every crossing, with bad frames and unlocks injected
   * - throughput
     - 1 MHz mean Poisson L1A (one L1A per 48 crossings on average) with at least 3 crossings between L1As, 25% random output backpressure, selective suppression, at most one high-interest tower per event; the throttle never goes past WARNING and the output occupancy high-water mark stays under 512 beats
   * - suppression off
     - the same traffic with ``ZS_CFG.MODE`` 0; the throttle reaches BUSY, and every L1A still gives a fragment
   * - throughput with timing suppression
     - the throughput traffic with pile-up, ``TIME_CFG.MODE`` 2, ``TLO`` 64, ``THI`` 112, ``TIME_PED`` 100 and ``TIME_AMP`` 60; the same limits as the throughput target, with the mean normal fragment reported, and the same traffic with ``ZS_CFG.MODE`` 0 reaches BUSY with every L1A still giving a fragment
   * - single bad frame
     - with ``UNLOCK_COUNT`` 2 or more, the bad frame costs the input of its own crossing, shifts no timing and costs no lock, and only the primitives and tower error bits that the filter and the error window take from its crossing differ from a clean run
   * - relock
     - after a word slip the link is locked again at the end of the fourth clean frame, with ``UNLOCK_COUNT`` 15
   * - resync
     - the last beat of event 0's fragment leaves within 64 crossings of the resync crossing, starting from FULL with an L1A in the resync crossing
   * - throughput with the local-DAQ port
     - the throughput traffic, and the same traffic with ``ZS_CFG.MODE`` 0, with every kind selected, prescale 1 and 25% random backpressure on the local port, and again with ``ldq_axis_tready`` low throughout; the main stream, the throttle states and the output occupancy high-water mark are those of the same traffic without the local port, and the local drops and ``LDQ_STATUS.HIGH_WATER`` are reported
   * - resync with the local-DAQ port
     - the resync target with every kind selected, once with ``ldq_axis_tready`` high and once low throughout; the main figure is unchanged
   * - throughput with calibration
     - the throughput traffic with its L1As kept out of the gap window, and one calibration event with ``CAL_CFG.ZS_MODE`` 0 every 512 crossings (``PERIOD x N`` 512); the throttle never goes past WARNING, the output occupancy high-water mark stays under 512 beats and no fragment is lost

The shower and noise model for the throughput target: every crystal sample is a pedestal of 100 counts plus Gaussian noise of 2 counts RMS, rounded and clamped to 0 to 32,767. Half of the events carry one shower in a random tower, with the shower's energy uniform between 1,000 and 20,000 counts. The shower's central crystal is a random crystal of that tower and receives 60% of the energy, and a crystal at Manhattan distance ``k`` crystals receives ``0.6 E exp(-k)``. The six samples of a crystal with amplitude ``A`` are ``A`` times 0, 0.3, 1.0, 0.7, 0.4 and 0.2 plus pedestal and noise. The trigger data mark the shower's tower high and no other tower. ``ZS_THR.MINIMAL`` is 110 (five noise RMS above pedestal) and ``ZS_THR.NORMAL`` is 140. The stress case with the minimal threshold at 0 is reported beside the target.

With pile-up, every crystal outside the shower independently carries, with probability 0.05, a pile-up pulse of amplitude uniform between 100 and 2,000 counts from another crossing, added to its samples with the same shape shifted by ``d`` samples, ``d`` being -2 or +2 with equal probability (shape index ``i - d``, zero outside 0 to 5). Shower pulses are not shifted. The unshifted shape has its weighted mean at 2.69 samples (86 in 1/32), and the shifted ones at 0.91 and 4.2 samples (29 and 135 in 1/32).

The front-end model of the tests has a pulse offset of 2 crossings. A pulse of amplitude ``A`` and tower mask ``M`` fired in crossing ``F`` adds ``A`` to every strip of every tower in ``M`` in the trigger frame of crossing ``F + 1`` (clamped to 14 bits), so that the primitive of crossing ``F + 2``, which reports the peak of the crossing before it, carries the pulse, and ``A`` times the pulse shape above to the samples of every channel of every tower in ``M`` in the readout packet of an L1A in crossing ``F + 2 + L1B_LATENCY``, because the front end keeps its samples for the latency, as the latency buffer keeps the trigger record.
