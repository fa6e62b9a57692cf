Test plan
=========

Giau-TRC is verified by the cocotb tests of the test table (``dv/tests/<unit>/table.py``), which score
the design against the Python model in ``dv/model/gt_model``, ``scipy.signal.lfilter`` and
``zlib.crc32``. Unit tests drive one unit, and the top-level tests run ``gt_top`` in
``gt_trigger_tb`` or ``gt_readout_tb`` with every bound checker. ``make test`` runs them on the
simulator and ``make coverage`` runs them again under Verilator, which measures line and branch
coverage of the RTL and counts the cover points below.

Every cover point is a named cover property in a bound module ``gt_<unit>_cov`` under
``dv/bind/<unit>/`` and is reported as ``<module>.<label>``. The coverage report fails when a point is
never hit, when a point of such a module is missing from this plan, and when a point named here is
missing from the coverage data. The tests named beside a point are those written to reach it. Other
tests may hit it too.

Coverage targets
----------------

.. list-table::
   :header-rows: 1
   :widths: 40 20 40

   * - Measure
     - Target
     - Scope
   * - lines
     - 90%
     - every unit ``rtl/<unit>/`` and the whole RTL
   * - branches
     - 90%
     - every unit ``rtl/<unit>/`` and the whole RTL
   * - cover points
     - every point hit
     - this plan

The macro models under ``rtl/macros`` and everything under ``dv/`` are not counted. Code that no
simulation can run is excluded in ``dv/coverage/exclusions.tsv``, each row with its reason.

Timing and throttle
-------------------

The throttle shows the highest state that applies, so any state can follow any other in principle.
The points are the states and the transitions that the specification's causes produce: occupancy
rising and falling through the warning and busy levels, a lost L1A, out-of-sync raised in ready and
in full, and the resync that clears both.

The latency buffer reports a lost L1A after the unit has broadcast it, so the loss of an L1A whose
strobe comes just before a resync strobe is reported in the resync cycle or the cycle after. That
loss belongs to the sequence before the resync and must leave FULL clear. ``tcd_full_cause`` places
the resync strobe by the unit's own broadcast and by the loss report rather than by a fixed cycle
count, so it reaches both cycles whatever the depth of the pipeline.

.. list-table::
   :header-rows: 1
   :widths: 34 38 28

   * - Case
     - Cover point
     - Tests
   * - throttle READY
     - ``gt_tcd_cov.c_throttle_ready``
     - ``readout_top``
   * - throttle WARNING
     - ``gt_tcd_cov.c_throttle_warning``
     - ``readout_top``, ``readout_backpressure``
   * - throttle BUSY
     - ``gt_tcd_cov.c_throttle_busy``
     - ``readout_backpressure``, ``readout_throughput_off``
   * - throttle FULL
     - ``gt_tcd_cov.c_throttle_full``
     - ``readout_backpressure``, ``readout_resync``
   * - throttle OUT_OF_SYNC
     - ``gt_tcd_cov.c_throttle_out_of_sync``
     - ``trigger_timing``
   * - READY to WARNING
     - ``gt_tcd_cov.c_throttle_ready_to_warning``
     - ``readout_backpressure``
   * - WARNING to READY
     - ``gt_tcd_cov.c_throttle_warning_to_ready``
     - ``readout_backpressure``
   * - WARNING to BUSY
     - ``gt_tcd_cov.c_throttle_warning_to_busy``
     - ``readout_backpressure``
   * - BUSY to WARNING
     - ``gt_tcd_cov.c_throttle_busy_to_warning``
     - ``readout_backpressure``
   * - BUSY to FULL, an L1A lost
     - ``gt_tcd_cov.c_throttle_busy_to_full``
     - ``readout_backpressure``, ``readout_resync``
   * - FULL to READY at a resync
     - ``gt_tcd_cov.c_throttle_full_to_ready``
     - ``readout_backpressure``
   * - READY to OUT_OF_SYNC
     - ``gt_tcd_cov.c_throttle_ready_to_out_of_sync``
     - ``trigger_timing``
   * - FULL to OUT_OF_SYNC
     - ``gt_tcd_cov.c_throttle_full_to_out_of_sync``
     - ``readout_throttle_states``
   * - OUT_OF_SYNC to READY at a resync
     - ``gt_tcd_cov.c_throttle_out_of_sync_to_ready``
     - ``trigger_timing``, ``readout_throttle_states``
   * - L1A in the resync crossing
     - ``gt_tcd_cov.c_l1a_in_resync_crossing``
     - ``readout_resync``, ``readout_resync_misplaced`` (resync at every phase, after a misplaced strobe),
       ``calibration_cases_resync_l1a``, ``calibration_cases_resync_phase``
   * - BC0 at the wrong bunch count
     - ``gt_tcd_cov.c_bc0_early``
     - ``trigger_timing``
   * - missing BC0
     - ``gt_tcd_cov.c_bc0_missing``
     - ``trigger_timing``, ``readout_throttle_states``
   * - strobe at the wrong phase
     - ``gt_tcd_cov.c_strobe_phase``
     - ``trigger_timing``
   * - missing strobe
     - ``gt_tcd_cov.c_strobe_missing``
     - ``trigger_timing``
   * - loss of an L1A before a resync, reported in the resync strobe cycle
     - ``gt_tcd_cov.c_lost_reported_in_resync``
     - ``tcd_full_cause``
   * - loss of an L1A before a resync, reported in the cycle after the resync strobe
     - ``gt_tcd_cov.c_lost_reported_after_resync``
     - ``tcd_full_cause``

Trigger links and alignment
---------------------------

.. list-table::
   :header-rows: 1
   :widths: 34 38 28

   * - Case
     - Cover point
     - Tests
   * - lock from power-up
     - ``gt_lrx_cov.c_first_lock``
     - ``lrx_smoke``, ``trigger_lock``
   * - bad frame that keeps the lock
     - ``gt_lrx_cov.c_bad_frame_kept_lock``
     - ``lrx_smoke``, ``trigger_lock``
   * - word slip, lock moved at once
     - ``gt_lrx_cov.c_word_slip``
     - ``lrx_smoke``, ``trigger_lock``
   * - unlock after the unlock count
     - ``gt_lrx_cov.c_unlock``
     - ``lrx_smoke``, ``trigger_lock``
   * - relock after an unlock
     - ``gt_lrx_cov.c_relock``
     - ``lrx_smoke``, ``trigger_lock``
   * - histogram window inside one orbit
     - ``gt_bxa_cov.c_hist_window_before_bc0``
     - ``bxa_hist``, ``trigger_hist``
   * - histogram window across BC0
     - ``gt_bxa_cov.c_hist_window_across_bc0``
     - ``bxa_hist``, ``trigger_hist``
   * - histogram run to its end
     - ``gt_bxa_cov.c_hist_run_end``
     - ``bxa_hist``, ``trigger_hist``
   * - masked capture inside the histogram window
     - ``gt_bxa_cov.c_hist_mask_inside_window``
     - ``bxa_hist``, ``calibration_cases_hist_mask_on``
   * - ``CMD.HIST_START`` during a histogram run, which abandons it
     - ``gt_bxa_cov.c_hist_run_abandoned``
     - ``bxa_hist`` (``restart_in_last_pass``), ``trigger_hist_restart_before_*``,
       ``trigger_hist_restart_after*``, ``trigger_hist_restart_end1_align1``
   * - ``CMD.HIST_START`` while the end of a run is in the pipeline, up to the cycle before ``DONE``
     - ``gt_bxa_cov.c_hist_end_abandoned``
     - ``bxa_hist`` (``restart_in_last_pass``)
   * - auto-align after a window that ends at the last bunch (window start 0)
     - ``gt_bxa_cov.c_hist_window_before_bc0``, ``gt_bxa_cov.c_hist_run_end``
     - ``trigger_hist_apply_last_bunch``
   * - auto-align after a window that ends at the bunch before the last (window start 127)
     - ``gt_bxa_cov.c_hist_window_across_bc0``, ``gt_bxa_cov.c_hist_run_end``
     - ``trigger_hist_apply_bunch_before_last``
   * - auto-align after a window across BC0 that ends mid-orbit (window start 64)
     - ``gt_bxa_cov.c_hist_window_across_bc0``, ``gt_bxa_cov.c_hist_run_end``
     - ``trigger_hist_apply_across_bc0``
   * - auto-align after a window that ends at bunch 0, after the BC0 strobe of its last crossing
       (window start 1)
     - ``gt_bxa_cov.c_hist_window_across_bc0``, ``gt_bxa_cov.c_hist_run_end``
     - ``trigger_hist_apply_ends_at_bc0``
   * - auto-align after a window that ends at bunch 0 with ``CAPTURE_PHASE`` 1, so the last capture of
       the run falls in the apply cycle (``BX_OFFSET`` 1)
     - ``gt_bxa_cov.c_hist_window_across_bc0``, ``gt_bxa_cov.c_hist_run_end``
     - ``trigger_hist_apply_phase1_offset1``
   * - the same with ``BX_OFFSET`` 0, where the BC0-tagged aligned crossing is that last capture
     - ``gt_bxa_cov.c_hist_window_across_bc0``, ``gt_bxa_cov.c_hist_run_end``
     - ``trigger_hist_apply_phase1_offset0``
   * - ``CMD.HIST_START`` during a pass across BC0, before that BC0 and 2, 14 and 27 cycles after its
       strobe, with and without auto-align
     - ``gt_bxa_cov.c_hist_window_across_bc0``, ``gt_bxa_cov.c_hist_run_end``
     - ``trigger_hist_restart_before_*``, ``trigger_hist_restart_after*``
   * - ``CMD.HIST_START`` 1, 8, 9 and 10 cycles after the last capture of a run with auto-align, and 8
       and 9 cycles after it without
     - ``gt_bxa_cov.c_hist_window_across_bc0``, ``gt_bxa_cov.c_hist_run_end``
     - ``trigger_hist_restart_end*``
   * - a first ``CMD.HIST_START`` with no run in progress completing 0, 1, 2 and 3 cycles after a BC0
       strobe, with the capture in the strobe cycle and a window from bunch 0
     - ``gt_bxa_cov.c_hist_run_end``
     - ``trigger_hist_start_after*``

The ``trigger_hist_apply_*`` tests run a two-orbit histogram run with auto-align on a 128-crossing
orbit, with links whose gaps end up to four positions apart, and read ``HIST_STATUS`` and then the
active copy of one ``LINK_DELAY`` word, in turn, once in every crossing from the run's start to two
orbits after it. ``HIST_STATUS.APPLIED`` must first read set in the crossing that the model gives, and
every lane word must equal the model's, so the new delays must act from the aligned crossing that the
model gives. That crossing must be the BC0-tagged aligned crossing of the BC0 at which ``APPLIED`` is
seen to rise, with no aligned crossing on other delays after it. Every active ``LINK_DELAY`` word read
must hold the delays of the last aligned crossing before the read or those that act from the
BC0-tagged aligned crossing of the last BC0 applied before it, so the active copies never show
delays that are not in force. With the first four windows ``CAPTURE_PHASE`` is 2, and ``APPLIED`` sets
in the crossing of the BC0 that follows the last capture of the run. The two ``phase1`` tests capture
in phase 1, so that capture is in the apply cycle of its own BC0. With ``BX_OFFSET`` 1 ``APPLIED``
must first read set in the crossing after that BC0, the active ``LINK_DELAY`` words read in the middle
of that orbit must hold the new delays, and the model must give the BC0-tagged aligned crossing of
that BC0 as the first with them. With ``BX_OFFSET`` 0 the same hold for the next BC0, and the words
read in the middle of the orbit before it must hold the old delays.

The ``trigger_hist_restart_before_*`` and ``trigger_hist_restart_after*`` tests use a 64-crossing
orbit, ``CAPTURE_PHASE`` 3 and one-orbit runs with ``WINDOW_START`` 56, so every pass crosses a BC0.
Every link ends its gap at a bunch drawn afresh for every orbit, and in every orbit another link has no
gap and another ends it too early for an auto-align delay, so no two runs give the same phases,
``HIST_NO_GAP``, ``HIST_OUT_OF_RANGE`` or delays. A first run ends, the interrupt is cleared and a
second run starts, and a third command lands during the second run's pass, 27 cycles before the BC0
that the pass crosses or 2, 14 or 27 cycles after its strobe. ``HIST_STATUS`` is read in every crossing
and one other histogram, interrupt, status or ``LINK_DELAY`` register after it. ``BUSY`` and ``DONE``
must never read set together, ``BUSY`` must stay set and ``DONE`` and ``APPLIED`` clear from the second
command until the model's restarted run ends, and until then the phases, ``HIST_NO_GAP``,
``HIST_OUT_OF_RANGE``, the staging and active ``LINK_DELAY`` words and ``IRQ_STATUS.HIST_DONE`` must
hold what the first run left. Every phase word must be read after the abandoned run would have ended.
After the restarted run the results must be the model's, and every lane word is compared with the
model. The test also runs the model without the third command and requires the abandoned run's results
and delays to differ from the first run's.

The ``trigger_hist_restart_end*`` tests run the same traffic and the first two runs, and the third
command completes 1, 8, 9 or 10 cycles after the last capture of the second run. That capture is found
from the timing before any access is made, and the model's run must end with it. Up to 8 cycles the
command abandons the run, so the model must log the abandon and give two results, ``BUSY`` must stay set
and ``DONE`` and ``APPLIED`` clear until the next run ends, and until then the phases, ``HIST_NO_GAP``,
``HIST_OUT_OF_RANGE`` and the staging and active ``LINK_DELAY`` words must hold what the first run left,
with ``IRQ_STATUS.HIST_DONE`` clear. From 9 cycles the run has ended, so the model must give three
results, and after the command the results must be the second run's and ``HIST_DONE`` set. With
auto-align its delays must then read in the staging copies and, from the next BC0, in the active copies,
while ``APPLIED`` stays clear until the next run ends.
Reads within two cycles of the end of the run are left to the model comparison, and every result,
interrupt and delay word must be read between the command and the end of the next run. The second run's
results and delays must differ from the first run's.

Cluster finder
--------------

The cases are built from exact tower ``Et`` at the top level, and each test also checks that the
model finds the seeds, isolation, error or energy that the case is about.

``trigger_cluster_random`` sends a random tile on every second crossing for 16 orbits of 64
crossings. The tiles are dense small values around the seed threshold, two or three levels that form
plateaus and equal neighbours, eight-seed grids, showers (some on a tower corner), towers near
saturation, flat tiles, sparse tiles and seeds whose isolation compare falls at equality. New
settings are written mid-orbit in every orbit and take effect at the next BC0, and six of the orbits
hold one register field at an extreme: ``CLU_SEED`` at 0 and 65,535, ``CLU_CFG.SHIFT`` at 0 and 15
and ``CLU_CFG.ISO_FRAC`` at 0 and 255. Bunch mismatches, broken CRCs and an unlock put towers in
error. Besides comparing lane 2, the test checks on the model's crossings that:

* every case of the table below was reached, and every extreme was in force on a crossing with seeds,
* a second implementation of the rules, written in the test, gives the model's candidates on every
  crossing,
* each of eleven misreadings of the rules would have changed lane 2 on some crossing (an inclusive
  threshold or isolation compare, ties given to the higher index, isolation on the edge, a core of
  the seed and one neighbour, no saturation rule, an energy or sum that wraps, the error or
  fine-grain bit taken from the wrong towers, and descending order),
* the settings switched one crossing early or late would have changed lane 2 at half of the BC0
  changes or more.

``settings_extremes`` in ``trigger_cluster`` covers the same field extremes with directed tiles, and
also the isolation compare at equality with ``ISO_FRAC`` 128. The candidate part of the latency
buffer is read in ``readout_candidates`` with a corrected single error, a double error, rows not
written since reset and, once the buffer has wrapped, rows that hold an older stamp, all with 25%
random output backpressure. The last two are read with ``L1B_LATENCY`` at 0, which reads the row of
the L1A's own crossing before it is written.

.. list-table::
   :header-rows: 1
   :widths: 34 38 28

   * - Case
     - Cover point
     - Tests
   * - equal neighbours, only the lower index a seed
     - ``gt_clu_cov.c_equal_neighbours``
     - ``trigger_cluster``, ``trigger_cluster_random``
   * - flat 2 x 2 plateau
     - ``gt_clu_cov.c_flat_plateau``
     - ``trigger_cluster``, ``trigger_cluster_random``
   * - eight seeds in one tile
     - ``gt_clu_cov.c_eight_seeds``
     - ``trigger_cluster``, ``trigger_cluster_random``
   * - seed on the tile edge
     - ``gt_clu_cov.c_edge_seed``
     - ``trigger_cluster``, ``trigger_cluster_random``
   * - seed on a tile corner
     - ``gt_clu_cov.c_corner_seed``
     - ``trigger_cluster``, ``trigger_cluster_random``
   * - corner hit that keeps its isolation
     - ``gt_clu_cov.c_corner_hit_isolated``
     - ``trigger_cluster``, ``trigger_cluster_random``
   * - local maximum at the seed threshold
     - ``gt_clu_cov.c_seed_at_threshold``
     - ``trigger_cluster``, ``trigger_cluster_random``
   * - seed one above the threshold
     - ``gt_clu_cov.c_seed_above_threshold``
     - ``trigger_cluster``, ``trigger_cluster_random``
   * - tower in error in a seed's 3 x 3
     - ``gt_clu_cov.c_error_in_cluster``
     - ``trigger_cluster``, ``trigger_cluster_random``
   * - saturated tower in a seed's 3 x 3
     - ``gt_clu_cov.c_saturated_tower``
     - ``trigger_cluster``, ``trigger_cluster_random``
   * - cluster settings changed at BC0
     - ``gt_clu_cov.c_settings_change_at_bc0``
     - ``trigger_cluster``, ``trigger_cluster_random``, ``trigger_config``

Transverse-energy sums
----------------------

``met_unit`` drives ``gt_met`` alone with random and corner tower ``Et``, error bits and settings,
changed at BC0-tagged crossings, and compares every crossing with a reference of the specification
written in the test. The directed cases are one tower with each of the coefficients 1,024, -1,024,
-2,048 and 2,047, exact half steps of both signs, every tower at 65,535 with the largest
coefficients at shift 0 and 10, ``Et`` at ``MET_CFG.MIN`` and one above, a tower in error with both
coefficients zero and with one non-zero at ``Et`` 0, the enable cleared and set at BC0, and a reset
with crossings in flight. The points of ``gt_met_cov`` are taken in the stage that shifts and clamps an
enabled crossing, except the setting changes, which are taken as the copies are loaded.

The directed cases of ``trigger_met`` are built from exact tower ``Et`` as in the cluster cases, and
each also checks the model's sums against values worked by hand. The shadow hold is tested in
``trigger_met_hold``, which checks on every crossing that the old or the new settings are used whole,
and that half a geometry and a design that ignored the hold would both have changed the lanes.

``trigger_met_random`` sends a random tile on every second crossing for 14 orbits of 64 crossings
(showers, full-range and sparse tiles, towers near saturation, flat tiles, a lone saturated tower,
towers at the threshold and exact half steps at the orbit's shift). New coefficients, threshold and
shift are written mid-orbit in every orbit, some of them under the hold and some over a decoy set.
One orbit has the sums off, and others hold the shift at 0 and 15 and every coefficient at its
largest. Bunch mismatches, broken CRCs and an unlock put towers in error. Besides comparing lane 2,
the test checks on the model's crossings that the sums equal numpy sums over whole arrays, that each
of ten misreadings of the rules would have changed lane 2 (a floor, halves away from zero, an
inclusive threshold, no clamp, saturation from towers without a coefficient or from no tower, the
error bit from every tower or only from towers that take part, the enable ignored, and a shift one
too large), and that each of thirteen cases was reached.

The points of ``gt_top_met_cov`` are bound to ``gt_top`` and watch only its ports: the register
writes, the applies in the cycle after a BC0 strobe and words 5 and 6 of lane 2.

.. list-table::
   :header-rows: 1
   :widths: 34 38 28

   * - Case
     - Cover point
     - Tests
   * - clamp to 24 bits acted
     - ``gt_met_cov.c_clamp``
     - ``met_unit``, ``trigger_met``, ``trigger_met_random``
   * - saturation bit from a tower at 65,535 without a clamp
     - ``gt_met_cov.c_tower_saturated``
     - ``met_unit``, ``trigger_met``, ``trigger_met_random``
   * - error bit set
     - ``gt_met_cov.c_error``
     - ``met_unit``, ``trigger_met``, ``trigger_met_random``
   * - exact positive half step rounded
     - ``gt_met_cov.c_half_positive``
     - ``met_unit``, ``trigger_met``, ``trigger_met_random``
   * - exact negative half step rounded
     - ``gt_met_cov.c_half_negative``
     - ``met_unit``, ``trigger_met``, ``trigger_met_random``
   * - enable set at BC0
     - ``gt_met_cov.c_enable_set``
     - ``met_unit``, ``trigger_met``, ``trigger_met_random``
   * - enable cleared at BC0
     - ``gt_met_cov.c_enable_cleared``
     - ``met_unit``, ``trigger_met``, ``trigger_met_random``
   * - coefficients changed at BC0
     - ``gt_met_cov.c_coefficients_change_at_bc0``
     - ``met_unit``, ``trigger_met``, ``trigger_met_random``
   * - sum clamped to 24 bits
     - ``gt_top_met_cov.c_met_clamped``
     - ``trigger_met``, ``trigger_met_random``
   * - saturated tower without a clamp
     - ``gt_top_met_cov.c_met_saturated_unclamped``
     - ``trigger_met``, ``trigger_met_random``
   * - error bit set
     - ``gt_top_met_cov.c_met_error_bit``
     - ``trigger_met``, ``trigger_met_random``
   * - negative sum
     - ``gt_top_met_cov.c_met_negative_sum``
     - ``trigger_met``, ``trigger_met_random``
   * - ``MET_ENABLE`` cleared mid-run
     - ``gt_top_met_cov.c_met_enable_cleared``
     - ``trigger_met``, ``trigger_met_random``
   * - ``MET_ENABLE`` set mid-run
     - ``gt_top_met_cov.c_met_enable_set``
     - ``trigger_met``, ``trigger_met_random``
   * - coefficients or ``MET_CFG`` applied at BC0
     - ``gt_top_met_cov.c_met_settings_applied``
     - ``trigger_met``, ``trigger_met_random``
   * - BC0 under the hold with staged words
     - ``gt_top_met_cov.c_hold_apply_skipped``
     - ``trigger_met_hold``
   * - BC0 inside the coefficient burst under the hold
     - ``gt_top_met_cov.c_hold_burst_across_bc0``
     - ``trigger_met_hold``
   * - first BC0 after the hold applies the words staged under it
     - ``gt_top_met_cov.c_hold_released_apply``
     - ``trigger_met_hold``, ``trigger_met_random``
   * - taps or strip map staged under the hold across a BC0, then applied
     - ``gt_top_met_cov.c_hold_taps_released``
     - ``trigger_met_hold``
   * - hold cleared in the apply cycle
     - ``gt_top_met_cov.c_hold_cleared_in_apply_cycle``
     - ``trigger_met_hold``
   * - hold set in the apply cycle
     - ``gt_top_met_cov.c_hold_set_in_apply_cycle``
     - ``trigger_met_hold``

Selective readout
-----------------

A halo is on time when the lookup finds the word of its bunch, and missing otherwise. It is late when
the word of a bunch arrives after the lookup of that bunch found it missing. Each port has its own
three points.

.. list-table::
   :header-rows: 1
   :widths: 34 38 28

   * - Case
     - Cover point
     - Tests
   * - port n on time, late, missing
     - ``gt_srp_cov.c_halo_n_on_time``, ``gt_srp_cov.c_halo_n_late``, ``gt_srp_cov.c_halo_n_missing``
     - ``srp_smoke``
   * - port ne on time, late, missing
     - ``gt_srp_cov.c_halo_ne_on_time``, ``gt_srp_cov.c_halo_ne_late``,
       ``gt_srp_cov.c_halo_ne_missing``
     - ``srp_smoke``
   * - port e on time, late, missing
     - ``gt_srp_cov.c_halo_e_on_time``, ``gt_srp_cov.c_halo_e_late``, ``gt_srp_cov.c_halo_e_missing``
     - ``srp_smoke``
   * - port se on time, late, missing
     - ``gt_srp_cov.c_halo_se_on_time``, ``gt_srp_cov.c_halo_se_late``,
       ``gt_srp_cov.c_halo_se_missing``
     - ``srp_smoke``
   * - port s on time, late, missing
     - ``gt_srp_cov.c_halo_s_on_time``, ``gt_srp_cov.c_halo_s_late``, ``gt_srp_cov.c_halo_s_missing``
     - ``srp_smoke``
   * - port sw on time, late, missing
     - ``gt_srp_cov.c_halo_sw_on_time``, ``gt_srp_cov.c_halo_sw_late``,
       ``gt_srp_cov.c_halo_sw_missing``
     - ``srp_smoke``
   * - port w on time, late, missing
     - ``gt_srp_cov.c_halo_w_on_time``, ``gt_srp_cov.c_halo_w_late``, ``gt_srp_cov.c_halo_w_missing``
     - ``srp_smoke``
   * - port nw on time, late, missing
     - ``gt_srp_cov.c_halo_nw_on_time``, ``gt_srp_cov.c_halo_nw_late``,
       ``gt_srp_cov.c_halo_nw_missing``
     - ``srp_smoke``
   * - flag LOW
     - ``gt_srp_cov.c_flag_low``
     - ``srp_smoke``, ``readout_top``
   * - flag MEDIUM
     - ``gt_srp_cov.c_flag_medium``
     - ``srp_smoke``, ``readout_top``
   * - flag HIGH_NB
     - ``gt_srp_cov.c_flag_high_nb``
     - ``srp_smoke``, ``readout_throughput_target``
   * - flag FORCED
     - ``gt_srp_cov.c_flag_forced``
     - ``srp_smoke``, ``readout_errors``

Latency buffer and derandomizers
--------------------------------

Each SECDED memory is read with a corrected single error and with a double error. The latency
buffer is also read at rows that are stale or were never written, and each of its three parts is
marked on its own.

.. list-table::
   :header-rows: 1
   :widths: 34 38 28

   * - Case
     - Cover point
     - Tests
   * - primitive part, single error
     - ``gt_l1b_cov.c_lbuf_prim_single``
     - ``l1b_smoke``, ``readout_l1b``
   * - primitive part, double error
     - ``gt_l1b_cov.c_lbuf_prim_double``
     - ``l1b_smoke``, ``readout_l1b``
   * - primitive part, stale row
     - ``gt_l1b_cov.c_lbuf_prim_stale``
     - ``l1b_smoke``, ``readout_l1b``
   * - flag part, single error
     - ``gt_l1b_cov.c_lbuf_flag_single``
     - ``l1b_smoke``, ``readout_l1b``
   * - flag part, double error
     - ``gt_l1b_cov.c_lbuf_flag_double``
     - ``l1b_smoke``, ``readout_l1b``
   * - flag part, stale row
     - ``gt_l1b_cov.c_lbuf_flag_stale``
     - ``l1b_smoke``, ``readout_l1b``
   * - candidate part, single error
     - ``gt_l1b_cov.c_lbuf_cand_single``
     - ``l1b_smoke``, ``readout_candidates``
   * - candidate part, double error
     - ``gt_l1b_cov.c_lbuf_cand_double``
     - ``l1b_smoke``, ``readout_candidates``
   * - candidate part, stale row
     - ``gt_l1b_cov.c_lbuf_cand_stale``
     - ``l1b_smoke``, ``readout_l1b``, ``readout_candidates``
   * - derandomizer, single error
     - ``gt_rin_cov.c_derand_single``
     - ``rin_smoke``, ``readout_l1b``
   * - derandomizer, double error
     - ``gt_rin_cov.c_derand_double``
     - ``rin_smoke``, ``readout_l1b``

The macros give read data only in the cycle after the read, so a consumer that keeps a word must take
it into a register of its own. The following top-level tests aim at the places where a consumer could
go on using the RAM output, and each compares every fragment and every local-DAQ word with the model
and reads the readout counters at the end.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Test
     - Case
   * - ``readout_l1a_fifo_bursts``
     - four bursts of 20 L1As at the 3-crossing spacing, the main port held through the first twelve of
       each and then ready, so queued descriptors are taken back to back while new L1A records are
       written, and an ECR before the second and fourth burst
   * - ``readout_l1a_fifo_short``
     - 80 L1As at the minimum spacing behind a held main port, every built event rejected by the
       filter and the others empty, until the L1A FIFO is full and L1As are lost, then the port made
       ready with L1As still coming and a resync while about twenty fragments wait, so rejected, empty,
       lost and flushed fragments leave back to back
   * - ``readout_l1a_fifo_resync``
     - four bursts of 12 L1As, each ended by a resync with an L1A while descriptors wait, twice with
       the main port held and twice at 50% backpressure
   * - ``readout_spy_traffic``
     - the spy armed three times under Poisson traffic with 25% backpressure, each capture read back
       while fragments flow, after up to 300 idle cycles and with idle cycles between reads, and four
       of its beats read again later
   * - ``readout_derandomizer_held``
     - suppression off, eight L1As behind a main port held for 80 crossings, three more while it
       drains at 25% backpressure and a second hold in the drain, so the builders stop reading the
       derandomizers while packets keep arriving, with BUSY reached and no L1A lost

Readout inputs and suppression
------------------------------

.. list-table::
   :header-rows: 1
   :widths: 34 38 28

   * - Case
     - Cover point
     - Tests
   * - slot closed normally
     - ``gt_rin_cov.c_close_ok``
     - ``rin_smoke``, ``readout_top``
   * - slot closed missing
     - ``gt_rin_cov.c_close_missing``
     - ``rin_smoke``, ``readout_errors``
   * - slot closed timed out
     - ``gt_rin_cov.c_close_timeout``
     - ``rin_smoke``, ``readout_errors``
   * - slot closed with error
     - ``gt_rin_cov.c_close_error``
     - ``rin_smoke``, ``readout_errors``
   * - suppression off
     - ``gt_rin_cov.c_zs_mode_off``
     - ``rin_smoke``, ``readout_throughput_off``
   * - global suppression
     - ``gt_rin_cov.c_zs_mode_global``
     - ``rin_smoke``, ``readout_top``
   * - selective suppression
     - ``gt_rin_cov.c_zs_mode_selective``
     - ``rin_smoke``, ``readout_throughput_target``
   * - channel kept by the force mask
     - ``gt_rin_cov.c_zs_forced_channel``
     - ``rin_smoke``, ``readout_filter``
   * - slot opened with timing in flag mode
     - ``gt_rin_cov.c_time_mode_flag``
     - ``rin_smoke``, ``readout_timing_modes``
   * - slot opened with timing in suppress mode
     - ``gt_rin_cov.c_time_mode_suppress``
     - ``rin_smoke``, ``readout_timing_modes``
   * - normal close with late channels listed
     - ``gt_rin_cov.c_time_listed``
     - ``rin_smoke``, ``readout_timing_modes``
   * - judged channel exactly at TLO
     - ``gt_rin_cov.c_time_at_low``
     - ``rin_smoke``, ``readout_timing_cases``
   * - judged channel exactly at THI
     - ``gt_rin_cov.c_time_at_high``
     - ``rin_smoke``, ``readout_timing_cases``
   * - judged channel with S exactly at A
     - ``gt_rin_cov.c_time_amp_at_min``
     - ``rin_smoke``, ``readout_timing_cases``
   * - timed channel with samples below the pedestal
     - ``gt_rin_cov.c_time_below_pedestal``
     - ``rin_smoke``, ``readout_timing_cases``
   * - judged channel with saturated samples
     - ``gt_rin_cov.c_time_saturated``
     - ``rin_smoke``, ``readout_timing_cases``
   * - late channel dropped on a LOW tower in suppress mode
     - ``gt_rin_cov.c_time_late_low``
     - ``rin_smoke``, ``readout_timing_cases``
   * - late channel kept on a MEDIUM tower in suppress mode
     - ``gt_rin_cov.c_time_late_medium``
     - ``rin_smoke``, ``readout_timing_cases``
   * - late channel kept on a HIGH_NEIGHBOURHOOD tower in suppress mode
     - ``gt_rin_cov.c_time_late_high_nb``
     - ``rin_smoke``, ``readout_timing_cases``
   * - late channel kept on a FORCED tower in suppress mode
     - ``gt_rin_cov.c_time_late_forced_tower``
     - ``rin_smoke``, ``readout_timing_cases``
   * - late channel kept by the force mask where dropping is allowed
     - ``gt_rin_cov.c_time_late_force_mask``
     - ``rin_smoke``, ``readout_timing_cases``
   * - late channel dropped in global mode
     - ``gt_rin_cov.c_time_drop_global``
     - ``rin_smoke``, ``readout_timing_cases``
   * - late channel last in a packet that the next packet follows at once
     - ``gt_rin_cov.c_time_late_last_next_packet``
     - ``rin_smoke``, ``readout_timing_cases``
   * - timeout within three cycles after a trailer, or of an ended slot
     - ``gt_rin_cov.c_time_timeout_after_trailer``
     - ``rin_smoke``, ``readout_timing_cases``
   * - header marker inside a packet with decisions in flight
     - ``gt_rin_cov.c_time_marker_in_flight``
     - ``rin_smoke``, ``readout_timing_cases``
   * - CRC error with decisions in flight
     - ``gt_rin_cov.c_time_crc_in_flight``
     - ``rin_smoke``, ``readout_timing_cases``
   * - resync with a channel in the decision pipeline
     - ``gt_rin_cov.c_time_resync_in_flight``
     - ``rin_smoke``, ``readout_timing_cases``

Channel timing
--------------

``readout_model`` checks the timing rule of the model against cases worked by hand: ``S`` exactly at
``A`` and one count above it, channels exactly at ``TLO`` and at ``THI`` and one count outside each,
samples below the pedestal, six saturated samples of 32,767 (the largest ``S`` and ``W``, at a mean of
exactly 2.5 samples) and a window with ``TLO`` above ``THI``. It also checks which channels are judged,
kept, listed and dropped in every zero-suppression mode, for every flag and with the force mask, the
late masks and listed count of slots closed normally and with an error, the timing words of a version 2
data block, the settings in force after a BC0, and that the shower and noise model without pile-up
gives the samples it gave before pile-up was added.

``readout_timing_modes`` runs nine phases of two or three orbits of 128 crossings: selective and
global suppression, each with timing off, flag and suppress, no suppression with timing off and
suppress, and a last selective phase whose window has ``TLO`` above ``THI``. The settings of each
phase are staged in the middle of the orbit before it and applied at the BC0 that starts it, and L1As
fall in the two crossings before each change, in the BC0 crossing and in the one after it. The front
ends send the shower and noise model with pile-up, and in 6% of the packets one channel sits at an
edge of the phase's rule (at ``TLO``, at ``THI``, one count past each, ``S`` at ``A`` and one count
above, saturated, below the pedestal). Every fragment is compared bit for bit with the model, and the
readout counters and ``RL_COUNT_E`` of every link are read and compared. Each phase must have its own
settings in force, version 2 fragments exactly when timing is on, listed channels when timing is on
with suppression, and dropped channels only in suppress mode. The readout invariant must find late
channels in medium and high-interest towers, and every one of them kept.

``readout_timing_bc0`` places an L1A in the crossing just before each of five BC0s that change the
zero-suppression and timing settings, and one in each BC0 crossing. The slot of the first opens in
phase 3 of the BC0 crossing, after the apply, so it takes the new values. The test also builds every
fragment with the values read before the apply, and each normal fragment of such an L1A must differ
from it, so the test tells the two readings apart.

``readout_throughput_timing`` repeats the three throughput cases over 3,000 crossings with pile-up and
the timing settings of the throughput target. The target case must stay at or below WARNING with an
occupancy high-water mark under 512 beats, and the case without suppression must reach BUSY and lose no
L1A. Every normal fragment must carry version 2 and every other fragment version 1, and the mean normal
fragment, timing words included, is reported. With ``READOUT_LONG`` set, the
``readout_throughput_long_timing_*`` entries run the same cases over 24,000 crossings.

``readout_timing_cases`` holds one directed test for each case that the timing decisions make hard
for the readout inputs. Every fragment is compared bit for bit with the model, the readout invariant
checks every fragment in a selective mode, and ``RL_COUNT_E`` and the other readout counters of every
link are read at the end of each test and compared with the model's. Each test also checks on the
model's fragments that its channels come out kept, listed or dropped as the case was built.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Test
     - Case
   * - ``back_to_back_late_last``
     - six L1As 3 crossings apart, packets on consecutive cycles and a late channel 24 in every packet,
       in flag mode and then in suppress mode, with no slot closed as missing
   * - ``timeout_after_trailer``
     - ``RIN_TIMEOUT`` 16 and the slot's timeout 5 to 8 cycles after the trailer while the decision of
       the late channel 24 is in flight (closed normally), 1 to 4 cycles after it (either outcome, the
       test logs the one seen) and 5 to 8 cycles before it (timed out)
   * - ``header_inside_packet``
     - the next packet's header after word 2, 5, 32, 33 or 77 of a packet, right after a late channel,
       so the slot closes with a length error and the next packet fills its own slot without a
       decision of the cut one
   * - ``window_edges``
     - ``TLO`` 45 and ``THI`` 83, with ``32 W`` exactly at each bound, one count and one sample outside
       each, and one count inside
   * - ``amplitude_edges``
     - ``TIME_AMP`` 300 in suppress mode, with ``S`` at ``A``, one below and one above, in late, early
       and in-time shapes
   * - ``below_pedestal``
     - ``TIME_PED`` 400, samples below, at and one above the pedestal, ``S`` of 0, and channels whose
       decision would differ without the clamp
   * - ``saturated``
     - samples of 32,767 with no pedestal, at ``THI`` 80, one count inside and past it, and ``W`` of 0
   * - ``force_mask_late``
     - suppress mode on LOW towers with force masks: a late channel with its bit set is kept and
       listed, and a forced channel below the threshold is kept and not judged
   * - ``suppress_by_flag``
     - selective mode 3 and timing mode 3, with late channels above the normal threshold and between the
       thresholds on LOW, MEDIUM, HIGH_NB and FORCED towers (row 0, the north halo enabled and missing)
   * - ``global_mode_drop``
     - the same packets in global mode, where late channels are dropped except on FORCED towers and
       force-mask channels
   * - ``crc_error_late``
     - CRC, length-field and trailer-marker errors in packets with late channels, which leave empty
       masks and list nothing
   * - ``resync_in_pipeline``
     - a resync 1 to 8 cycles after the trailers of late-last packets and 2 cycles after a late channel
       inside a packet, so the event is flushed and events 0 to 2 after it carry no old decision, while
       an earlier version 2 fragment with every channel kept is cut on the stream
   * - ``settings_mid_orbit``
     - four sets of timing settings, each written mid-orbit and applied at the next BC0, with L1As 3
       crossings before the BC0 (old settings, packets after the apply) and in the BC0 crossing (new
       settings), the last set with mode 0 and version 1 fragments

``readout_third_packet`` sends, on every link, two back-to-back packets whose last channels are late,
then a packet cut by the header marker of the next one two words in, and two more whole packets, with
L1As 3 crossings apart and channel timing in flag and then suppress mode. On links 16 to 31 the second
packet is itself cut after its channel 0, and links 24 to 31 wait 1 to 8 idle cycles before the cut
packet, so the cut comes while the decisions of the two packets before it are in flight. Every fragment
is compared bit for bit with the model, the cut packet must close its slot with a length error, and no
slot may be closed as missing.

Readout energy filter
---------------------

The points count decisions with the filter enabled.

.. list-table::
   :header-rows: 1
   :widths: 34 38 28

   * - Case
     - Cover point
     - Tests
   * - below the minimum, rejected
     - ``gt_evb_cov.c_filter_below_min``
     - ``evb_smoke``, ``readout_filter``
   * - in the window
     - ``gt_evb_cov.c_filter_in_window``
     - ``readout_filter``
   * - above the maximum, rejected
     - ``gt_evb_cov.c_filter_above_max``
     - ``evb_smoke``, ``readout_filter``
   * - incomplete event, passed
     - ``gt_evb_cov.c_filter_incomplete``
     - ``evb_smoke``, ``readout_filter``
   * - incomplete event out of the window, passed
     - ``gt_evb_cov.c_filter_incomplete_out_of_window``
     - ``evb_smoke``, ``readout_filter``

Fragments
---------

The points watch the event stream. A fragment counts when its header beat is taken, and a truncated
fragment when its trailer is taken.

.. list-table::
   :header-rows: 1
   :widths: 34 38 28

   * - Case
     - Cover point
     - Tests
   * - normal fragment
     - ``gt_evb_out_cov.c_fragment_normal``
     - ``evb_out_smoke``, ``readout_top``
   * - empty fragment
     - ``gt_evb_out_cov.c_fragment_empty``
     - ``evb_out_smoke``, ``readout_backpressure``
   * - rejected fragment
     - ``gt_evb_out_cov.c_fragment_rejected``
     - ``evb_out_smoke``, ``readout_filter``
   * - lost fragment
     - ``gt_evb_out_cov.c_fragment_lost``
     - ``evb_out_smoke``, ``readout_backpressure``
   * - flushed fragment
     - ``gt_evb_out_cov.c_fragment_flushed``
     - ``evb_out_smoke``, ``readout_resync``
   * - incomplete fragment
     - ``gt_evb_out_cov.c_fragment_incomplete``
     - ``evb_out_smoke``, ``readout_errors``
   * - fragment truncated at a resync
     - ``gt_evb_out_cov.c_fragment_truncated``
     - ``evb_out_smoke``, ``readout_resync``
   * - beat held under backpressure
     - ``gt_evb_out_cov.c_fragment_held``
     - ``evb_out_smoke``, ``readout_backpressure``
   * - normal fragment with a bad candidate part
     - ``gt_evb_out_cov.c_fragment_cand_bad``
     - ``evb_out_smoke``, ``readout_candidates``
   * - candidate block with eight candidates
     - ``gt_evb_out_cov.c_fragment_cand_eight``
     - ``evb_out_smoke``
   * - version 2 fragment, an event with channel timing
     - ``gt_evb_out_cov.c_fragment_version_two``
     - ``evb_full``, ``readout_timing_modes``
   * - version 2 block with a link closed in error
     - ``gt_evb_out_cov.c_fragment_version_two_link_error``
     - ``evb_full``, ``readout_timing_cases``
   * - version 2 fragment truncated at a resync
     - ``gt_evb_out_cov.c_fragment_version_two_truncated``
     - ``evb_full``, ``readout_timing_cases``
   * - normal fragment with status bit 13, transverse-energy sums on
     - ``gt_evb_out_cov.c_fragment_met_normal``
     - ``readout_met_sums``
   * - empty fragment with status bit 13
     - ``gt_evb_out_cov.c_fragment_met_empty``
     - ``readout_met_busy``
   * - rejected fragment with status bit 13
     - ``gt_evb_out_cov.c_fragment_met_rejected``
     - ``readout_met_sums``
   * - status bit 13 with a corrected candidate part
     - ``gt_evb_out_cov.c_fragment_met_corrected``
     - ``readout_met_inject``
   * - candidate block with a non-zero sum
     - ``gt_evb_out_cov.c_fragment_met_sums``
     - ``readout_met_sums``, ``readout_throughput_met``
   * - two-beat fragment presented two cycles after another
     - ``gt_top_cov.c_two_beat_back_to_back``
     - ``readout_l1a_fifo_short``, ``readout_back_to_back_empty``
   * - L1A strobe while a beat is held on the main port
     - ``gt_top_cov.c_l1a_output_held``
     - ``readout_l1a_fifo_bursts``
   * - resync strobe while a beat is held on the main port
     - ``gt_top_cov.c_resync_output_held``
     - ``readout_l1a_fifo_resync``

Registers
---------

.. list-table::
   :header-rows: 1
   :widths: 34 38 28

   * - Case
     - Cover point
     - Tests
   * - staged write applied at BC0
     - ``gt_csr_cov.c_shadow_write_applied``
     - ``csr_shadow``, ``trigger_config``
   * - scrub repair of an active word
     - ``gt_csr_cov.c_scrub_repair``
     - ``csr_shadow``, ``csr_top_shadow``
   * - spy capture of a whole fragment
     - ``gt_csr_spy_cov.c_spy_capture``
     - ``csr_spy``
   * - spy capture cut at 512 beats
     - ``gt_csr_spy_cov.c_spy_capture_truncated``
     - ``csr_spy``
   * - spy window read while a beat is presented on the main port
     - ``gt_top_cov.c_spy_read_in_traffic``
     - ``readout_spy_traffic``
   * - write of ``LDQ_CFG``, applied at the write
     - ``gt_csr_cov.c_ldq_cfg_write``
     - ``csr_map``, ``csr_shadow``
   * - write of ``LDQ_CFG`` with no byte strobe
     - ``gt_csr_cov.c_ldq_cfg_write_no_strobes``
     - ``csr_map``
   * - write of ``LDQ_CFG`` while ``CTRL.SHADOW_HOLD`` is set
     - ``gt_csr_cov.c_ldq_cfg_write_held``
     - ``csr_hold``
   * - write of ``LDQ_CFG`` in the apply cycle
     - ``gt_csr_cov.c_ldq_cfg_write_meets_apply``
     - ``csr_shadow``
   * - scrub repair of ``LDQ_CFG``
     - ``gt_csr_cov.c_ldq_cfg_repair``
     - ``csr_shadow``
   * - write of ``LDQ_CFG`` in the cycle of its repair
     - ``gt_csr_cov.c_ldq_cfg_write_meets_repair``
     - ``csr_shadow``
   * - write of ``LDQ_STATUS`` with ``HIGH_WATER`` above zero
     - ``gt_csr_cov.c_ldq_high_water_clear``
     - ``readout_ldq_registers``
   * - write of ``LDQ_STATUS`` in a cycle in which the fill changes
     - ``gt_csr_cov.c_ldq_high_water_clear_fill_change``
     - ``readout_ldq_registers``
   * - fragment copied to the local-DAQ buffer
     - ``gt_csr_cov.c_ldq_copied``
     - ``readout_ldq_registers``, ``readout_ldq_resync_copy``
   * - counter clear in the cycle of a copied fragment
     - ``gt_csr_cov.c_ldq_copied_meets_clear``
     - ``readout_ldq_counter_clear``
   * - selected fragment dropped
     - ``gt_csr_cov.c_ldq_dropped``
     - ``readout_ldq_registers``, ``readout_ldq_cfg_write``
   * - counter clear in the cycle of a dropped fragment
     - ``gt_csr_cov.c_ldq_dropped_meets_clear``
     - ``readout_ldq_counter_clear``

Calibration sequencer
---------------------

``calibration_model`` compares the sequencer model with the central trigger's copy of the schedule
over 300 random settings, skips included, and with schedules worked by hand: the start crossing after
an ECR or resync, a write just before and just after the ECR strobe, ``DELAY`` equal to ``PERIOD x N``
and one crossing more, ``FIRE_BUNCH`` beyond the orbit, a stop while a crossing is pending, a start and
stop in one write, a pulse count lowered below the pulse number, a loop and a counter clear.

The unit test ``cal`` drives the timing broadcast and the port register of the fast commands of
``gt_cal`` as the timing unit and its strobe register give them, and compares the test pulse, the
mark, the counter pulses and the status with its own model in every cycle. Besides random L1As,
starts, stops and settings, it sends resync strobes at phase 1, 2 and 3 at the ports of the
``FIRE_BUNCH`` crossing, of bunch-0 crossings (the start crossing included) and of calibration
crossings with and without the L1A of their own strobe, and at random phases in a run with ``DELAY``
1, 2 and 9. A crossing cut short at phase 1 or 2 must fire nothing, must not count as the first
crossing of an orbit and must still decide its pending crossing, and a start written before it must
wait for the next decision. ``cal_resync_cut_after_l1a`` sends an L1A strobe at phase 1 of a
calibration crossing and a resync strobe at phase 2, and expects the L1A marked and no missed pulse.

The ``calibration_*`` tests run ``gt_top`` in the readout bench with orbits of 64 crossings,
``L1B_LATENCY`` 20 and ``DELAY`` 22. The test's central trigger runs its own copy of the schedule from
the ECR or resync that it sends and places the calibration L1As, and the front ends add every pulse to
the data of crossing ``F + 2`` with a pulse offset of 2 crossings. The test-pulse port is compared with
the model in every crossing, every fragment is compared bit for bit with the model, CRC-32 included,
and the readout counters, ``CAL_STATUS``, ``CAL_COUNT_A`` to ``CAL_COUNT_C`` and
``IRQ_STATUS.CAL_DONE`` are read at the end and compared. Every calibration fragment must carry status
bit 12 and the central trigger's calibration word, and every masked tower must show the pulse in the
trigger block and in all of its channels, so a wrong ``DELAY`` fails the test. Each test also checks
the outcome that its case was built for.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Case
   * - ``calibration_sequence``
     - three steps of 2, 1 and 2 pulses with their own masks and amplitudes, ``PERIOD`` 2, selective
       suppression for physics events and none for calibration events, ending with ``DONE`` and
       ``IRQ_STATUS.CAL_DONE``
   * - ``calibration_loop``
     - a looped sequence of two steps through two passes, then ``CMD.CAL_STOP``, with ``PASS`` 2 and
       no ``DONE``
   * - ``calibration_start_mid_orbit``
     - ``CMD.CAL_START`` written mid-orbit after an ECR, ``ARMED`` read before the next ECR, and the
       first firing in the orbit after that ECR
   * - ``calibration_missed``
     - the second calibration L1A withheld, counted in ``MISSED``
   * - ``calibration_early_late``
     - calibration L1As one crossing early and one crossing late, both physics events without bit 12,
       and two missed pulses
   * - ``calibration_busy``
     - a physics L1A four crossings ahead with the busy level at one slot, so the calibration L1A gives
       an empty fragment with bit 12 and is counted as refused
   * - ``calibration_fifo_full``
     - ``tready`` held while 66 physics L1As fill the L1A FIFO, so the calibration L1A is lost, gives a
       lost fragment and is counted as refused
   * - ``calibration_resync``
     - a resync between a firing and its calibration crossing in the middle of a step, and an ECR
       likewise, with 25% backpressure, leaving the schedule and the pending crossing unchanged
   * - ``calibration_resync_cut``
     - a strobe with resync and L1A at phase 1 of a calibration crossing whose own strobe carries no
       L1A, so the L1A is a physics event of the new crossing and the pulse is missed

The points of ``gt_top_cov`` are taken at the top-level ports, on the event stream, the test-pulse
port, the fast commands and the register reads. Those of ``gt_cal_cov`` watch the decision cycle of
``gt_cal`` and the port register of the fast commands.

.. list-table::
   :header-rows: 1
   :widths: 34 38 28

   * - Case
     - Cover point
     - Tests
   * - normal calibration fragment
     - ``gt_top_cov.c_cal_fragment_normal``
     - every ``calibration_*`` test on the bench
   * - empty calibration fragment
     - ``gt_top_cov.c_cal_fragment_empty``
     - ``calibration_busy``
   * - pulse of a new step with another mask
     - ``gt_top_cov.c_cal_step_change``
     - ``calibration_sequence``
   * - resync while a calibration crossing is pending
     - ``gt_top_cov.c_cal_resync_pending``
     - ``calibration_resync``, ``calibration_cases_resync_l1a``, ``calibration_cases_resync_phase``
   * - ``ARMED`` read before the start crossing
     - ``gt_top_cov.c_cal_armed_read``
     - ``calibration_start_mid_orbit``
   * - ``IRQ_STATUS.CAL_DONE`` read set
     - ``gt_top_cov.c_cal_done_read``
     - ``calibration_sequence``
   * - ``PASS`` of 2 read in a loop
     - ``gt_top_cov.c_cal_two_passes_read``
     - ``calibration_loop``
   * - one missed pulse read
     - ``gt_top_cov.c_cal_missed_read``
     - ``calibration_missed``
   * - two missed pulses read
     - ``gt_top_cov.c_cal_missed_twice_read``
     - ``calibration_early_late``
   * - refused pulse read outside FULL
     - ``gt_top_cov.c_cal_refused_read``
     - ``calibration_busy``
   * - refused pulse read in FULL
     - ``gt_top_cov.c_cal_refused_full_read``
     - ``calibration_fifo_full``
   * - decision of a running sequencer cut short by a resync strobe at phase 2 at the ports
     - ``gt_cal_cov.c_cal_decision_cut``
     - ``cal``, ``calibration_cases_cut_firing``, ``calibration_cases_cut_orbit_start``
   * - calibration crossing decided in a decision cycle cut short by a resync strobe
     - ``gt_cal_cov.c_cal_pending_decided_in_cut``
     - ``cal``, ``calibration_cases_cut_pending``

Calibration cases
-----------------

The ``calibration_cases_*`` tests use the bench and the checks of the ``calibration_*`` tests. The
firings of each directed case are listed by hand from the schedule rules instead of the central
trigger's copy, and the model's firings must equal them. ``calibration_cases_model`` checks the histogram mask of the
model on synthetic orbits: a pulse two positions before the gap end, the mask over it, a mask one
bunch short of it, a disabled mask, a mask that widens the gap, and the bounds of the masked range
across the orbit wrap and with ``START`` at or past the orbit length.

The points are bound to ``gt_top`` and watch only its ports. They follow the register writes, the
applies at BC0, the fast commands and the test pulses, so each counts the situation that its case
builds whatever the sequencer's internal structure.

.. list-table::
   :header-rows: 1
   :widths: 34 38 28

   * - Case
     - Cover point
     - Tests
   * - calibration L1A after a BC0 that follows its firing
     - ``gt_top_cal_cov.c_cal_read_across_bc0``
     - ``calibration_cases_delay_across_bc0``, ``calibration_cases_delay_over_two_orbits``
   * - ``DELAY`` past 960 at ``L1B_LATENCY`` 960
     - ``gt_top_cal_cov.c_cal_delay_past_max_latency``
     - ``calibration_cases_delay_past_max_latency``
   * - a firing in the calibration crossing of the previous one (``DELAY`` equal to ``PERIOD x N``)
     - ``gt_top_cal_cov.c_cal_fire_in_cal_crossing``
     - ``calibration_cases_delay_equal_to_period``
   * - calibration crossing without an L1A
     - ``gt_top_cal_cov.c_cal_missed``
     - ``calibration_missed``
   * - ``FIRE_BUNCH`` at or past the orbit length
     - ``gt_top_cal_cov.c_cal_fire_bunch_past_orbit``
     - ``calibration_cases_fire_bunch_beyond_orbit``
   * - firing due while a calibration crossing is pending
     - ``gt_top_cal_cov.c_cal_fire_due_while_pending``
     - ``calibration_cases_firing_while_pending``
   * - calibration settings applied between a firing and its calibration crossing
     - ``gt_top_cal_cov.c_cal_settings_between_fire_and_read``
     - ``calibration_cases_settings_before_read``
   * - ``STEPS`` written below the active value while a sequence runs
     - ``gt_top_cal_cov.c_cal_steps_lowered``
     - ``calibration_cases_count_and_steps_lowered``
   * - a step's ``COUNT`` written below the active value while a sequence runs
     - ``gt_top_cal_cov.c_cal_count_lowered``
     - ``calibration_cases_count_and_steps_lowered``
   * - ``CMD.CAL_STOP`` with a calibration crossing pending
     - ``gt_top_cal_cov.c_cal_stop_while_pending``
     - ``calibration_cases_stop_with_pending``
   * - parity upset of an active calibration word
     - ``gt_top_cal_cov.c_cal_parity_upset``
     - ``calibration_cases_parity``
   * - reset while a sequence is armed or running
     - ``gt_top_cal_cov.c_cal_reset_mid_sequence``
     - ``calibration_cases_reset``
   * - ``CMD.CAL_START`` set up right after such a reset
     - ``gt_top_cal_cov.c_cal_start_after_reset``
     - ``calibration_cases_reset``
   * - test pulse during a histogram run with the mask enabled
     - ``gt_top_cal_cov.c_hist_pulse_masked``
     - ``calibration_cases_hist_mask_on``
   * - test pulse during a histogram run without the mask
     - ``gt_top_cal_cov.c_hist_pulse_unmasked``
     - ``calibration_cases_hist_mask_off``

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Test
     - Case
   * - ``delay_across_bc0``
     - ``FIRE_BUNCH`` 42 and ``DELAY`` 22 on a 64-crossing orbit, so the calibration L1A shares its
       strobe with BC0
   * - ``delay_over_two_orbits``
     - ``DELAY`` 86 with ``PERIOD`` 2, two BC0s between each firing and its calibration crossing
   * - ``delay_past_max_latency``
     - ``L1B_LATENCY`` 960 and ``DELAY`` 962 with ``PERIOD`` 16, and no stale record read
   * - ``delay_equal_to_period``
     - ``DELAY`` 64 with ``PERIOD`` 1, every calibration crossing a firing crossing, nothing skipped
   * - ``fire_bunch_beyond_orbit``
     - ``FIRE_BUNCH`` 64, then 100, then 63: four firings skipped in the first crossing of their
       orbit without a pulse, then two pulses at bunch 63
   * - ``firing_while_pending``
     - ``DELAY`` 86 with ``PERIOD`` 1: every second firing skipped for the pending crossing, with
       consecutive pulse numbers
   * - ``settings_before_read``
     - amplitude, mask, ``FIRE_BUNCH`` and ``CAL_CFG.ZS_MODE`` written after a firing and applied
       before its calibration crossing: latched word and port, new suppression mode for the event
   * - ``count_and_steps_lowered``
     - ``COUNT`` of step 2 lowered to 1 at pulse 1, then ``STEPS`` lowered to 1 at step 1, in a
       looped sequence ended by a stop, ``PASS`` 3
   * - ``stop_with_pending``
     - ``CMD.CAL_STOP`` four crossings after a firing: ``PENDING`` read after the stop, the pending
       L1A marked, no later firing and no ``DONE``
   * - ``hist_mask_on``, ``hist_mask_off``
     - two-orbit histogram run with auto-align over the whole orbit (window start 0), so that the
       window ends at the last bunch, and a 0x100 test pulse on links 12 to 15 two crossings before the
       end of a 12-crossing gap, with ``HIST_MASK`` over bunches 95 to 99 and without it. With the mask
       the model gives the phases and delays of the same traffic without pulses, and without it a phase
       two positions early and a delay of 2 on the pulsed links. The pulses end before the BC0 after
       the run, which must apply the delays. ``HIST_PHASE``, ``HIST_STATUS``, ``HIST_NO_GAP``,
       ``HIST_OUT_OF_RANGE`` and the staged and active ``LINK_DELAY`` words are read two crossings
       after that BC0 and compared with the model
   * - ``resync_l1a``
     - a resync with an L1A four crossings after a firing, which is physics event 0 while the calibration
       crossing is pending, and a resync in a later calibration crossing, whose L1A is event 0 and is
       marked with its pulse
   * - ``resync_phase``
     - a resync strobe with an L1A at phase 1, 4 or 7 of the crossing before a calibration crossing,
       which begins that crossing with event 0 marked with its pulse, and a later resync strobe at phase
       7, 4 or 1 while the next calibration crossing is pending, which is then marked as usual
   * - ``reset``
     - ``rst_n`` with a crossing pending in a looped sequence, ``CMD.CAL_START`` set up in the first
       cycle after the reset (one wait state), every calibration register, status and counter read at
       its reset value, no pulse until the start crossing of the new sequence, the pending crossing's
       L1A a physics event
   * - ``registers``
     - ``register_copies``: staging and active copies of every calibration word and ``HIST_MASK``
       around a BC0, writes to the active addresses refused, and no pulse without a start
   * - ``parity``
     - ``INJECT`` target 4 on the active ``CAL_STEP``, ``CAL_MASK`` and ``CAL_FIRE`` words two cycles
       before a firing, with another value staged: the firing and the calibration crossing use the last
       applied copy, the active read shows the flipped bit until the scrubber reloads the last applied
       copy, and ``PARITY_STATUS`` counts each repair with its staging address

The register map test already reads every calibration register at its reset value, writes and reads
back each field, and refuses writes to the active copies and to the read-only words, all from the
register description. The shadow test applies random values only to the registers of its own list,
which holds no calibration word, so ``register_copies`` stages random values in every calibration word
and in ``HIST_MASK`` mid-orbit and reads the active copies before and after the next BC0.

Local-DAQ port
--------------

The unit test ``ldq_unit`` drives the tap of ``gt_ldq`` with fragments of every type, with and without
status bit 12, of 2 to 630 beats, some cut short with an early trailer, under random gaps and
backpressure on the main port and on the local port. It writes ``LDQ_CFG`` at random, within three
cycles after headers, and with the enable cleared while words are held on the local port, and resets
the unit in mid-traffic with a header and a settings write in the first cycle after the reset. Its
reference applies the selection, prescale and admission rules to the beats it drives and the words it
sees taken, and checks in every cycle the fill, the copied and dropped pulses (one cycle after the
decision), and every local word and ``tlast`` against the admitted copies in order. Two runs stop the
local port until the buffer is full and then send a fragment one beat longer than the room left and
one of exactly the room left. One sends fragments of two to five beats back to back with the local
port always ready.

At the top level, ``readout_ldq_reader_toggle`` selects every kind and toggles ``ldq_axis_tready`` in
every cycle. ``readout_ldq_reader_pair_stalls`` sends normal fragments of 22 to 48 beats, odd and even
lengths mixed, which leave back to back after holds of the main port, and holds the local port low for
a few cycles at word 0 of a pair or inside one. Each hold ends from the cycle in which the next pair is taken on the main port to
five cycles after it, which spans the cycle in which the writer stores that pair.

.. list-table::
   :header-rows: 1
   :widths: 34 38 28

   * - Case
     - Cover point
     - Tests
   * - selected fragment dropped
     - ``gt_ldq_cov.c_drop``
     - ``ldq_unit``
   * - fragment of exactly the room left admitted
     - ``gt_ldq_cov.c_exact_room``
     - ``ldq_unit``, ``readout_ldq_resync_copy``
   * - fragment one beat longer than the room left dropped
     - ``gt_ldq_cov.c_one_beat_over``
     - ``ldq_unit``
   * - fill at 1,024 beats
     - ``gt_ldq_cov.c_fill_full``
     - ``ldq_unit``, ``readout_ldq_resync_copy``
   * - fill at 1,024 beats with a word held on the local port
     - ``gt_ldq_cov.c_full_stalled``
     - ``ldq_unit``, ``readout_ldq_resync_copy``
   * - copy cut short, its unused reservation freed
     - ``gt_ldq_cov.c_truncated_copy``
     - ``ldq_unit``, ``readout_ldq_resync_copy``
   * - pair released in the cycle of an admission
     - ``gt_ldq_cov.c_release_at_admit``
     - ``ldq_unit``
   * - header decided in the cycle of a settings write
     - ``gt_ldq_cov.c_decided_at_write``
     - ``ldq_unit``, ``readout_ldq_cfg_write``
   * - enable cleared with a word held on the local port
     - ``gt_ldq_cov.c_enable_cleared_queued``
     - ``ldq_unit``, ``readout_ldq_enable``
   * - prescale count wrapping, the second pick without a write
     - ``gt_ldq_cov.c_prescale_wrap``
     - ``ldq_unit``, ``readout_ldq_reset``
   * - pair closed by a trailer in its low beat
     - ``gt_ldq_cov.c_trailer_closes_pair``
     - ``ldq_unit``
   * - two pairs waiting for their write slots
     - ``gt_ldq_cov.c_two_pairs_waiting``
     - ``ldq_unit``
   * - pair written in an odd cycle that no read takes
     - ``gt_ldq_cov.c_write_in_read_slot``
     - ``ldq_unit``
   * - pair waiting while a read takes the odd cycle
     - ``gt_ldq_cov.c_write_waits_for_read``
     - ``ldq_unit``
   * - words back to back across a fragment boundary
     - ``gt_ldq_cov.c_back_to_back_fragments``
     - ``ldq_unit``
   * - word held on the local port
     - ``gt_ldq_cov.c_port_stalled``
     - ``ldq_unit``
   * - pair taken from the RAM output by the current-pair register
     - ``gt_ldq_reader_chk.c_fetch_direct``
     - ``ldq_unit``
   * - pair taken from the RAM output by the next-pair register while the current pair is sent
     - ``gt_ldq_reader_chk.c_fetch_held``
     - ``ldq_unit``
   * - current-pair register loaded from the next-pair register
     - ``gt_ldq_reader_chk.c_next_to_current``
     - ``ldq_unit``
   * - pair written while word 0 of a pair is held on the local port
     - ``gt_ldq_cov.c_write_stalled_pair_start``
     - ``readout_ldq_reader_pair_stalls``
   * - pair written while a later word of a pair is held on the local port
     - ``gt_ldq_cov.c_write_stalled_inside_pair``
     - ``readout_ldq_reader_pair_stalls``
   * - word taken in a write cycle right after a held cycle
     - ``gt_ldq_cov.c_ready_at_write``
     - ``readout_ldq_reader_pair_stalls``, ``readout_ldq_reader_toggle``
   * - word taken, held for one cycle, taken again
     - ``gt_ldq_cov.c_ready_toggling``
     - ``readout_ldq_reader_toggle``

The checkers bound to ``gt_ldq``, ``gt_ldq_writer`` and ``gt_ldq_reader`` assert in every run that
holds the unit: the fill against its own count of reservations, releases and freed pairs, never above
1,024 and never below zero; admission only with room and a drop only without; pairs written and read in
order, no write over a pair not yet released and no read past the pairs written; every beat of an
admitted fragment kept and no other beat; every local word equal to the kept beats in order with
``tlast`` on word 3 of each trailer; stable data and valid under backpressure; valid low in reset and
in the cycle after it; at most two pairs waiting, each written within three cycles of its close; the
RAM output used only in the cycle after a read, when the next-pair register is always free. They also
assert the main port's guarantees that the unit relies on, a trailer after every header and no fragment
longer than its header's length field.

Checked without a cover point
-----------------------------

The targets and invariants below are checked on every run of the tests named, rather than counted.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Check
     - Tests
   * - primitive latency of 32 cycles on every crossing, bad frames and unlocks included
     - ``trigger_top``, ``trigger_lock``
   * - candidate latency of 32 cycles on lane 2 on every crossing, bad frames and unlocks included
     - ``trigger_top``, ``trigger_lock``, ``trigger_cluster``
   * - lane 2 bit for bit on every crossing against the model's candidates
     - every ``trigger_*`` test on ``gt_trigger_tb``
   * - cluster finder model against the same rules on whole arrays, every seed count from 0 to 8
     - ``trigger_model``
   * - lane 2 words 5 and 6 zero on every crossing while ``MET_ENABLE`` is clear, its reset value
     - every ``trigger_*`` test on ``gt_trigger_tb``
   * - sum latency of 32 cycles on lane 2 on every crossing, bad frames and unlocks included
     - ``trigger_met``, ``trigger_met_hold``, ``trigger_met_random``
   * - transverse-energy model against numpy sums on whole arrays and cases worked by hand
     - ``trigger_model``
   * - FIR against ``scipy.signal.lfilter`` and the peak offset
     - ``trigger_model``, ``tpg_unit``
   * - configuration applied at BC0 without splitting a crossing
     - ``trigger_config``, ``tpg_unit``, ``tet_smoke``, ``srp_smoke``
   * - one fragment per L1A, in order, with consecutive event numbers, every beat against the model
     - every ``readout_*`` test
   * - format version 1 in every fragment header (version 2 in a normal fragment while channel timing
       is on), and the candidate block of every normal fragment against the model's candidates of the
       record's crossing
     - every ``readout_*`` test
   * - a bad candidate part gives count 0 and zero positions, sets header status bit 11 and changes
       no flag, and a corrected one sets bit 10 and keeps its candidates
     - ``readout_candidates``
   * - the spy buffer holds the whole spied fragment, candidate block included
     - ``readout_candidates``
   * - words 1 and 2 of the candidate block and header status bit 13 of every normal, empty and
       rejected fragment against the model's record of the crossing that the L1A reads (the L1A crossing
       less ``L1B_LATENCY``, 100 crossings), with random coefficients, ``MET_MIN`` and ``MET_SHIFT``
     - ``readout_met_sums``, ``readout_met_busy``
   * - with the sums off, zero sum words and bit 13 clear in every fragment, and bit 13 never in a lost
       or flushed fragment or beside a bad candidate part
     - every ``readout_*`` test
   * - ``MET_CFG.ENABLE`` cleared and set mid-orbit: bit 13 and the sum words follow the record read,
       so L1As up to ``L1B_LATENCY`` crossings after each apply show the state before it
     - ``readout_met_enable``
   * - ``INJECT`` target 5 with ``WORD`` 2: a single error corrected, counted in ``L1B_ECC_SINGLE`` and
       the sums kept; a double error giving zero candidates, zero sums, bit 11 and bit 13 clear, counted
       in ``L1B_ECC_DOUBLE`` and raising ``IRQ_STATUS.ECC_DOUBLE``; ``WORD`` 3 flipping nothing
     - ``readout_met_inject``
   * - the throughput cases with the sums on give the throttle maximum, high-water mark, event types
       and fragment lengths of the same traffic with the sums off
     - ``readout_throughput_met``, ``readout_throughput_long_met_*``
   * - throughput at 1 MHz with 25% backpressure, the stress case and suppression off
     - ``readout_throughput_*``
   * - throughput with one calibration event without suppression every 512 crossings and the physics
       L1As out of the gap window
     - ``calibration_cases_throughput``
   * - first correct fragment within 64 crossings of a resync from FULL
     - ``readout_resync``
   * - the output held while L1As ten crossings apart are decided, many of them rejected, then released
       and a resync that flushes the rest: ``REJECT_COUNT`` with the reject decisions of the flushed
       events, and every other readout counter, against the model
     - ``readout_overload_reject``
   * - L1As three crossings apart, so that the front ends fall over 400 crossings behind and the slots
       time out, then a resync while the old packets still arrive, with packet headers placed from three
       cycles before the strobe cycle to eight after it: ``HEADER_MISMATCH`` of every link against the
       model, which counts a packet with its word 1 at least 2 cycles before the strobe cycle or its
       header at least 2 cycles after it, and drops the others uncounted
     - ``readout_overload_mismatch``
   * - bursts of L1As three crossings apart under a held and a 25% backpressured output, with a resync
       and an L1A in its crossing inside a burst, and the local port copying every kind with
       ``ldq_axis_tready`` high in every other cycle: the fragments, the counters and the local words
       against the model, with the L1A FIFO holding at least 16 entries
     - ``readout_read_ahead``
   * - two-beat fragments one every two cycles under no backpressure, each against the model: about 80
       flushed fragments at a resync (the last of the L1As before it lost), and runs of empty fragments
       at the busy level of one slot behind events that time out
     - ``readout_back_to_back_flushed``, ``readout_back_to_back_empty``
   * - reset in traffic and an access in the first cycle after reset
     - ``trigger_reset``, ``readout_reset``, ``csr_map``
   * - flags of a slot committed before its broadcast is due, so that the flags-ready guard never
       holds a broadcast back (``flags_before_bcast_a`` in ``gt_l1b_slots_chk``, proved by ``l1b_flags``)
     - ``l1b_smoke``, ``readout_l1b`` and every other test that holds ``gt_l1b``
   * - every local-DAQ fragment word for word against its main copy, as an in-order subsequence of the
       selected main fragments with nothing partial, the admitted set exactly as the model's, and
       ``LDQ_COPIED``, ``LDQ_DROPPED``, ``IRQ_STATUS.LDQ_DROP`` and ``LDQ_STATUS`` against the model
     - every ``readout_*`` and ``calibration_*`` test (``READOUT_LDQ`` turns the port on in those that
       leave it off)
   * - the local-DAQ model against hand-worked selection and admission cases
     - ``readout_ldq_model``
   * - the local-DAQ port disabled at reset under traffic: main stream and throttle against the model,
       ``ldq_axis_tvalid`` never high
     - ``readout_ldq_disabled``
   * - every kind selected with prescale 1 and no backpressure: the local stream equal to the main one
     - ``readout_ldq_every_kind``
   * - prescale 3 with calibration, empty, rejected, lost and flushed fragments, and ``LDQ_CFG`` written
       again mid-run
     - ``readout_ldq_prescale``
   * - an empty calibration fragment selected by ``SEL_CAL`` alone
     - ``readout_ldq_cal_alone``
   * - the local port stopped until the buffer fills, then released: drops, no partial fragment, and the
       main stream and throttle cycle for cycle as with the port disabled
     - ``readout_ldq_fill``
   * - a fragment whose reservation is exactly the room left (admitted) and one of one beat more
       (dropped), with the drop counter, the interrupt and the high-water mark
     - ``readout_ldq_room``
   * - the largest fragment (630 beats) and a calibration fragment without suppression (622 beats),
       each copied whole
     - ``readout_ldq_largest``, ``readout_ldq_cal_full``
   * - 25% and 75% random backpressure on the local port with every kind selected
     - ``readout_ldq_backpressure_25``, ``readout_ldq_backpressure_75``
   * - one local word every cycle across fragment boundaries once a stopped port is released
     - ``readout_ldq_streaming``
   * - resyncs that cut a fragment while its copy is in progress: the cut copy equal to the main one and
       the flushed fragments behind it copied with ``SEL_FLUSHED`` set and not with it clear; with the
       port stopped and the buffer filled exactly by the cut copy's reservation, its spare reservation
       freed for the header two cycles after its trailer and not for the one in the cycle after it, and
       ``LDQ_STATUS`` and ``LDQ_DROPPED`` against the same rule
     - ``readout_ldq_resync_copy``
   * - ``LDQ_CFG`` written in each cycle from three before to three after a header's transfer, clearing
       or setting the enable or ``SEL_NORMAL``, changing the prescale or writing it again, first with
       room in the buffer and then with it full: the header's selection by the write cycle, with the
       prescale count restarted, seen as a copy or as a drop in the counters
     - ``readout_ldq_cfg_write``
   * - ``ENABLE`` cleared during a copy with copies queued behind a stopped port, then set again: the
       queued copies and the one in progress leave whole, ``LDQ_COPIED`` unchanged while clear, the
       first header after the set copied
     - ``readout_ldq_enable``
   * - five resets with the local port busy, each with another of ``LDQ_CFG``, ``LDQ_STATUS``,
       ``LDQ_COPIED``, ``LDQ_DROPPED`` and a write of ``LDQ_CFG`` in the first cycle after it:
       ``ldq_axis_tvalid`` low in reset and at the release, the registers at their reset values, the
       active copy with them, no local word before the next admission, from random initial state
     - ``readout_ldq_reset``
   * - the resync target with every kind selected and ``ldq_axis_tready`` high and then low throughout:
       the main stream and the throttle changes cycle for cycle, and the crossings to event 0's last
       beat, as in the same run without the local port
     - ``readout_ldq_resync_target``
   * - the throughput target and suppression off with every kind selected, prescale 1 and 25% random
       backpressure on both ports, and the target with ``ldq_axis_tready`` low throughout: the main
       stream and the throttle changes cycle for cycle and the output high-water mark as in the same
       traffic without the local port, with the drops and ``LDQ_STATUS.HIGH_WATER`` reported
     - ``readout_throughput_ldq_*``, ``readout_throughput_long_ldq_*``
   * - ``LDQ_CFG`` at its active address after a write, under ``CTRL.SHADOW_HOLD``, after a BC0 and after
       a one-byte write; a flip of its ``SEL_FLUSHED`` and of its ``ENABLE`` bit by ``INJECT`` through
       the active and the staging address while flushed fragments cross the port: every header
       meanwhile selected by the last applied value, the stored bad copy read back until the scrubber
       reloads it within a round, ``PARITY_STATUS`` and ``IRQ_STATUS.PARITY``
     - ``readout_ldq_registers``
   * - ``LDQ_STATUS.HIGH_WATER`` cleared by a write with the fill still and while it falls and then
       following the fill, ``CMD.COUNTER_CLEAR`` on ``LDQ_COPIED`` and ``LDQ_DROPPED``, and
       ``IRQ_STATUS.LDQ_DROP`` through ``IRQ_MASK`` to ``irq_o`` and cleared by a write of 1
     - ``readout_ldq_registers``
   * - ``CMD.COUNTER_CLEAR`` written in each cycle from six before to six after a header's transfer, for
       copied fragments and then for dropped ones behind a stopped port: ``LDQ_COPIED`` and
       ``LDQ_DROPPED`` at one for a clear before the count and at zero for one that meets or follows it,
       either value only within 4 cycles of the header, and a single step from one to zero over the sweep
     - ``readout_ldq_counter_clear``
   * - the short readout case with every kind copied under 25% backpressure on both ports, on the RTL
       and on the synthesized netlist
     - ``readout_short``, ``gls_short``

Measured coverage
-----------------

``make coverage`` on the tests of this tree, after the exclusions, gave:

.. list-table::
   :header-rows: 1
   :widths: 16 28 14 28 14

   * - Unit
     - Lines
     - %
     - Branches
     - %
   * - bxa
     - 283 of 286
     - 99.0
     - 117 of 121
     - 96.7
   * - cal
     - 163 of 163
     - 100.0
     - 68 of 68
     - 100.0
   * - clu
     - 230 of 231
     - 99.6
     - 44 of 45
     - 97.8
   * - common
     - 105 of 116
     - 90.5
     - 42 of 44
     - 95.5
   * - csr
     - 697 of 698
     - 99.9
     - 188 of 189
     - 99.5
   * - evb
     - 894 of 897
     - 99.7
     - 356 of 357
     - 99.7
   * - l1b
     - 466 of 466
     - 100.0
     - 197 of 200
     - 98.5
   * - lrx
     - 78 of 78
     - 100.0
     - 33 of 33
     - 100.0
   * - rin
     - 395 of 395
     - 100.0
     - 182 of 182
     - 100.0
   * - srp
     - 172 of 172
     - 100.0
     - 67 of 67
     - 100.0
   * - tcd
     - 110 of 110
     - 100.0
     - 37 of 37
     - 100.0
   * - tet
     - 75 of 75
     - 100.0
     - 21 of 21
     - 100.0
   * - top
     - 46 of 46
     - 100.0
     - 4 of 4
     - 100.0
   * - tpg
     - 279 of 279
     - 100.0
     - 93 of 93
     - 100.0
   * - ttx
     - 83 of 83
     - 100.0
     - 35 of 35
     - 100.0
   * - all
     - 4,076 of 4,095
     - 99.5
     - 1,484 of 1,496
     - 99.2

``rtl/pkg`` holds no code that Verilator counts. All 155 cover points were hit. The points left
uncovered are the saturation of a gap-detector run length, the histogram's reduction of a window
start beyond the orbit length and its orbit-length clamps, a saturated owed count and the merge of
two lost or flushed runs in the latency buffer's run queue, and the default arm of the output
handler's state decoder.
