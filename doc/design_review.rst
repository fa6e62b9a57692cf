Design review
=============

The plan was reviewed before design work by reviewers who had only the requirements and the plan, and a second set of cases was raised later against the plan. Each row below is a failing case that held for the plan, the fix taken into the design, and the test or run that covers it. Tests are entries of the test table and run with ``make test ONLY=<name>``.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - A filter reject that arrives after a builder has published its block leaves that block in the FIFO, and later fragments carry the wrong block.
     - high
     - Builders publish only after the filter has decided the event, and a reject rewinds the working pointer.
     - ``evb_smoke`` (rejects with the output stopped, block by block), ``evb_full``, ``readout_filter`` (rejects with and without backpressure, fragment by fragment)
   * - A resync while a long fragment is sent and 63 events are pending delays event 0 past 64 crossings, and the L1A in the resync crossing is lost.
     - high
     - The fragment in transmission is truncated at its next beat, and pending events become flushed runs that free the L1A FIFO at once.
     - ``evb_out_smoke`` (resyncs on every kind of beat), ``l1b_smoke`` (resync from FULL with an L1A in the resync crossing), ``readout_resync`` (event 0's last beat 39.5 crossings after a resync from FULL)
   * - A CRC error on a shower tower's trigger link zeroes its strips, so its 3 x 3 is read at the normal threshold.
     - high
     - Link error, unlock and mismatch flags travel with the strips, and a tower in error forces its 3 x 3 and sets its halo out bit.
     - ``trigger_lock`` (bad frame marks the tower), ``srp_smoke`` (every tower next to an error is FORCED), ``trigger_halo`` (bad frames on edge links set their out bits)
   * - After reset, or after the flag deadline is lowered, an L1A reads a row never written or 1,024 crossings old.
     - high
     - Each part carries a crossing stamp and a valid bit, and a stale or unwritten part forces every flag and marks the event.
     - ``l1b_smoke`` (never-written rows, wrong stamp after the wrap), ``readout_l1b`` (latency 960 after reset, deadline lowered under traffic), ``srp_smoke``
   * - Output backpressure fills the L1A FIFO and the next L1A gets no fragment.
     - medium
     - A lost L1A still takes an event number and gives a lost fragment in its place.
     - ``l1b_smoke`` (overflow into lost events), ``readout_backpressure`` (tready held past 64 L1As)
   * - A histogram window whose gap ends just after BC0 never sees the whole gap.
     - medium
     - The window index is taken modulo the orbit length and a window pass may cross BC0.
     - ``trigger_hist`` (gap ends at bunches 126, 127, 0, 1 and 2 of a 128-crossing orbit)
   * - Configuration applied at BC0 lands in the middle of an engine's sweep.
     - medium
     - The aligned crossing with BC0 is tagged and every stage swaps its copy when that crossing enters it.
     - ``trigger_config``, ``tpg_unit``, ``tpg_smoke``, ``tet_smoke``, ``srp_smoke``
   * - The first histogram orbit adds to random RAM contents.
     - medium
     - The first orbit of a run writes without reading.
     - ``trigger_hist`` (run after a run that filled the RAM), ``trigger_hist_two_state``
   * - After a word slip a locked receiver counts bad frames before it relocks, so only an unlock count of 1 meets the four-frame target.
     - medium
     - The hunter keeps running while locked and three good frames at another position move the lock.
     - ``trigger_lock`` (word slip with ``UNLOCK_COUNT`` 15, locked again on the third clean frame)
   * - The primitive part of a record spills into the flag column, so one macro sees two writes and a read in one crossing.
     - medium
     - The flag part has its own column of macros, and each crossing has two write phases and one read phase.
     - bound assertion in ``dv/bind/l1b`` (one access per macro per cycle), active in every test that includes gt_l1b, and ``readout_l1b`` (L1As on consecutive crossings around injected errors)
   * - With the whole 3 x 3 kept, a 512-beat block FIFO goes past half in about 3% of L1As.
     - high
     - Block FIFOs hold 1,024 beats and builders take rows. The target is measured on the shower and noise model, with the threshold-zero stress case beside it.
     - ``readout_throughput_target`` and ``readout_throughput_stress``, with the full 24,000-crossing runs in ``readout_throughput_long_*``
   * - A truncated readout packet swallows the next header.
     - low
     - A header marker inside a packet ends it with a length error and starts the new packet.
     - ``rin_smoke`` (every packet error), ``readout_errors`` (a truncated packet followed at once by the next)
   * - Two resyncs close together let an old packet close newer slots as missing.
     - low
     - Packets are matched on event number and bunch together.
     - ``rin_smoke`` (resync with old packets in flight), ``readout_resync`` (two resyncs five crossings apart with old packets on the links)
   * - The latency table omits the peak finder's wait for the next crossing.
     - none
     - No change. The primitive of crossing n reports the peak of crossing n - 1 by definition.
     - ``trigger_top`` (latency on every crossing), ``trigger_model`` (peak offset against ``scipy.signal.lfilter``)

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - After the timing receiver relocks one cycle late, every strobe is at phase 1 and a resync cannot clear out-of-sync.
     - high
     - A strobe carrying resync is accepted at any phase and redefines phase 0.
     - ``trigger_timing`` (resync at a shifted phase, no out-of-sync afterwards), ``tcd_smoke``
   * - One flush descriptor cannot hold pending events split by a second resync or an event-counter reset.
     - high
     - Pending, lost and flushed events are kept as runs of consecutive numbers, and a new run starts wherever the numbering breaks.
     - ``l1b_smoke`` (flushed events from two resyncs with an ECR), ``readout_resync`` (ECR and resync with events pending)
   * - A bad or missing readout packet makes the energy filter reject a good event.
     - high
     - An event with a link closed as missing, timed out or in error passes the filter and is marked incomplete.
     - ``evb_smoke`` (random errors with the filter on), ``readout_filter`` (an event with a bad link passes and is marked incomplete)
   * - The parity scrubber can make a staged but unapplied setting active.
     - medium
     - The scrubber repairs from a copy of the last applied value.
     - ``csr_shadow`` (repair from the last applied copy with a different value staged)
   * - A missing BC0 leaves the orbit number wrong without raising out-of-sync.
     - medium
     - A bunch-counter wrap without BC0 raises out-of-sync and increments the orbit count.
     - ``trigger_timing`` (missing BC0), ``tcd_smoke``

Code review
-----------

The landed block was read again against the specification. These cases held for the RTL or its testbench and were fixed.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - Both top-level testbenches tie every halo input idle, so the halo fail-safe, including a late corner halo, never runs through the top level.
     - high
     - A neighbour-tile model with eight ports (on time, late, dropped, wrong stamp, stopped) drives both benches, and an independent check of the suppression invariant runs on every readout test.
     - ``trigger_halo`` (out words and stamps), ``readout_halo_100`` and ``readout_halo_128`` (flag blocks, a late corner halo read at the minimal threshold, halo counters), ``readout_model`` (the invariant check fails on a dropped channel)
   * - With an orbit length that is not a multiple of 16, the last bunches of an orbit and the first of the next share halo ring entries, so one on-time word of each pair is counted missing every orbit.
     - medium
     - Incoming halo words are placed by crossing count, with each stamp matched to the crossing nearest the tile's newest out word using the orbit length.
     - ``srp_smoke`` (orbit 3,564 at the longest deadline over two wraps, with a late word next to each wrap), ``readout_halo_100``
   * - Sixteen resyncs or ECRs, each followed by an L1A while the output is stopped, fill the run queue, and the next run merges two runs whose fragments carry numbers that are not their own, with nothing reported.
     - high
     - A full run queue holds the throttle at FULL, every fragment of a merged run carries header status bit 9, and each merge counts in ``RUN_MERGES`` and raises ``IRQ_STATUS.RUN_MERGE``. A checker assertion states that no merge happens without the mark.
     - ``l1b_smoke`` (both merge cases), ``evb_out_smoke``, ``readout_runs`` (16 ECR and 4 resync breaks with the output held, every fragment against the model), ``make model`` (the output model fails without the mark on a join or a merge)
   * - An occupancy that sits at a throttle threshold makes ``throttle_o`` toggle between two states on successive cycles.
     - medium
     - Warning and busy levels are kept while the occupancy stays within a margin below the threshold (``THROTTLE_HYST``), and FULL and OUT_OF_SYNC still take effect at once.
     - ``tcd_smoke`` (hysteresis_settles, which first shows the toggling with the margins at zero), ``readout_throttle`` (the L1A FIFO hovering at both thresholds, checked cycle by cycle against the model)
   * - The readout input has a timeout port that nothing reads, because slot timeouts are made centrally.
     - low
     - The port is removed. ``RIN_TIMEOUT`` still sets the central slot timeouts.
     - ``rin_smoke``, ``readout_errors``
   * - The Murphi output model checks looser lost-L1A rules than the RTL follows, so it proves nothing about the rules that are built.
     - medium
     - The model follows the specified rules (every L1A lost after one loss until resync, an ECR deferred after a loss, 16 runs with joins and merges and their mark), and a second build checks the full queue at a reduced size.
     - ``make model`` (three models, no violation, every cover point reached), ``readout_runs`` (the join and merge sequences the model needs the mark for)
   * - A resync strobe one or two cycles after the strobe of an L1A that is lost lets the late loss report set FULL for the new sequence, so every later L1A becomes an empty event until the next resync.
     - high
     - A loss reported in a resync cycle or the cycle after leaves FULL alone, because it belongs to an L1A that the resync flushed.
     - ``make formal`` (``throttle_cause``, which fails on the earlier RTL), ``gt_tcd_chk`` in every test of the unit
   * - ``IRQ_STATUS.OUT_OF_SYNC`` is raised on entry to the state, not by every cause as specified, so a second cause after the bit is cleared goes unreported.
     - medium
     - Every cause raises the bit, whatever state is shown.
     - ``csr_status`` (out_of_sync_interrupt_per_cause, which fails on the earlier RTL)
   * - ``RIN_TIMEOUT`` at 0 acts as 1 in the RTL, where the specification says values below 2 act as 2.
     - low
     - The RTL and the register description follow the specification.
     - ``l1b_smoke`` (fields 0 and 1)
   * - An active trigger-path word upset a few cycles before the BC0-tagged crossing is copied into the pipeline before the scrubber reaches it, and the corrupted setting stays in use for up to an orbit.
     - high
     - Every shadowed word leaves the register block through a register that takes the last applied copy while the active parity is bad. The apply loads it together with the active copy, so no apply-to-use distance changes. A read of the active address still returns the stored copy.
     - ``trigger_parity_copy`` (top level), ``csr_shadow`` (bad_word_held_at_port, scrub_repairs_from_applied), ``gt_csr_chk`` in every test of the unit

Synthesis
---------

The full-size design was synthesized at the slow corner with 550 ps of the period held back for the layout (``make synth``). These paths missed the clock with that margin and were fixed in the RTL, without a timing exception.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing path
     - Severity
     - Fix
     - Covered by
   * - CRC-32 of a 128-bit beat with its byte mask, built as a chain about 40 gates deep (-462 ps).
     - high
     - One balanced parity tree per CRC bit.
     - ``common_crc`` (against ``zlib.crc32``), every readout test through the trailer check
   * - Piecewise-linear compression, fine-grain ratio and FIR tap products, each one multiply in one cycle (-234, -101 and -99 ps).
     - high
     - Multiplies split into partial products added in the next stage, one compression stage added and taken out of the output pad, so the primitive latency stays 32 cycles.
     - ``trigger_top`` (latency 32 on every crossing), ``tpg_unit``, ``tpg_smoke``
   * - Histogram window end and bunch check in the alignment unit (-264 and +7 ps).
     - medium
     - Offsets registered from the capture cycle and the end compare moved a stage earlier.
     - ``bxa_hist``, ``trigger_hist``, ``trigger_top``
   * - Run queue, slot timeout and descriptor pop of the latency buffer (-260 and -37 ps), and its row valid bits behind the read phase compare (-125 ps).
     - medium
     - Run queue and timeout compares pipelined, and row valid bits set a cycle after the write.
     - ``l1b_smoke``, ``readout_l1b``, ``readout_resync``
   * - APB read mux over every register block from ``paddr`` with 781 ps of input delay (-158 ps).
     - medium
     - The address is latched in the setup phase and decoded in a wait state, so every access takes one wait state.
     - ``csr_map`` (wait states, first access after reset), ``csr_top_map``
   * - Orbit and crossing counters of the timing unit straight from ``fc_strobe_i`` with 781 ps of input delay (-135 ps).
     - medium
     - The fast-command word, its strobe and the trigger links are registered at the top, and the output pad, the register apply and ``throttle_o`` are moved by one cycle so that everything the specification fixes at the ports keeps its cycle.
     - ``trigger_top`` (latency 32 on five seeds and every capture phase), ``trigger_timing``, ``csr_shadow``

Cluster finder
--------------

The plan of the cluster finder was reviewed against the requirements and the released specification before its RTL was written. Each case below held for the first plan and was fixed in it.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - A seed on tower 3 with little energy around it inside the tile and a jet in the north tile above it leaves isolated, although its true 3 x 3 is not. Twenty of the 32 towers are on the edge.
     - high
     - A seed on the tile edge always has isolation 0, and the downstream trigger decides with both tiles' primitives.
     - ``trigger_cluster`` (``edge_seeds_not_isolated``: seeds on all four edges and corners whose in-tile 3 x 3 would pass the compare)
   * - The primitive part has 41 spare bits, too few for the count and eight candidates, and writing candidates with the primitives could store one crossing's primitives with the previous crossing's candidates.
     - high
     - The candidates have a latency-buffer column of their own (three SECDED words with count and stamp in four more 256 x 256 macros), written once the crossing's candidates are complete and checked like the other parts. The L1A FIFO takes four 64 x 256 macros.
     - ``readout_candidates`` (stale, single-error and double-error candidate parts), every readout test (candidate block of every fragment against the model), ``l1b_smoke``, ``make synth`` (63 macros)
   * - A reader of the earlier layout takes the candidate block for the flag block and its block-0 marker check fails, and nothing in the header tells the layouts apart.
     - high
     - The candidates follow the flag block in a fixed-length block, and a format version in header word 1 names the layout.
     - ``readout_model`` (both versions parsed, a mismatched layout caught), the readout invariant check (blocks found by version), ``evb_out_smoke``
   * - A seed at 40 percent with 25 percent east, 25 percent south and 10 percent south-east loses its isolation when the core is the seed and its largest edge neighbour.
     - low
     - The core is the largest of the four 2 x 2 sums that contain the seed.
     - ``trigger_cluster`` (``corner_hit_keeps_isolation`` in all four directions)
   * - Two towers at 65,535 next to one at 60,000 give a candidate that does not show that its 3 x 3 was saturated.
     - low
     - The candidate energy is all ones when any tower of the 3 x 3 is at 65,535.
     - ``trigger_cluster`` (``saturated_tower``)
   * - A header word, eight one-word candidates and a CRC word need ten words on an eight-word lane.
     - low
     - Candidates are 16 bits, two to a word, and the edge is implied by the tower index.
     - ``trigger_top``, ``trigger_lock`` and ``trigger_cluster`` (lane 2 bit for bit on every crossing)
   * - The width of the lane port and its valid were not stated.
     - low
     - The lane data port has three lanes and the existing valid covers all three.
     - ``trigger_top``, ``trigger_lock`` (latency 32 cycles on every lane and crossing)
   * - A checkerboard of equal values gives four seeds, not the eight of the directed case.
     - low
     - The eight-seed case uses every second tower of rows 0 and 2 above their neighbours.
     - ``trigger_cluster`` (``eight_seeds_per_tile``)
   * - The seed threshold was "at least" while every other threshold is "above".
     - low
     - The seed threshold is strict.
     - ``trigger_cluster`` (``seed_at_threshold``: Et at, one below and one above the threshold)

Channel timing
--------------

The plan of channel timing was reviewed against the requirements and the released specification before its RTL was written. Each case below held for the first plan and was fixed in it. The event-slot model then found two more cases, listed last, in which a decision of a slot closed early could reach the slot after it was opened again.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - L1As 5 crossings apart put packet k + 1 right behind packet k. Its tag word matches while the last decisions of packet k are still in flight, and the rule that a younger match closes older open slots closes slot k as missing, about one event in seven at 1 MHz, even with timing off.
     - high
     - A packet leaves the open set in the cycle its trailer, a header marker or an error ends it, and its slot closes when its last decision retires. Every channel carries its slot index through the decision pipeline.
     - ``readout_timing_cases`` (``back_to_back_late_last``, ``timeout_after_trailer``, ``header_inside_packet``), ``rin_smoke`` (``timing_packet_ends``), ``readout_throughput_timing``, ``make model`` (ended slot never matched or timed out)
   * - With packet words on consecutive cycles, a two-entry channel buffer is overwritten by channel c + 2 before channel c is written to the derandomizer.
     - high
     - The buffer holds three channels (288 bits per link), so the derandomizer entry and its write rate stay as they are.
     - every fragment of ``readout_timing_modes`` and ``readout_timing_cases`` against the model, ``gt_rin_zs_chk`` (``buffer_entry_free_a``, ``write_samples_a``) in every readout test
   * - A crystal of a tower inside a high tower's 3 x 3 with a late pulse is kept by the minimal threshold, then dropped by suppress mode, which suppresses it past the minimal threshold.
     - high
     - Suppress mode drops only where the channel was judged at the normal threshold (LOW towers in selective mode, towers not FORCED in global mode) and never a force-mask channel. Elsewhere a late channel is kept and listed.
     - ``readout_timing_cases`` (``suppress_by_flag``, ``global_mode_drop``, ``force_mask_late``), the readout invariant check with timing suppression in ``readout_timing_modes``
   * - A timeout of a filling slot closes it while a decision is in flight. If the decision were dropped only by a check of the slot state on its arrival, the slot could be released, broadcast again and matched in between, and the decision would land in the new event.
     - medium
     - A timeout or an error of a filling slot kills its decisions in flight in the same cycle.
     - ``make model`` (decision lands only in its own event's slot), ``rin_smoke``, ``gt_rin_slots_chk``, ``readout_timing_cases`` (``timeout_after_trailer``, ``crc_error_late``)
   * - A resync that leaves decisions in flight lets a stale decision count against slot 0 once it is opened again.
     - medium
     - A resync empties the decision pipeline.
     - ``make model``, ``readout_timing_cases`` (``resync_in_pipeline``)

Review of the channel-timing landing
------------------------------------

The landed channel timing was read again with its layouts and its closure. These cases held for that tree and were fixed.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - The descriptor of gt_l1b and the close valid of gt_rin left their units through logic after a register (the timing broadcast and its resync), so in a chip they would cross three units in one cycle, and the unit layouts had to give five event-builder inputs 56 percent of the period.
     - medium
     - The descriptor and its valid leave gt_l1b from an output register with the pop handshake, and the close valid leaves gt_rin straight from its register. The event builder drops a close in a resync cycle itself. Only the meta word and the read grant, which answer a request in its own cycle, keep a larger input delay, at 52 percent.
     - every readout test against the model, ``evb_slots``, ``rin_slots``, ``l1b_order`` and ``l1b_classes`` (``make formal``), the port check of ``make pnr``
   * - A packet cut by a header marker a few words in can follow two packets of its link whose channel decisions are still in flight, a third deciding packet that the event-slot model did not hold.
     - low
     - The model holds three deciding packets per link, and a deeper variant holds four L1As in flight. No violation was found. The checker rule that no close may meet a waiting close of its link was too strict for a close with an error, which carries no sums, and now applies to closes with data only.
     - ``make model``, ``readout_third_packet``
   * - Mutant m52 was waived on an argument, because its equivalence run paired the builder's accumulator registers by name.
     - low
     - A miter of the product builder and the mutated copy proves their outputs equal in every cycle.
     - ``make mutant-proofs``

Calibration sequencer
---------------------

The plan of the calibration sequencer was reviewed against the requirements and the released specification before its RTL was written. Each case below held for the first plan and was fixed in it.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - At a latency of 500 the pulse fired at crossing F is read by the L1A at about F + 500, beyond a DELAY of at most 255, so the pulse is taken as physics and the marked L1A has no pulse.
     - high
     - ``DELAY`` is 1 to 1,023 and is the latency plus the front end's pulse offset. The test front end carries the pulse through its own latency, so a wrong ``DELAY`` gives a fragment without the pulse.
     - ``calibration_cases_delay_past_max_latency`` (``DELAY`` 962 at a latency of 960), the pulse checked in the channels and the trigger block of every calibration fragment
   * - With ``PERIOD`` 2 a start written one orbit later on one tile than on the others makes that tile fire in the other orbits, so none of its pulses meets an L1A.
     - high
     - A start only arms the sequencer, which begins at the first orbit start after the next ECR or resync, the command at which the central trigger starts its own schedule.
     - ``calibration_start_mid_orbit``, the central trigger's own copy of the schedule in every calibration test
   * - A tile that repeats a refused pulse injects pulse p - 1 while the others inject p, mixes steps in one event and never ends.
     - medium
     - The schedule advances on every firing, whatever the outcome. The read-out, refused, missed and skipped counters and the calibration word let software run pulses again.
     - ``calibration_busy``, ``calibration_fifo_full``, ``calibration_missed``, ``calibration_early_late``
   * - With repeats, a resync just after a step advanced flushes its last event while the count already took it, or makes duplicates.
     - medium
     - Removed with the case above. A resync changes neither the schedule nor a pending crossing.
     - ``calibration_resync``
   * - The calibration load was given as 0.30 at 256 crossings per firing, where it is 0.40, and at 128 crossings it exceeds the output capacity with physics on top.
     - low
     - The load is 104 / (``PERIOD`` x N). Calibration with suppression off beside 1 MHz physics needs at least 256 crossings per firing, and the throughput run uses 512.
     - ``calibration_cases_throughput`` and its long run
   * - With N = 128, ``PERIOD`` 1 and ``DELAY`` 128 the calibration crossing of one pulse is the firing crossing of the next, so every other firing is skipped as pending.
     - low
     - A calibration crossing is decided before a firing in the same crossing.
     - ``calibration_cases_delay_equal_to_period``, ``cal`` (unit test), the proof ``cal_record``
   * - A ``DELAY`` across BC0 with a new amplitude staged reports the new amplitude for a pulse fired with the old one, and ``STEPS`` or a count lowered below the current position makes an equality test never match.
     - low
     - The firing latches step, pulse, amplitude and mask into the pending record, and the step and sequence ends compare as at least.
     - ``calibration_cases_settings_before_read``, ``calibration_cases_count_and_steps_lowered``, ``calibration_cases_delay_across_bc0``

Review of the calibration landing
---------------------------------

The landed calibration sequencer was read again with its layouts and its closure. These cases held for that tree and were fixed.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - The calibration mark left gt_cal one AND-OR gate after ``xing_start`` of the timing broadcast, so in a chip its path would cross gt_tcd, gt_cal and gt_l1b in one cycle, and the port check did not follow it.
     - medium
     - gt_cal sends the calibration crossing from registers (``begins``, ``open`` and the record word), and gt_l1b picks the mark with its own ``xing_start``. gt_cal keeps the decision, and a checker bound to gt_top asserts that it and gt_l1b agree in every calibration crossing. The port check follows every input of a unit with a launching latency that another unit drives, this one included.
     - ``calibration_resync_cut`` (a resync strobe with an L1A at phase 1 of a calibration crossing), ``cal``, ``l1b_smoke``, every ``calibration_*`` and ``readout_resync*`` test against the model with ``gt_top_cal_chk``, the proof ``cal_record``, the port check of ``make pnr``
   * - The registered descriptor dropped its valid for the cycle after every pop, and the output handler waited for the next one, so flushed fragments left every four cycles and empty ones every five instead of every two, and the first fragment after a resync from FULL came at 47.1 crossings.
     - medium
     - gt_l1b forms the head after the pop from the run queue's next run and an L1A FIFO entry read ahead, so its output register shows the next descriptor in the cycle after a pop, and the output handler sends a header in the cycle it takes a descriptor.
     - ``readout_back_to_back_flushed``, ``readout_back_to_back_empty``, ``readout_resync``, the proofs ``l1b_order``, ``l1b_classes``, ``evb_out_pop`` and ``evb_out_length``, ``make model``
   * - With a histogram window that ends at the last bunch of the orbit, auto-align staged its delays 14 cycles after the capture that ends the run, after the apply of the next BC0, so they acted an orbit late. With the window ending at the bunch before it, ``APPLIED`` was set on time while the delays still acted an orbit late.
     - medium
     - The window index takes one stage, so the delays are staged nine cycles after the ending capture at the ports. Delays staged after the apply of the BC0 that follows the run are loaded into the active copies with the staging write, and ``APPLIED`` is set with ``DONE``.
     - ``trigger_hist_apply_last_bunch``, ``trigger_hist_apply_bunch_before_last``, ``trigger_hist_apply_across_bc0``, ``trigger_hist_apply_ends_at_bc0``, ``bxa_hist``, the calibration mask runs ``calibration_cases_hist_mask_on`` and ``_off`` with a window that ends at the last bunch
   * - Mutant m31 was waived, because the runner of the mutant proofs ran equivalence configurations only, although ``make formal`` proved the mutant equal to the product.
     - low
     - The proof of m31 is a miter with prove and search tasks like the other SymbiYosys miters of ``make mutant-proofs``, and m31 is listed as proved.
     - ``make mutant-proofs``
   * - The proof that every L1A gives one descriptor in order was bounded at 12 cycles, which reaches neither a full L1A FIFO nor a full run queue, so the lost-event path was proved only by the Murphi models and simulation.
     - medium
     - The L1A FIFO and the run queue depths are parameters, and the order proof runs at small depths that its bound reaches, with covers of a full FIFO, a lost L1A and a full run queue.
     - ``l1b_order`` and its cover run in ``make formal``

Missing transverse energy
-------------------------

The plan of the transverse-energy sums was reviewed against the requirements and the released specification before its RTL was written. The reviewer found the arithmetic widths, the spare bits of the candidate part, the L1A FIFO width and the pipeline window sound. Each case below held for the first plan and was fixed in it.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - With ``CX[5]`` 1,024, shift 10 and ``Et`` 4,000 on tower 5, word 1 of the candidate block becomes non-zero where the released layout has zero, and nothing in the fragment says so. Zero words look the same whether the sums are off or zero.
     - medium
     - ``MET_CFG.ENABLE`` (reset 0) turns the sums on. The enable bit is stored with the sums, sent on lane 2 and marked by header status bit 13. Block positions and lengths do not change, so the format version stays.
     - ``readout_met_enable``, ``readout_met_sums``, ``trigger_met`` (enable cleared and set mid-run)
   * - With shift 10 and one tower 3 above ``MET_MIN``, ``CX`` -100 gives -1 and ``CX`` 100 gives 0, so a floor biases every component of every tile by half a step.
     - medium
     - The sums are rounded to nearest by adding half a step before the shift.
     - ``trigger_met`` (exact half steps, positive and negative), ``met_unit``
   * - On a 64-crossing orbit the 33 words of a geometry take about 100 cycles to write, so a BC0 inside the burst applies half of them for a whole orbit. The FIR taps, strip map, compression table and thresholds have the same exposure.
     - medium
     - ``CTRL.SHADOW_HOLD``: while it is set no BC0 applies a staged word, and the first BC0 after it is cleared applies every staged word together. It resets clear.
     - ``trigger_met_hold`` (coefficients, taps and strip map), ``csr_hold``
   * - A tile spanning 40 degrees of azimuth with a uniform ``Et`` of 1,000 gives about (22,200, 22,200), not the near-zero sums that the first test plan expected. Components cancel only across tiles.
     - low
     - Expected values come from the model. Cancellation is checked with one deposit under the coefficients of two opposite tile positions, whose sums must be negatives within one step.
     - ``trigger_met`` (opposite positions)
   * - At a latency of 100 an L1A in crossing 1,000 reads crossing 900, while the first readout check compared with the lane words of crossing 1,000 and took its values from the design. ``INJECT`` could flip only codeword 0 of the candidate part, and the sums are in codeword 2.
     - low
     - Readout expectations come from the model's record of the crossing that the L1A reads. ``INJECT.WORD`` selects the codeword of the candidate part.
     - ``readout_met_sums`` (latency 100), ``readout_met_inject`` (single and double errors in codeword 2), ``l1b_smoke``

Local-DAQ port
--------------

The plan of the local-DAQ port was reviewed against the requirements, the plan and the released specification before its RTL was written. The first plan had a blocking mode, in which the new unit could hold the main port between fragments so that the local copy was lossless. Four of the five cases below were in that mode, and the fourth showed that a lossless port at a quarter of the main width cannot meet the recovery target, so the mode was removed. The main port is the lossless path in every run, and the local port is a copy that never slows it. The reviewer found the largest fragment (630 beats), the buffer of 1,024 beats in two macros, the load of the local port at the target traffic (0.48, or 0.64 under 25% backpressure) and the read slots sound.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - With the local port stopped and 124 beats free, a 200-beat fragment has passed the output handler's hold check when software selects blocking mode. The hold rises too late for it, and admission finds no room, so either the no-drop rule breaks or the writer overruns unread beats.
     - high
     - Blocking mode removed. A selected fragment that does not fit is dropped whole and counted, and the settings in force at a header decide for the whole fragment.
     - ``readout_ldq_cfg_write`` (``LDQ_CFG`` written in each cycle around a header with the buffer nearly full, against the model), ``ldq_unit``, the proof ``ldq``
   * - In blocking mode with 631 beats free, an empty fragment waiting in the main port's registers is admitted after the handler has taken a 630-beat fragment, which then no longer fits. The margin was counted from the port, not from the descriptor.
     - medium
     - Removed with blocking mode. Admission compares each header's length with the room left when the header is decided, whatever is in flight.
     - ``readout_ldq_room`` (a fragment of exactly the room left is admitted, one beat more is dropped), ``readout_ldq_fill``, the proof ``ldq`` and its cover of an exact fit
   * - In blocking mode with suppression off and 25% local backpressure, a 622-beat fragment takes 3,317 local cycles. The empty events behind a few of them fill the L1A FIFO, and a long run reaches lost fragments and FULL.
     - medium
     - Removed with blocking mode. The local port never holds the main one, so the throttle sees only the main port's backpressure.
     - ``readout_throughput_ldq_stopped``, ``readout_throughput_ldq_target`` and ``readout_throughput_ldq_off`` (main stream, throttle and occupancy equal to the same traffic without the local port), and their long versions
   * - In blocking mode with 1,014 beats buffered, a resync with an L1A starts nothing on the main port until 632 beats are free, and each flushed fragment sets the hold again, so event 0 leaves after about 380 crossings.
     - medium
     - Removed with blocking mode. The recovery target is met on the main port, and the local port's lag after a resync is bounded by its buffer (1,024 beats, 512 crossings) and specified.
     - ``readout_ldq_resync_target`` (the resync case with every kind selected, the local port running and stopped, main figure unchanged), ``readout_ldq_resync_copy``
   * - A word waits on the local port with ``ldq_axis_tready`` low when the mode is set to off. Lowering the valid breaks AXI4-Stream and cuts a fragment, and keeping it contradicts "off never asserts valid".
     - low
     - Clearing the enable stops new copies from the next header, completes the copy in progress and lets the buffer drain with the valid held. Only after reset with the enable clear is the valid never asserted.
     - ``readout_ldq_enable`` (enable cleared under local backpressure with fragments queued, then set again), ``readout_ldq_disabled``, the proof ``ldq`` (stable data under backpressure)

Review of the transverse-energy landing
---------------------------------------

The landed tree of the transverse-energy sums was read again. These cases held for it and were fixed before the layout and formal closure of the local-DAQ port, which use the same lint, CI and proof runner.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - Three hand-written RTL files (the port list of gt_l1b, the calibration settings struct and a derandomizer declaration) differed from the formatter's output, and nothing checked it.
     - low
     - The files are formatted, ``make lint`` compares every RTL file with the formatter's output and fails on a difference or a missing formatter, and the register package is generated formatted.
     - ``make lint``
   * - A clean-clone CI run took 63 to 84 minutes with its stages one after another, against an aim of half an hour, and the local-DAQ port adds to it.
     - medium
     - Every stage runs at once, each job holds a slot of one pool with a slot per processor, and every runner starts its longest jobs first from committed measured times.
     - ``.ci/run`` on a clean clone (25.6 minutes, stage times in the README)
   * - The proof ``evb_out`` took 293 to 616 s against the 600 s that the proof runner allows, so a loaded CI machine could fail a landing on it.
     - medium
     - The proof is three tasks, and the length bound is proved by k-induction with lemmas instead of PDR. No property was dropped or weakened.
     - ``evb_out_pop``, ``evb_out_bound``, ``evb_out_length`` and ``evb_out_cover`` in ``make formal``
   * - With a histogram window ending at bunch 0 and ``CAPTURE_PHASE`` 1 the specification asked for ``BX_OFFSET`` of at least 1 but gave no outcome at 0, no test ran that setting, and the rule of which apply takes the delays named a cycle that neither the design nor the model used.
     - low
     - The specification gives the outcome at ``BX_OFFSET`` 0 (the delays act from the next BC0, no crossing mixes old and new delays) and counts an apply in the cycle of the run's last capture, as the design does. The model stages the delays nine cycles after that capture at the ports.
     - ``trigger_hist_apply_phase1_offset1``, ``trigger_hist_apply_phase1_offset0``

Review of the local-DAQ landing
-------------------------------

The landed tree of the local-DAQ port was read again. These cases held for it and were fixed.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - The macros give read data only in the cycle after the read. Their models kept ``rd_out`` until the next read, and two units relied on it: the L1A FIFO read-ahead of ``gt_l1b`` kept an entry at the RAM output beside its spare register while new L1A records were written, and the reader of ``gt_ldq`` kept its prefetched pair there while the writer wrote. With models that show the old word in a write cycle and an unknown value after an idle one, descriptors carried unknown event numbers and local copies differed from the main stream. No test could show it, because the models were kinder than the platform's.
     - high
     - The macro models give an unknown value after a cycle with ``ce_in`` low and the old word after a write, and the flop form of the RAM wrapper gives x in simulation and a free value in proofs in every cycle that does not follow a read, so unit tests at flop size show the same fault. The L1A FIFO read-ahead takes each read's data into one of two registers in the cycle after the read, and the local-DAQ reader takes it into its current-pair or a new next-pair register then. Every figure is kept: two-beat fragments every two cycles, one local word a cycle, resync at 34.5 crossings. The gate-level runs use the same models.
     - ``common_ram_*``, ``l1b_smoke``, ``ldq_unit``, ``readout_l1a_fifo_*``, ``readout_read_ahead``, ``readout_ldq_reader_*``, ``readout_spy_traffic``, ``readout_derandomizer_held``, ``readout_back_to_back_*``, ``readout_resync``, the proofs ``l1b_order`` (fails on the old read-ahead in step 9), ``l1b_classes`` and ``ldq`` (fails on the old reader) with read data free outside the cycle after a read, and ``gls_short``
   * - ``gt_ldq`` and its proof harness picked the type, the length and the calibration bit of a header by literal bit positions, apart from the header that the output handler builds, so a change of the header format could leave the local port selecting by the wrong bits.
     - low
     - The header beat and its status bits are one packed structure in ``gt_pkg``, which the output handler builds and ``gt_ldq``, its checkers, the cover modules and the proof harnesses read.
     - ``ldq_unit``, ``readout_ldq_*``, ``evb_out_smoke``, the proofs ``ldq`` and ``evb_out_*``
   * - With a histogram window that ends at bunch 0, ``CAPTURE_PHASE`` 1 and ``BX_OFFSET`` 0, ``HIST_STATUS.APPLIED`` and the active ``LINK_DELAY`` copies showed the auto-align delays an orbit before they acted, and the specification asked software to avoid the setting.
     - medium
     - At ``BX_OFFSET`` 0 the apply in the cycle of the run's last capture no longer counts. The delays wait in the staging copies, and the next BC0 loads them, sets ``APPLIED`` and puts them in force from its own BC0-tagged crossing. Every other setting is as released, and the restriction has left the specification.
     - ``trigger_hist_apply_*`` (in every case the delays act from the BC0 at which ``APPLIED`` rises and the active copies never show delays not in force, against the model), ``bxa_hist``, the checker assertion ``late_apply_tag_a``
   * - The model and the design differed on ``REJECT_COUNT`` and ``HEADER_MISMATCH`` in two overload cases, and the specification did not say what ``HEADER_MISMATCH`` counts at a resync strobe, so the counters were compared with a margin.
     - low
     - The model counts the reject decision of an event that a resync later flushes, as specified. The specification gives, in cycles at the ports, which packets near a resync are checked against the old slots, which against the new ones and which are dropped uncounted, as the design does, and the model follows it without a margin.
     - ``readout_overload_reject``, ``readout_overload_mismatch``, ``readout_runs``

Review of the released block
----------------------------

The released block was read again as a whole. These cases held for it and were fixed.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - A resync strobe at phase 2 at the ports of a firing crossing reached the sequencer's decision a cycle late, so the sequencer fired a test pulse, advanced its step and pulse, and left a calibration crossing pending, and a bunch-0 crossing cut there counted as the first crossing of an orbit.
     - high
     - ``gt_cal`` takes the port register of the fast commands and cancels the decision when it carries resync. The calibration crossing is still decided in the cut crossing. A strobe at phase 3 or later does not cut the crossing short for the sequencer.
     - ``calibration_cases_cut_firing``, ``calibration_cases_cut_orbit_start``, ``calibration_cases_cut_pending``, ``calibration_model``, ``cal``, ``cal_resync_cut_after_l1a``, the proofs ``cal_record`` and ``cal_pulse``, the checker of ``gt_cal``
   * - ``CMD.HIST_START`` during the last pass of a run, after the BC0 inside it, let the abandoned run end before the restart: ``DONE`` rose with ``BUSY`` still set, the phases were replaced and, with auto-align, the abandoned run staged its delays.
     - medium
     - The command ends the run in progress and cuts the capture pipeline and its end stages, and a finish in the cycle of the command is dropped. The specification states in port terms which BC0 starts a run.
     - ``trigger_hist_restart_*``, ``trigger_hist_start_after*``, ``bxa_hist``, the checkers of ``gt_bxa``
   * - The false path from ``rst_n`` applied to every unit layout, where ``rst_n`` is the synchronized reset driving the asynchronous clears directly, so recovery and removal were timed at neither corner, and the SDC's unit sections never applied in synthesis, which gave the current design as an object rather than its name.
     - medium
     - The false path applies to the chip port of ``gt_top`` alone. The sign-off report gives recovery and removal at both corners and the check fails on negative slack or on no timed reset path. Buffers at the root of the reset net after the clock tree meet removal. ``make synth`` times both checks with the reset net ideal, like the clock.
     - ``make pnr`` (``pnr/check.py``), ``make synth`` (``syn/report.py``)
   * - The specification gave no cycle at which a histogram run ends after its last capture, so ``CMD.HIST_START`` written up to eight cycles later could abandon the run or follow it, and the model ended the run at that capture. Read literally, it also set ``APPLIED`` at the BC0 after such a command for the delays of the run before it, so ``DONE`` and ``APPLIED`` could read set for a run whose delays were not yet applied.
     - low
     - The specification gives the end of a run as nine cycles after its last capture and sets ``APPLIED`` after a command only for the delays of a later run, as the design does. The model follows both.
     - ``trigger_hist_restart_end*``
