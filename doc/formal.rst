Formal proofs
=============

The proofs check, with SymbiYosys, the rules of the readout path that random simulation reaches least often: the order and number of descriptors, the ownership of the eight event slots and the commit of a slot's flags before its broadcast, the block FIFOs, progress within a bound, the sticky throttle states and the buffer of the local-DAQ port. Each proof has its own harness under ``formal/``, which instantiates the RTL modules that hold the property, drives their inputs freely and constrains them only by what the specification or the neighbouring unit guarantees. The harness states those guarantees as assumptions and the property as assertions.

A harness follows one symbolic item rather than keeping a full scoreboard. The item is chosen by a free input (one L1A, one beat of a block, one queue entry) or is an arbitrary constant, so a proof holds for every item. Flops start from any value, and the first cycle of every trace is a reset.

A RAM promises its read data only in the cycle after a read, and the proofs give a unit no more than that. The harnesses read the RTL with ``FORMAL`` defined. The reader defines ``SYNTHESIS`` as well, so ``gt_ram_sp`` tests ``FORMAL`` first. The flop form of the wrapper then shows its read register in the cycle after a read and a free value in every other cycle. ``ldq`` (a buffer of 8 beats) and the ``l1b_order`` and ``l1b_order_cover`` tasks (an L1A FIFO of 2 entries) hold a RAM in the flop form. The other RAMs of the proofs are built from macros, whose models give an unknown value after a cycle without a read, and the proof takes that value as free too. Where a harness cuts the read data of a macro RAM to keep the model small, the data are free in every cycle (``l1b_flags`` and the proof of mutant m31), equal in the product and the mutant (mutant m80), or equal to the harness's model of the tracked row only in the cycle after its read (``evb_fifo``).

Unbounded proofs use k-induction (``smtbmc`` with Bitwuzla or Yices) or property-directed reachability (``abc pdr``). Where k-induction needs them, a harness adds lemmas that tie its own state to the RTL state, and each lemma is proved together with the property. Every harness also has a cover run, which shows that the assumptions leave the interesting cases reachable.

Running
-------

``make formal`` runs every proof of ``formal/proofs.py`` with ``formal/run.py``, one per processor and the longest first by their times in ``dv/times.tsv``, and prints one line per proof with its wall time and a closing ``N passed, N failed`` line. The 600 s limit of a proof starts once it has its job slot (``dv/README.rst``). ``make formal ONLY=name[,name]`` runs a subset. Each run has its folder ``build/formal/<name>/`` and its log ``build/formal/<name>.log``. A counterexample, an undecided or timed-out proof, an unreached cover point and a tool error all fail the run. A proof listed with a ``known_issue`` is reported as known when it ends in a counterexample, and is left out of the count.

Proofs
------

.. list-table::
   :header-rows: 1
   :widths: 14 26 16 12 32

   * - Proof
     - Property
     - Modules and sizes
     - Depth
     - Assumptions
   * - ``l1b_order``
     - The tracked L1A gives exactly one descriptor, in its place among the pending L1As, with its own event number (unless its run is marked renumbered) and the type that its class and any later resync give it. An L1A away from a crossing start, which only a misplaced strobe gives, is expected as an empty event unless it is lost or flushed. No descriptor is shown without a pending L1A.
     - ``gt_tcd``, ``gt_l1b_events`` and ``gt_l1b_runs`` with an L1A FIFO of 2 entries and a run queue of 2 runs, the record lookups of the latency buffer left free and the L1A FIFO RAM in its flop form, with read data free except in the cycle after a read
     - bounded, 14 cycles
     - The output handler pops only a shown descriptor. The strobe and fast-command inputs of the timing unit are free, so L1A, resync and ECR come in any cycle that the timing unit gives them. The configuration, the trigger-path records, the slot ring's free report and slot, and the occupancies of the slot ring and the event builder are free as well.
   * - ``l1b_classes``
     - An L1A is lost exactly when the L1A FIFO holds 64 entries or an earlier L1A since the resync was lost. Normal events, and only they, take a slot, and an L1A away from a crossing start never does. The FIFO count equals the entries held.
     - as ``l1b_order``, but with the L1A FIFO of 64 entries, whose RAM output is cut and given the event number and type of the word read in the cycle after a read only
     - unbounded, k-induction over 3 steps with lemmas
     - as ``l1b_order``, and a shown descriptor is still at the head of the queue. The descriptor leaves an output register loaded with the head that the queue will have after the commands of each cycle, and proving that the register and the head agree would need the L1As of every run counted in the induction. ``l1b_order`` and the checker of ``gt_l1b_events`` in every simulation assert it.
   * - ``evb_queue``
     - The tracked entry of the decision and length queue leaves exactly once, after the entries ahead of it. The empty and full flags match the entries held.
     - ``gt_evb_queue`` with 8 entries of 4 bits
     - unbounded
     - The tracked value is pushed once.
   * - ``l1b_slots``
     - A slot is taken only when free, in ring order, and the free report is right. Each taken slot is broadcast once, in ring order, after its flags, with the event that took it. A time-out concerns a broadcast slot, once.
     - ``gt_l1b_slots``, 8 slots
     - unbounded
     - Slots are taken only when reported free, flags come once for a held slot, and a release frees the oldest slot after its broadcast. In a resync cycle any release may come, because the event builder's release leaves a register that the resync does not stop.
   * - ``l1b_flags``
     - The flags of a slot are committed before its broadcast is due, that is before the cycle in which the slot is the next to broadcast, its crossing has passed and the phase allows a broadcast. The flags-ready guard of the broadcast therefore never holds one back.
     - ``gt_tcd`` and ``gt_l1b`` at full size, the read data of the latency-buffer RAMs and of the L1A FIFO RAM left free
     - unbounded
     - None. Every input of both units is free, including the fast commands, the configuration, the occupancy and loss inputs of the throttle, the trigger-path records and the event builder's release and pop.
   * - ``rin_slots``
     - A readout input closes a slot once, and only while it holds it. Its derandomizer is written only in a held slot that it has not closed, and never in the slot that it closes in that cycle. Every channel decision in flight, and every decision that retires, belongs to a slot that is filling or whose packet has ended.
     - ``gt_rin_slots`` and ``gt_rin_zs`` of one link
     - unbounded
     - Broadcasts come in ring order into a free slot, a time-out concerns a held slot once, and a release frees the oldest slot after this link closed it, or comes in a resync cycle. Tokens come in the order of the parser (tag right after a header, data and end inside a packet), a resync stops the token of its cycle and the rest of the packet is dropped.
   * - ``evb_fifo``
     - A beat leaves only after its block is published. The tracked beat leaves once, in its place, with the data written to it. The next block starts right after the published ones, so an abort frees exactly the rows of its block, the occupancy equals the beats held, and a new block never covers a row that holds a beat not yet taken.
     - ``gt_evb_fifo`` at full size, the RAM replaced by a model of the tracked row
     - unbounded
     - The builder reserves only with room and a length set one cycle before, not in the cycle after a publish, writes only on even cycles inside its block, and rewrites the last beat of the block before unchanged when its own block starts in the same row. Lengths are popped only when present.
   * - ``evb_slots``
     - The filter decides only the oldest undecided slot, once every link has closed it, and within 17 cycles of its last close. A slot is released only when closed by every link, decided and passed by every builder, and within 2 cycles of that. A release can fall in a resync cycle but never in the cycle after one.
     - ``gt_evb_slots`` and ``gt_evb_filter``, 32 links and 4 builders
     - unbounded
     - Slots open in ring order. A link closes a held slot once, with at least 15 cycles between its closes with data (a packet is 78 words). A close may come in a resync cycle, because the readout inputs send the close valid from a register, and it is dropped there. Builders pass a decided slot once each, in ring order.
   * - ``evb_out_pop``
     - A descriptor leaves in the first cycle of its own header beat, with its event number.
     - ``gt_evb_out`` with blocks of 1 to 3 beats
     - unbounded
     - The descriptor type and number, the decision's reject bit and the block lengths stay until taken.
   * - ``evb_out_bound``
     - While the output, the decisions and the blocks are ready, a waiting descriptor is popped within 24 cycles.
     - as ``evb_out_pop``
     - unbounded
     - as ``evb_out_pop``
   * - ``evb_out_length``
     - While the output, the decisions and the blocks are ready, a waiting descriptor is popped within the length of the fragment in transmission plus two cycles.
     - as ``evb_out_pop``
     - unbounded, k-induction over 2 steps with lemmas
     - as ``evb_out_pop``
   * - ``throttle_hold``
     - FULL and OUT_OF_SYNC hold until a resync strobe, except a FULL that a run queue at its limit alone gave, which goes when the queue drains. The state is never below FULL while an L1A lost since the last resync is pending, and is OUT_OF_SYNC after every cause.
     - ``gt_tcd``
     - unbounded
     - The lost report comes two cycles after the strobe of its L1A, never for an L1A whose strobe carried resync.
   * - ``throttle_cause``
     - FULL is shown only after an L1A lost since the last resync or with the run queue at its limit, OUT_OF_SYNC only after a cause since then.
     - ``gt_tcd``
     - unbounded
     - as ``throttle_hold``
   * - ``clu_cand``
     - The flagged seeds are the towers that the seed rule gives, and no two of them touch, so eight positions suffice. Each seed is listed exactly once, at the position equal to the number of seeds before it, with the word formed for its tower and its fine-grain bit. No other tower is listed, the count equals the number of seeds and the unused positions are zero.
     - ``gt_clu`` at full size, with 16-bit energies
     - unbounded
     - None. Every input is free, including the settings, the crossing tags, the valid bits and the primitives.
   * - ``cal_record``
     - At most one calibration crossing is pending. A missed pulse or a marked L1A comes only with a pending record, and the pending status agrees with the firings not yet decided. The mark, as ``gt_l1b`` picks it from ``begins`` and ``open`` with ``xing_start``, is raised only in the crossing ``F + DELAY`` of its firing, in the first cycle of that crossing or its decision cycle, and never after the crossing's first L1A. ``open`` is set only in the cycle after a crossing start, where that pick equals the mark gated with the decision.
     - ``gt_tcd`` and ``gt_cal`` at full size, with the fast-command inputs of the timing unit also standing for the port register that ``gt_cal`` reads
     - unbounded
     - Settings change only in the cycle after an apply. Start and stop never come together.
   * - ``cal_pulse``
     - ``tp_valid_o`` lasts one cycle and rises only in the cycle after the decision of a crossing whose bunch equals ``FIRE_BUNCH``, in a firing orbit, at most once in it, while running after a start, a later ECR or resync and a later bunch-0 crossing, and never once a stop has taken effect. A decision cycle in which the port register of the fast commands carries resync decides nothing but a pending crossing, so no pulse follows it and it neither starts the sequence nor counts an orbit.
     - as ``cal_record``
     - unbounded
     - as ``cal_record``
   * - ``cal_counters``
     - The fired, skipped, missed and done pulses come at most once per crossing each, and a firing is never both fired and skipped.
     - as ``cal_record``
     - unbounded
     - as ``cal_record``
   * - ``ldq``
     - The fill equals the count of beats held and reserved that the specification gives, and never exceeds the buffer. A pair is written only in order and over a released pair, and read only in order after its write, never in the cycle of a write. The beats kept are exactly those of admitted fragments. The tracked beat of an admitted fragment leaves once, as words 0 to 3 or 4 to 7 of its pair in the order of the pairs copied, with ``ldq_axis_tlast`` exactly on word 3 of a trailer, its pair is not ended before it, and no word leaves without a copied pair. Data and ``ldq_axis_tlast`` stay stable while a word waits, and ``ldq_axis_tvalid`` is low in reset and in the cycle after it. The copied and dropped pulses follow the selected headers, one of the two for each and none for others.
     - ``gt_ldq`` with a buffer of 8 beats (4 pairs, the RAM in flops, whose read data is free in every cycle but the one after a read)
     - unbounded, k-induction over 4 steps with lemmas
     - Main stream beats keep data and ``tlast`` while waiting. A fragment has a header with a length field of at least 2 and without ``tlast``, and ends with ``tlast`` at or before the beat that its length gives. The prescale changes only with a settings write or in reset. The enable and select bits, the write pulse, ``ldq_axis_tready`` and reset after the first cycle are free.

The simulator checks each property as concurrent SVA in the bound checkers, in every test that includes the unit: ``gt_l1b_events_chk`` (descriptor order, number and type, L1A classes), ``gt_evb_queue_chk``, ``gt_l1b_slots_chk`` (ring order, broadcast event, flags before the broadcast), ``gt_rin_chk``, ``gt_evb_fifo_chk`` (beat data against a shadow of the writes, base, occupancy, room), ``gt_evb_slots_chk`` (decision and release bounds), ``gt_evb_out_chk`` (pop bound, two-beat fragments back to back), ``gt_tcd_chk``, ``gt_clu_chk`` (seed rule, seeds apart, positions, count, unused positions, words of the listed towers) ``gt_cal_chk`` (pending record, mark, test pulse, counter pulses), ``gt_ldq_chk`` (fill, buffer order, copies against a shadow of the kept beats, port handshake and reset), ``gt_ldq_writer_chk`` (two waiting pairs), ``gt_ldq_reader_chk`` (RAM output used only in the cycle after a read) and ``gt_ldq_select_chk`` (selection and admission of each header, copied and dropped pulses). The checker of ``gt_l1b_events`` also asserts that a ready head is shown in the descriptor register without a cycle's gap, the entry after a popped one included, and that every cycle without a commit write leaves the next committed L1A FIFO entry in the read-ahead stage.

Flags before the broadcast
--------------------------

The broadcast of a slot waits for phase 3 or later of a crossing after its L1A, and also for the slot's flags-ready bit. ``l1b_flags`` shows that the bit is never what it waits for. A normal L1A reaches the latency buffer only in phase 1, because the L1A of a misplaced strobe comes with out-of-sync and is classified empty, and every out-of-sync lasts until a resync, which flushes the pending L1As and the slots. The record of the crossing is read in phase 2 and looked up in phase 4, and the pending L1A of the crossing is the oldest one, so its flags are committed in phase 4, or in phase 5 as a missed lookup, well before phase 3 of the next crossing.

The proof is by k-induction over 3 steps with lemmas, each proved with the property: the phase and crossing-start relations of the timing broadcast, an L1A away from a crossing start only with OUT_OF_SYNC, the read, decode and lookup of the record in phases 2, 3 and 4, at most one pending L1A outside OUT_OF_SYNC and only in phases 2 to 5, and, for every held slot without flags, the crossing of the slot equal to the current one, a phase from 2 to 5 and the slot's own normal L1A at the head of the pending L1As.

Mutant m31 of the mutant table sets the flags-ready bit of a slot when the slot is taken instead of clearing it. Its proof ``dv/mutants/proofs/m31/m31.sby`` runs in ``make mutant-proofs`` with the other miters. It keeps the product whole and places the mutated ring beside the product's, fed with the same inputs. The mutated module is written by ``formal/slots/mutant_copy.py`` from its row of the mutant table onto a copy in the run folder, as the mutant run applies it, with the module renamed. Since the mutated ring gives the product's outputs in every cycle from the same inputs, a latency buffer built around it sees the same inputs in every cycle as the product, so the two behave alike. The prove task uses the lemmas of ``l1b_flags``, adds the state of the two rings as its own lemmas and shows that the mutated ring gives the same outputs in every cycle. The bmc task compares the outputs alone from reset over 24 cycles and runs only when the prove task does not pass.

Mutant m52 of the block builder is proved in the same way, by a miter of the product ``gt_evb_build`` and a mutated copy written by the same script. It runs in ``make mutant-proofs`` rather than ``make formal``, and the mutant section of the verification README describes it.

Cluster finder candidates
-------------------------

``clu_cand`` follows every crossing through the seven stages of ``gt_clu``. The harness keeps its own copy of the seed threshold, reset to the ``CLU_SEED`` reset value and loaded by the BC0-tagged crossing, applies the seed rule of the specification to the energies as they arrive, and carries the seed vector of the crossing beside the pipeline. Since the unit is a pipeline of fixed latency without feedback other than the setting copies, the reference of each stage depends only on the crossing in that stage, and k-induction over 2 steps closes with one lemma per stage: the seed rule on the stage 1 energies, the seeds of stages 2 and 3, the row counts of stage 3, the select bits and count of stages 4 and 5, the tower field of every stage 5 word, and the words, use bits and count of stage 6. The valid bits, the threshold copy and a count of at most eight in every stage are lemmas too.

The positions are referenced as one-hot ranks taken from at-least counts along the towers, not as binary prefix sums. The same proof with binary prefix sums also closed, but took about two minutes. No energy is narrowed.

Local-DAQ buffer
----------------

``ldq`` drives the main stream, the settings and ``ldq_axis_tready`` of ``gt_ldq`` freely and keeps its own model of the unit, built from the specification in the cycles of the unit's tap. The harness registers every beat transferred on the main stream and decides a header in the next cycle, as the tap register does. The settings write pulse comes from the register block one cycle after the access completes, together with the new value, so a pulse in the decision cycle restarts the prescale count before that header. The model counts physics normal headers up, modulo the prescale, where the RTL counts down to zero. Its fill counts beats: an admitted header adds ``S``, a pair leaves in the cycle after its last word is taken, a pair on the port ending on word 7 or on ``ldq_axis_tlast``, and the unused reservation of a cut copy leaves in the third cycle after the trailer's transfer, as the architecture places it.

Pairs are numbered by two counters with a wrap bit, one of the pairs closed by the copies and one of the pairs released on the port. A free input picks one beat as it is transferred. When its fragment is admitted, the harness records the number of its pair and its half, and checks its four words and ``ldq_axis_tlast`` when the port sends that half of that pair. A beat of a fragment that is not admitted must not be kept by the unit. Since the pick is free, the checks hold for every beat, so the local stream is exactly the sequence of admitted beats and a dropped fragment leaves nothing. Reset is a free input after the first cycle, so the proof includes resets in mid-traffic.

The lemmas tie the harness to the RTL: the tap register, the prescale countdown against the count modulo the prescale of the cycle before, the copy in progress with its position and the pairs of its reservation not yet begun, the free of a cut copy, the fill and room counters against the pairs in flight and the reservation not yet closed, the waiting pairs and the write and read counters against the pair numbers, and the fetched or next pair, the current pair and the port register against the pairs released and the word on the port. The tracked beat is followed through the tap register, the even-beat register, a waiting entry, the RAM, the RAM output in the cycle after its read, the next-pair register, the current-pair register and the port register, each time with its end bits. The harness is read with ``FORMAL`` defined, so the flop form of the RAM wrapper gives a free value in every other cycle, and the wrapper's flag of the read in the cycle before is tied to the reader's fetch flag by a lemma. Over 3 steps the induction fails on the limit of two waiting pairs, from a state that cannot be reached, and over 4 steps it closes without a lemma for that limit.

The cover run reaches a drop of a fragment that would fit the empty buffer, a settings write in the decision cycle of a physics normal header, a fragment of exactly the room left admitted, a cut copy that frees part of its reservation, two pairs waiting for their write slots, a reset while a copy is in progress and a word waits on the port, words in consecutive cycles across a fragment boundary, and the tracked beat sent as a low half and as the high half of a trailer.

Output handler
--------------

The three properties of ``gt_evb_out`` share one harness and are proved in tasks of their own. ``evb_out_pop`` and ``evb_out_bound`` use PDR. ``evb_out_length`` is proved by k-induction over 2 steps, with lemmas that give the handler a ranking. In every ready cycle the handler either loads the next beat of the fragment in transmission into its presented register or comes one cycle nearer to loading the header of the waiting descriptor. The main lemma states that the wait plus the ready cycles still needed before that header is loaded never exceeds the length given in the last header. While the sequencer is inside the fragment in transmission, those cycles are the beats it still has to push, the beat in the skid entry and one more. Before a header they are at most two, set by the skid entry, a pending truncation and a decision pop not yet seen by the sequencer.

The other lemmas are proved with it:

* The harness's held and open flags agree with the presented register, its fresh bit and the stream's fragment flag. The presented and skid beats are of a legal kind, and the length that the harness holds is at least 2.
* A body or trailer beat in the skid entry belongs to an open fragment, and a header in it to a closed one. The sequencer's body states hold the fragment open unless their header is still in the skid entry.
* The header and decision pops not yet seen by the sequencer are exactly a header or decision beat in the skid entry or presented in this cycle. A pending truncation comes only with an empty skid entry, no pop pending and the sequencer idle, deciding or holding its header.
* The sequencer's fragment is normal in the trigger, flag, candidate and block states, its section index is in range, its remaining count is between 1 and its block length, and the block lengths of a normal fragment are between 1 and 3. While the sequencer decides, the shown descriptor is held and normal.
* On its way to the stream, in the header register, the skid entry or the presented register, the header carries the length of the sequencer's fragment, which is 2 or the fixed beats plus the block lengths. A header waits in the skid entry, or is in its first cycle on the port, only while the sequencer is at the first trigger beat of a normal fragment or at the trailer of a two-beat one. Once that header has been presented, it is the length that the harness holds.

With the split alone and all three by PDR, ``evb_out_length`` took 105 to 110 s, most of the former run. The lemmas replace it with a proof of about 2 s. On copies of the RTL that add a bubble before every data block, or send every header from the header register, PDR finds counterexamples to the length bound in steps 20 and 21, and the induction of ``evb_out_length`` fails.

What the proofs leave out
-------------------------

* ``l1b_order`` is bounded and runs at small depths. With an L1A FIFO of 2 entries and a run queue of 2 runs, 14 cycles reach resyncs in any cycle, event-counter resets, flushed runs, misplaced L1As, a full L1A FIFO, lost L1As, a full run queue and run merges, and the cover run shows a full FIFO, a lost L1A, a lost L1A into a full run queue and a merge in step 5 and the descriptor of a tracked lost L1A in step 10. At that FIFO depth at most one L1A waits for its record beside a new one. At the product depths (64 and 16) a full L1A FIFO needs at least 66 cycles, and a bound of 12 cycles was the most that finished within the 3 minutes allowed for one proof. The record lookups are free inputs, so the proof holds for any timing of the records, and the latency buffer itself is left out. The latency-buffer record and the bunch and orbit fields of a descriptor are not checked.
* ``evb_queue`` runs at 8 entries. The RTL uses 64, and the queue is generic in its depth.
* The slot proofs are joined by their assumptions: ``l1b_slots`` gives the ring order that ``rin_slots`` assumes, and ``evb_slots`` gives the release after every close that both assume. The block builders and the derandomizer reads are not part of them.
* ``evb_fifo`` does not include the builder, so the rewrite of a shared row is assumed rather than proved, and the data check covers the tracked beat of each trace.
* ``rin_slots`` leaves the outcome of the timing window free, so it proves where decisions land and when slots close, not which channels are late or dropped. The readout tests check those against the model.
* The output handler proofs (``evb_out_pop``, ``evb_out_bound`` and ``evb_out_length``) limit blocks to 3 beats and does not check the data of a fragment, its CRC or the truncation at resync.
* The throttle proofs do not cover the WARNING and BUSY levels, and take the lost report as an input.
* ``l1b_flags`` and the proof of mutant m31 reset the units only in the first cycle and take the occupancy and loss inputs of the throttle as free inputs rather than from the latency buffer and the builders, which admits more traces than the block has.
* ``clu_cand`` checks that a listed candidate carries the word that stage 5 formed for its tower and the fine-grain bit held for the last stage, not how the energy, core, isolation and error bits are formed, nor that the fine-grain bits belong to the same crossing. The trigger tests and the checker cover those.
* ``ldq`` runs with a buffer of 8 beats, where at most 4 pairs are in flight, while the RTL has 1,024 beats. The unit is generic in its depth. The proof frees the unused reservation of a cut copy exactly in the third cycle after the trailer, as the architecture gives, while the specification allows up to four cycles. Progress and latency (one word per cycle while the port is ready, word 0 of a pair within 8 cycles, a pair written within three cycles of its close) are left to the unit test and the checker of ``gt_ldq_writer``, and the fill and counter registers of ``gt_csr`` are not part of the proof.
* The calibration proofs take the outcome from the latency buffer as a free input and do not check the read-out and refused pulses, the amplitude and mask of a firing or the order of steps and pulses. The unit test checks those against its model. Their model of the start requires the start crossing to follow the decision that took the start, as the RTL does.

Results
-------

All proofs pass and every cover run reaches its cases. On the tree with the calibration sequencer and the registered descriptor and close valid, the whole run of 16 proofs and 11 cover runs took 6 min 29 s of wall time with two proofs at a time, on an 8-core machine shared with layout and equivalence jobs. Earlier runs took 3 to 5 minutes at a load average of 15 to 20, and the longest were ``evb_out`` and the cover run of ``evb_slots``, each about 2 minutes.

``l1b_flags`` and its cover run were added later and run on their own with ``make formal ONLY=l1b_flags,l1b_flags_cover``, two at a time. The proof took 12 to 17 s and the cover run 64 to 73 s with its four cases reached in 4 to 22 steps. The proof of mutant m31 took 23 to 27 s under ``make formal`` and 58 s in ``make mutant-proofs`` on a machine loaded with other work. The whole ``make formal`` has not been timed with them. On copies of the RTL, a latency buffer that never commits flags makes the property of ``l1b_flags`` fail in a bounded check of 16 steps without the lemmas, and a mutant whose flags-ready bit is never set makes the induction of ``l1b_m31`` fail.

``clu_cand`` and its cover run were added later and run on their own with ``make formal ONLY=clu_cand,clu_cand_cover``, two at a time. The proof took 66 s and the cover run 34 s, which reached its four cases (eight candidates, a seed with an equal neighbour after it, tower 31 listed last, and consecutive crossings under a threshold loaded at BC0) in 9 steps. On copies of the RTL, a bounded check of 10 steps fails for a local maximum that lets the later of two equal neighbours win, for a position one too high for tower 31, and for a fine-grain bit that is not cleared in unused positions.

With the descriptor register that shows the next fragment in the cycle after a pop and the output handler that sends a header in the cycle it takes its descriptor, the proofs of the readout path were run again with ``make formal ONLY=...``, two at a time, on an 8-core machine at a load average of 15 to 28. ``l1b_order`` at an L1A FIFO of 2 entries and a run queue of 2 runs took 75 to 82 s, and its cover run 43 to 53 s with every case reached in 4 to 10 steps. ``l1b_classes`` took 116 s with the added lemma that a shown own descriptor has its record committed, ``evb_slots`` 97 s and its cover run 295 s, ``l1b_slots`` and its cover run 10 s each, ``l1b_flags`` 40 s and its cover run 213 s. ``evb_out`` took 406 s with the earlier bound of the fragment length plus three cycles and 616 s with the bound of plus two cycles, and its cover run (115 s) reaches the wait of 23 cycles. That proof took about 2 minutes on a less loaded machine, so it was the one nearest the 600 s limit of ``formal/run.py``.

That proof has since been split into ``evb_out_pop``, ``evb_out_bound`` and ``evb_out_length``, and the last is proved by induction with lemmas (see `Output handler`_). The times below were measured on the 8-core machine, shared with other jobs, with ``formal/run.py`` and two proofs at a time. The load is the one-minute load average that ``uptime`` gave just before each run. The first run started on an idle machine, and other jobs had raised the load to 4.19 by its end. No run after the change found the machine idle. At a load average of 14 to 16, a direct run of ABC's PDR on the model of ``evb_out_length`` as a PDR task had not ended after 250 s.

.. list-table::
   :header-rows: 1
   :widths: 22 36 10 32

   * - Tree
     - Command
     - Load
     - Time
   * - one task, PDR (before)
     - ``python3 formal/run.py --only evb_out``
     - 0.00
     - 134.0 s
   * - one task, PDR (before)
     - ``python3 formal/run.py --only evb_out``
     - 10.25
     - 156.7 s
   * - three tasks, PDR each
     - ``python3 formal/run.py --only evb_out_pop,evb_out_bound,evb_out_length``
     - 11.46
     - length 110.3 s, bound 8.8 s, pop 9.2 s
   * - three tasks, PDR each
     - as above
     - 19.68
     - length 104.6 s, bound 15.5 s, pop 9.4 s
   * - length bound by induction (now)
     - ``python3 formal/run.py --only evb_out_pop,evb_out_bound,evb_out_length,evb_out_cover``
     - 14.54
     - length 2.5 s, bound 11.2 s, pop 8.0 s, cover 26.5 s
   * - length bound by induction (now)
     - as above
     - 21.74
     - length 2.0 s, bound 17.3 s, pop 6.3 s, cover 21.6 s

The cover run still reaches a popped normal, accepted descriptor in step 3 and the wait of 23 cycles in step 27.

For the order proof at small depths, an L1A FIFO of 4 entries and a run queue of 2 runs was tried first. With Yices the bounded check reached step 12 in 3 minutes, and the bit-level bounded check of ABC also reached step 12, while the cover run needs step 14 for the descriptor of a tracked lost L1A. With Bitwuzla and a FIFO of 2 entries, 14 steps took 75 to 95 s and 18 steps had reached step 14 after 3 min 14 s. On a copy of the RTL whose descriptor register takes the entry after a popped one before the RAM has read it, ``l1b_order`` fails in step 8.

With the L1A FIFO read two entries ahead of the descriptor register, the proofs that read ``gt_l1b_events`` were run again with ``make formal ONLY=...`` on the same machine at a load average of 10 to 15. The lemmas of ``l1b_classes`` now place the entries of the read-ahead stage after the head held in the register, and its assumption that the register holds the head of its cycle includes that an own head is held there, which ``l1b_order`` and the checker assert. ``l1b_order`` took 72 to 82 s and its cover run 45 s, ``l1b_classes`` 97 s, ``l1b_flags`` 24 s and its cover run 165 s. A first version of the lemmas tied the read-ahead offset to the valid bit of the register, and the induction of ``l1b_classes`` then failed in states where the run queue drops an own head without a pop, which is why the held head has a flag of its own.

``throttle_cause`` first ended in a counterexample, which was a fault of the RTL. The lost report of an L1A comes two cycles after its strobe, and a strobe carrying resync in between let the report set FULL again for the new sequence: a strobe with L1A while the L1A FIFO is full in cycle 1, a strobe with resync in cycle 2, the lost report in cycle 3, and FULL from cycle 4 until the next resync, where READY is expected. A loss reported in a resync cycle or the cycle after now leaves FULL alone, and the proof passes. It fails again on the earlier RTL.

``cal_record``, ``cal_pulse``, ``cal_counters`` and ``cal_cover`` were added later and run on their own with ``make formal ONLY=cal_*``. Each took 1 to 3 s. The first two are k-induction over 12 steps with lemmas that tie the harness to the unit: the firings not yet decided against the pending bit, the harness's calibration crossing against the record, the look-ahead compare and the mark registers, the orbit countdown and firing-orbit flag, the command register against the start and stop pulses, and the timing unit before its first strobe. ``cal_counters`` is proved by PDR. The cover run reached a firing, a calibration L1A, a missed pulse, a skipped firing and the end of a sequence in 7 to 9 steps. On copies of the RTL, ``cal_record`` fails for a firing that ignores a pending record, and ``cal_pulse`` fails for a firing in the decision that takes a stop and for an orbit countdown that ends one orbit early.

With the decision of ``gt_cal`` cancelled by a resync strobe in the port register, and the calibration crossing still decided in a crossing cut at phase 2, the four tasks were run again with ``make formal ONLY=cal_record,cal_pulse,cal_counters,cal_cover``. ``cal_record`` (2.0 s) and ``cal_pulse`` (2.0 s) were proved by induction at depth 12, ``cal_counters`` (3.2 s) by PDR, and the cover run (2.6 s) reached all its cases, among them a decision cut short while running and a missed pulse decided in such a cycle. On the tree in which the cut also cancelled the take of the calibration crossing, ``cal_record`` ended in a counterexample from reset in step 11: a firing with ``DELAY`` 1, a strobe with L1A at phase 1 at the ports of its calibration crossing and a resync strobe at phase 2, whose L1A the latency buffer marked while the sequencer counted a missed pulse.

``ldq`` and ``ldq_cover`` were added later and run on their own with ``make formal ONLY=ldq,ldq_cover``, two at a time, on the 8-core machine at a load average of 10 to 16. The proof took 4 to 7 s and the cover run 13 to 22 s, which reached its cases in 5 to 18 steps. With the reader's next-pair register and the RAM's read data free outside the cycle after a read, the proof closes at the same depth of 4 steps in 13 s and the cover run takes 22 to 39 s and reaches its cases in 5 to 18 steps, at a load average of about 25. A bounded check of the same harness over 20 steps from reset, lemmas included, took 97 to 107 s and passed. On copies of the RTL, a bounded check of 12 to 20 steps with the lemmas left out (parameter ``LEMMAS`` 0) fails on a property for each of these faults: a header of exactly the room left dropped, a selected fragment without room kept, the prescale count reloaded one too high, the halves of a pair swapped in the waiting entry, the reservation of a cut copy counted down on odd beats, a read of a pair not yet written, ``ldq_axis_tlast`` on word 7 of every pair, a pair released while its last word waits, the port register loaded under backpressure, and a dropped pulse for an unselected header. No fault of the RTL was found.

With the RAM wrapper read in this way, every proof other than ``ldq``, ``ldq_cover`` and the three tasks of ``l1b_order.sby`` was run again with ``formal/run.py`` two at a time, at a load average of 13 to 23. All passed. ``evb_fifo`` took 9.6 s with its RAM model limited to the cycle after a read, the cover run of ``evb_slots`` 151 s, the cover run of ``l1b_flags`` 107 s and ``clu_cand`` 58 s, and the other proofs took 1 to 41 s. The 11 mutant proofs of ``dv/mutants/proven.tsv`` were run with ``dv/mutants/prove.py -j 2`` and all were proved, in 3 min 22 s of wall time.

With the L1A FIFO's read data taken into two read-ahead registers in the cycle after each read, ``l1b_order`` at 14 cycles took 66 s, its cover run 55 s, ``l1b_classes`` 174 s, ``l1b_flags`` 17 s and its cover run 147 s, at a load average of about 15. On the tree before that change, whose read-ahead stage kept an entry at the RAM output, ``l1b_order`` fails in step 9 on the type of a descriptor.
