# Giau-TRC

Giau-TRC is the trigger-and-readout concentrator of one 4 x 8 tile of 5 x 5-crystal calorimeter towers. It takes 32 trigger links and 32 readout links, sends fixed-latency trigger primitives with quadrant sums, a total energy and its window bits on two trigger lanes, and up to eight electron and photon candidates with the two transverse-energy components of the tile on a third, and builds one selectively zero-suppressed fragment per Level-1 accept on a 128-bit AXI4-Stream, with an amplitude-weighted time per readout channel that can flag or drop out-of-time channels. A calibration sequencer fires test pulses into the front ends in the orbit gaps and marks the events that read them out. A second, 32-bit AXI4-Stream port sends a copy of selected fragments to a local DAQ without ever slowing the main port. The design is synthesizable SystemVerilog for one 384 MHz clock in ASAP7.

```
 trigger links x32                                              trigger lanes x3
 ---> gt_lrx x32 -> gt_bxa -> gt_tpg -+-> gt_tet, gt_clu, -+--> gt_ttx --->
                                      |   gt_met           |
                     (rings,          |                    |
                      histogram)      +-> gt_srp <-> halo ports x8
                                      |      |             |
 fast commands                        v      v             v
 ---> gt_tcd (timing, throttle)     gt_l1b (latency buffer, L1A FIFO, runs, slots)
                                      |  slot broadcast          | descriptors
 readout links x32                    v                          v
 ---> gt_rin x32 (match, suppress, derandomize) ---> gt_evb (builders, filter, output) -+-> AXI4-Stream
                                                                        ^               |
 APB4 <---> gt_csr (shadow registers, scrub, counters, spy buffer) -----+               v
                                                                                     gt_ldq (select, buffer) ---> local DAQ, 32 bits

 timing ---> gt_cal (calibration sequencer) ---> test pulse port, calibration marks to gt_l1b
```

## Release status

Release 1.0 is commit 2f1618a (tag `v1.0`), and the README of that commit gives the figures measured on it. Since then every item of the later work has been added. The cluster finder brought the unit `gt_clu`, a third trigger lane, a candidate column in the latency buffer and a candidate block in every normal fragment, whose header carries format version 1. Channel timing forms an amplitude-weighted time for every channel in the readout inputs and, by the `TIME_*` registers, flags or drops out-of-time channels. A normal fragment of an event with timing on carries eight timing words in each data block and format version 2. With timing off every fragment is as before. The calibration sequencer brought the unit `gt_cal`, a test-pulse port, the `CAL_*` registers, calibration events marked by header status bit 12 and a calibration word in the flag block, and a mask window in the alignment histogram. With the sequencer stopped and the mask off, every output and fragment is as before. The transverse-energy sums brought the unit `gt_met`, which forms the two components of the tile's transverse energy from per-tower coefficients in every crossing, sends them in words 5 and 6 of lane 2 and keeps them in the latency buffer's candidate part, from which a normal fragment carries them in its candidate block with header status bit 13. The `MET_*` registers set them, and a shadow hold in `CTRL` lets software stage a whole set of settings across BC0s and apply it at once. With `MET_CFG.ENABLE` and the hold clear, their reset values, every output and fragment is as before. The local-DAQ port brought the unit `gt_ldq`, four top-level ports `ldq_axis_*` and the `LDQ_*` registers. It copies selected fragments from the main port into a buffer of its own and sends them as 32-bit words, and it never holds the main port. With `LDQ_CFG.ENABLE` clear, its reset value, the main stream, the throttle and every other output are as before, and `ldq_axis_tvalid` stays low. Lint now also checks every RTL file against the formatter. Three faults of the calibration landing have been fixed in the same tree: the calibration crossing now reaches `gt_l1b` from registers of `gt_cal`, the next descriptor shows in the cycle after a pop so that two-beat fragments leave every two cycles, and auto-align applies its delays at the BC0 that follows the run for a window that ends at the last bunch of the orbit. Lanes 0 and 1 and the primitive latency are as in release 1.0. Two faults of release 1.0 have been fixed since: the lookup of a crossing cut short by a resync (`readout_resync_misplaced`), and an active setting word upset by a single event, which a unit could copy before the scrub repaired it (`trigger_parity_copy`). Every word now reaches the logic from its last applied copy while its parity is bad. A later review fixed four more items. The macro models and the flop form of the RAM wrapper now give read data only in the cycle after the read, as the platform's macros promise, and the L1A FIFO read-ahead of `gt_l1b` and the reader of `gt_ldq`, which had kept data at the RAM output, now take it into registers of their own in that cycle. `gt_ldq` reads the type, length and calibration bit of a header from one header structure in `gt_pkg`. Auto-align no longer shows its delays in `HIST_STATUS.APPLIED` and the active copies before they act, at a window ending at bunch 0 with `CAPTURE_PHASE` 1 and `BX_OFFSET` 0, and the specification no longer restricts that setting. The specification states what `HEADER_MISMATCH` counts at a resync strobe, and the model follows it and the `REJECT_COUNT` rule without a margin. A review of the whole released block fixed three more items. A resync strobe at phase 2 at the ports now cuts the crossing short for the calibration sequencer, as one at phase 1 did, so it fires nothing there and the crossing does not begin an orbit of the schedule (`calibration_cases_cut_*`). `CMD.HIST_START` during a run now abandons the run at the command, so a pass that ends before the restart no longer sets `DONE` or stages delays (`trigger_hist_restart_*`). The release of reset is now timed: a unit layout times its `rst_n`, the synchronized reset, like any other input, fails on negative recovery or removal slack at either corner, and meets removal with buffers at the root of its reset net, and `make synth` times recovery and removal of the full-size netlist. The specification now says that a histogram run ends nine cycles after its last capture, so that a `CMD.HIST_START` before then abandons it, and that after the command `HIST_STATUS.APPLIED` is set only for a later run's delays, as the design does. The model follows both (`trigger_hist_restart_end*`). The figures below are those of the current tree, except where a row says otherwise. Nothing in the known-issues list is a data corruption or a hang.

## Features

- Trigger link framing that tests every word position at once, locks on three good frames, moves the lock at once after a word slip and zeroes bad frames without shifting the timing.
- Per-link delays of 0 to 15 crossings, bunch-count checks and histogram-based phase measurement with auto-align, with a window that may cross BC0 and a mask window that keeps test pulses in the gap out of the measurement.
- 20 time-shared FIR engines (6 signed taps, 5-tap mode) with a peak finder, strip map, tower Et, fine-grain ratio without division and 16-segment compression.
- Quadrant and total sums with offset and window bits, and three trigger lanes with CRC-16 at a fixed latency.
- A cluster finder with local-maximum seeds, full-width 3 x 3 energies, 2 x 2 cores and an isolation compare without division, whose up to eight candidates per crossing leave on the third lane with the primitives and are kept in the latency buffer and in a candidate block of every normal fragment.
- Interest classes with 3 x 3 dilation across the tile and eight halo ports whose late or missing words force readout, with incoming words placed by crossing count so that any orbit length from 64 to 4,096 loses no on-time word.
- A 1,024-crossing latency buffer with SECDED and crossing stamps, a 64-entry L1A FIFO, lost and flushed runs in a 16-run queue whose overflow is marked in every fragment it renumbers, counted and held at FULL, and an 8-slot ring.
- Readout packet checks, two-threshold selective zero suppression, kept-peak sums and SECDED derandomizers.
- Channel timing in every readout input: pedestal-subtracted amplitude and weighted sum per channel without division, a window in 1/32 of a sample, flag and suppress modes that never drop a channel judged at the minimal threshold, of a forced tower or of the force mask, a three-entry channel buffer, and timing words in version 2 fragments.
- Four row builders that publish only after the readout energy filter has decided, and an output handler with CRC-32 trailers, backpressure and truncation at resync.
- A calibration sequencer of eight steps (amplitude, tower mask, 1 to 255 pulses each), once or in a loop, that starts from the central system's ECR or resync, fires a test pulse at a programmable bunch every PERIOD orbits, keeps one calibration crossing pending DELAY crossings later, and marks the L1A in it as a calibration event, read out with its own suppression mode, never rejected by the filter and counted as read out, refused or missed.
- Transverse-energy sums: per-tower signed coefficients, a tile threshold, exact sums of 16 shared multipliers over the crossing, rounding to nearest, a shift and a clamp to 24 bits with saturation, error and enable bits, on lane 2 at the primitives' latency and in every normal fragment.
- A local-DAQ port: a 32-bit AXI4-Stream copy of the fragments that leave the main port, selected by kind with a prescale of physics fragments, admitted whole into a buffer of 1,024 beats or dropped whole and counted, sent one word a cycle, and never holding the main port, the throttle or the recovery.
- A throttle with warning and busy levels that have hysteresis, and FULL and OUT_OF_SYNC states that hold until resync.
- APB4 registers with one wait state, staging, active and last-applied copies, a hold that keeps every staged word until it is cleared, parity scrub with the last applied copy in use while a word is bad, error counters and a spy buffer.

The specification is [doc/interface.rst](doc/interface.rst), the microarchitecture [doc/architecture.rst](doc/architecture.rst), the formal proofs [doc/formal.rst](doc/formal.rst), the test plan with its cover points [doc/test_plan.rst](doc/test_plan.rst), the layout [doc/layout.rst](doc/layout.rst), the register map [doc/registers.rst](doc/registers.rst) (generated, with the C header `sw/gt_regs.h`) and the review table [doc/design_review.rst](doc/design_review.rst). Tool versions and which tool runs each step are in [tools/README.rst](tools/README.rst).

## Build and test

```
make lint       # Verilator -Wall and slang on every shipped build, and every RTL file against the formatter
make test       # self-checking unit and top-level tests on the simulator
make elab       # synthesis read of every build: no latch, loop, undriven or multiply driven net
make formal     # SymbiYosys proofs of event order, slot ownership, block FIFOs, progress and throttle
make coverage   # the same tests under Verilator: line, branch and cover-point coverage
make mutants    # deliberate one-line test bugs, each run against the test that should catch it
make mutant-proofs  # equivalence proofs of the mutants that no test can catch
make synth      # full-size synthesis at the slow corner, static timing at both corners (outside CI)
make equiv      # equivalence of the synthesized netlist and the RTL (outside CI)
make gls        # the synthesized netlist under the simulator (outside CI)
make pnr        # layout of the units under the stock OpenROAD flow (outside CI)
make model      # Murphi models of the event-slot protocol (outside CI)
make regs       # regenerate the register package, C header and register manual
```

CI runs `.ci/run`, which installs what the checks use (the Python packages of `dv/requirements.txt`, and `make`, `gcc`, `g++`, `perl` and `ccache` from Debian) and then runs `make coverage`, `make test`, `make formal`, `make mutants`, `make mutant-proofs`, and `make lint` followed by `make elab`, all at once. Every job of these stages (a test run, a Verilator build, a proof, a mutant row, or lint and elab together) holds one slot of a pool with one slot per processor, and each stage starts its longest jobs first by the measured times in `dv/times.tsv` ([dv/README.rst](dv/README.rst)). The machine thus stays busy to the end without running more jobs than it has processors, and a 2-core machine runs the same jobs two at a time. Each stage's output is printed once all have ended, followed by its exit status, wall time and counts, and the last line, `N passed, N failed`, adds up the tests of every stage: cocotb tests on the simulator and under Verilator, mutant rows, mutant proofs and formal proofs, with lint, elab and the coverage report as one check each. A stage that fails fails the run.

The clean-clone run below was measured with `HOME= CI=true bash .ci/run` (which makes a temporary home) in a fresh clone of commit 34ddd51, on the 8-core machine with 23 GB (load average 3.6 at the start, 10 to 13 from the run's own jobs). The commit after it gives these figures here. Wall times are from the start of the stages, which all begin together after the installs. Processor time is that of the stage's jobs.

| Stage | Jobs | Wall time | Processor time | Longest job |
|---|---|---|---|---|
| `make coverage` | 252 runs, 39 Verilator builds, report | 21.5 min | 56.5 min | build of `gt_readout_tb`, 5.0 min |
| `make test` | 254 runs (715 cocotb tests) | 21.3 min | 82.5 min | `readout_throughput_timing`, 2.2 min |
| `make mutants` | 95 rows | 15.9 min | 18.3 min | m64, 65 s |
| `make formal` | 30 proofs and cover runs | 7.7 min | 6.4 min | `evb_slots_cover`, 76 s |
| `make mutant-proofs` | 11 proofs | 4.4 min | | m80, 95 s |
| `make lint`, then `make elab` | 33 builds each | 52 s, 3 s | | |
| whole run, after the installs | | 21.5 min | | |

A stage's wall time includes the time its jobs waited for a slot, so the stages overlap and only the whole run's time adds up. The run ended with `1562 passed, 0 failed` in 21.5 minutes, within the aim of half an hour. A 2-core machine has not been timed. It runs the same jobs two at a time, about 170 minutes of processor time in all, so it needs about an hour and a half, within CI's limit only while its cores are not shared.

Synthesis, equivalence, the gate-level runs, the layout and the Murphi models run outside CI from the make targets above, on a clean clone. The synthesis and layout steps need the ASAP7 platform of the OpenROAD flow in `$FLOW_HOME`. Which tool runs each step is in [tools/README.rst](tools/README.rst).

## Measured results

| Figure | Target | Measured | Make target |
|---|---|---|---|
| primitive latency | 32 cycles on every crossing | 32 cycles on every scored crossing of every lane, candidates included (295, 475, 187, 294 and 474 crossings on five seeds, capture phases 5, 7, 2, 0 and 1; 123 crossings in each test of `trigger_lock` with errors and unlock); the transverse-energy sums on lane 2 at the same latency on 891 of 891 crossings of each of five random seeds | `make test ONLY=trigger_top,trigger_lock,trigger_met_random` |
| relock after a word slip | within 4 clean frames | locked again on the third clean frame with `UNLOCK_COUNT` 15 | `make test ONLY=trigger_lock` |
| single corrupted frame | costs only its crossing | a CRC error, a bad marker and a bunch mismatch, each on one link, change that link's aligned record only in the bad frame's own crossing, against a model run of the same stimulus with the frame restored; no lock lost, and every lane word bit-exact against the model | `make test ONLY=trigger_lock` |
| throttle at 1 MHz Poisson L1A, 25% backpressure, selective suppression | never past WARNING | READY throughout (507 L1As over 23,635 crossings), the same as before the registered descriptor and close valid | `READOUT_LONG=1 make test ONLY='readout_throughput_long_*'` |
| output occupancy, same run | under 512 beats | high-water mark 79 beats, mean normal fragment 46.0 beats (44 at release 1.0, before the candidate block) | same |
| stress case, minimal threshold 0 | reported beside the target | READY throughout, high-water mark 180 beats, mean fragment 90.9 beats | same |
| suppression off | BUSY asserts, no fragment lost | BUSY reached, 278 of 504 L1As empty, none lost, every fragment bit-exact | same |
| throttle with timing suppression and pile-up (`TLO` 64, `THI` 112, `TIME_PED` 100, `TIME_AMP` 60) | never past WARNING | READY throughout (510 L1As over 23,637 crossings), 19,825 channels listed and 17,860 dropped | `READOUT_LONG=1 make test ONLY='readout_throughput_long_timing_*'` |
| output occupancy, same run | under 512 beats | high-water mark 91 beats, mean normal fragment 57.1 beats with its timing words | same |
| stress case with timing suppression, minimal threshold 0 | reported beside the target | READY throughout, high-water mark 183 beats, mean fragment 94.8 beats | same |
| suppression off with timing on | BUSY asserts, no fragment lost | BUSY reached, 269 of 493 L1As empty, none lost, every fragment bit-exact | same |
| throughput with calibration: the physics traffic above out of the gap window, and one calibration event without suppression every 512 crossings | never past WARNING, occupancy under 512 beats, no fragment lost | READY throughout (510 L1As over 24,000 crossings, 46 of them calibration events), high-water mark 216 beats, none lost | `READOUT_LONG=1 make test ONLY=calibration_cases_throughput_long` |
| mutants | every row killed or proved equivalent, at most two waived | 95 live rows of 104, the 4 latest drawn from the lines changed for the resync cut of the calibration decision and the abandoned histogram run: 84 killed by their tests, 11 proved equivalent (six by eqy, m31, m52, m59, m60 and m80 by SymbiYosys miters of the unit's outputs), none waived, and 9 rows left the table because their lines are gone | `make mutants`, `make mutant-proofs` |
| event-slot protocol models | no violation, every cover point reached, each under 5 minutes | 275,850, 1,935,921, 618,073 and 347,598 states (protocol with three packets of a link deciding at once, the same with four L1As in flight, output, output at 16 runs), no violation, in 47 s, 83 s, 39 s and 52 s on the local-DAQ tree at a load average of 15 to 28, the second after a first run past 300 s at that load; the models and the protocol did not change since, and they were not run on this tree | `make model` |
| formal proofs | every proof passes, a bounded one states its depth | 18 of 18 proofs pass (17 unbounded, `l1b_order` bounded at 14 cycles with an L1A FIFO of two entries and a run queue of two runs, so that it reaches a full FIFO and lost L1As), and all 12 cover runs reach their cases; every harness reads RAM data that is free in every cycle but the one after a read, and `l1b_order` fails in step 9 on the tree whose read-ahead kept an entry at the RAM output; `cal_pulse` states that no test pulse follows a decision cut short by a resync strobe; the longest is the cover run of `evb_slots` (75.7 s), in the CI run above | `make formal` |
| cells and area, full size | (reported) | 1,195,444 cells (252,630 registers), 307,575 um2 with 65 macros (27 fakeram7_256x256, 4 fakeram7_64x256, 34 fakeram_256x128, 2,949,120 bits), the L1A FIFO entry of 858 bits in its four macros and the local-DAQ buffer in two; largest array in flops 3,520 bits | `make synth` |
| setup slack, slow corner, 384 MHz | no negative slack | +562.6 ps by the synthesis estimate of wires and clock tree, built with 650 ps held back for the layout (`SYN_TOP_MARGIN`), at the product registers of `gt_met`; +940.0 ps by static timing with ideal clocks. With 550 ps held back the estimate was -40.3 ps at the isolation product of `gt_clu`, behind a setting register that fans out to every multiplier (static timing +473.4 ps), while the unit's own layout meets setup by 685.2 ps | `make synth` |
| hold slack, fast corner, before the clock tree | reported | -19.6 ps (ideal clocks, no hold buffers, repaired by the layout) | `make synth` |
| recovery and removal, before the reset tree | no negative recovery slack; removal reported | recovery +2,484.6 ps at the slow corner and +2,518.9 ps at the fast one, removal +18.7 ps and -3.5 ps, with the 88,043 asynchronous clears of the synchronized reset on an ideal net from the synchronizer, as the clock is ideal; the layout builds the tree and times both | `make synth` |
| equivalence, synthesized netlist against the RTL | proved | equivalent, full size in one job (mode replace, pulse rule off as `tools/README.rst` says), in about 9 minutes with nothing else on the machine | `make equiv` |
| gate-level netlist from X | every control output known after reset; one short trigger and one short readout test pass | on the netlist of `make synth` above, with the macro models that give read data only in the cycle after the read: every control output, the local-DAQ valid and last included, known in reset and in the 200 cycles after it (`gls_reset`, 278 s) and `gls_short` (five L1As through every builder with selective suppression, force masks, 25% backpressure on both ports and one filter reject, every fragment against the model, and every one copied to the local port and checked against the main port and the local-DAQ model, 18 minutes) pass, one after the other, beside the CI run; `gls_trigger` passed on the local-DAQ tree's netlist and was not run again, and `gls_readout` was not run | `make gls ONLY=gls_reset,gls_short` |
| unit layouts at 384 MHz, WC and BC | every net routed, no DRC violation, no negative setup, hold, recovery or removal slack, routed netlist equal to the RTL | all 15 unit tops pass on the RTL, SDC and configuration of this tree, with the synchronized reset timed like every other input: worst setup +188.9 ps at WC in `gt_l1b`, worst hold +8.0 ps at BC in `gt_srp`, worst recovery +421.2 ps at WC in `gt_tpg`, worst removal +33.4 ps at BC in `gt_lrx`; in the first attempt every unit but `gt_cal` missed removal (by up to 275.3 ps in `gt_tpg`), and buffers at the root of the reset net after the clock tree mend it; `gt_evb` (at 55 and 60 percent utilization) and `gt_met` needed a second attempt with the settings of `pnr/config.mk`; every routed netlist equal to its RTL (table in [doc/layout.rst](doc/layout.rst)) | `make pnr-unit PNR_UNIT=<unit>` for each unit |
| outputs of the sending units against the receivers' port delays | every connection within the delays its receiver assumes, the local-DAQ chip port within the block's port delays | 44 of 44 connections on the fifteen layouts above; least margins 8.4 ps early at BC on `rin_evb_rd_data` and 18.1 ps late at WC on `csr_readout_cfg`; the descriptor of `gt_l1b` and the main-stream taps within their delays; the local-DAQ chip outputs at 322.2 ps at the latest of 1772.8 ps at WC; `rst_n` is not followed, because its sender, the synchronizer of `gt_top`, has no layout of its own | `make pnr-ports` |
| line and branch coverage of the RTL | 90% of lines and of branches in every unit and overall | 99.5% of lines (4,487 of 4,511) and 98.9% of branches (1,660 of 1,678) overall; `gt_cal` 100% and 100%, `gt_bxa` 99.0% and 96.8%; every unit at least 90.8% of lines (`common`) and 95.7% of branches (`common`), the rest at least 99.0% and 96.8% (`gt_bxa`), in the CI run above | `make coverage` |
| cover points of the test plan | every point hit | 224 of 224 hit, among them a calibration decision cut short by a resync strobe in the port register, a pending crossing decided in such a crossing, and a histogram run and its end stage abandoned at `CMD.HIST_START`, in the CI run above | `make coverage` |
| first correct fragment after resync | within 64 crossings | last beat of event 0 at 34.5 crossings, starting from FULL with an L1A in the resync crossing, with the 71 flushed fragments ahead of it leaving one every two cycles (47.1 crossings in the previous tree, whose registered descriptor showed the next one two cycles after a pop) | `make test ONLY=readout_resync` |
| two-beat fragments back to back, no backpressure | one every two cycles | flushed fragments at a resync and queued empty fragments under BUSY leave exactly two cycles apart (65 of 65 and 52 of 52 pairs), every fragment against the model | `make test ONLY='readout_back_to_back_*'` |
| throughput with the transverse-energy sums on, the target traffic and the unsuppressed case | the same throttle, high-water mark and losses as with them off | the same figures in both halves of each run: READY throughout with a high-water mark of 79 beats (507 L1As), and BUSY reached with 278 of 504 L1As empty and none lost; every fragment with status bit 13 | `READOUT_LONG=1 make test ONLY='readout_throughput_long_met_*'` |
| throughput with the local-DAQ port: the target traffic and the unsuppressed case with every kind selected, prescale 1 and 25% random backpressure on both ports, and the target traffic with `ldq_axis_tready` low throughout | main stream, throttle and output occupancy as without the local port; local drops and high-water mark reported | main stream and throttle identical cycle for cycle to the same run without the local port in all three (seed 1, 24,000 crossings): target traffic READY with a high-water mark of 79 beats (507 L1As), of which 507 copied, none dropped, local high-water mark 344 beats; unsuppressed BUSY reached, high-water mark 1,023 beats (504 L1As), 336 copied and 168 dropped, local high-water mark 1,024 beats; local port stopped, 18 copied and 489 dropped, local high-water mark 1,004 beats | `READOUT_LONG=1 make test ONLY='readout_throughput_long_ldq_*'` |
| first correct fragment after resync with the local-DAQ port | the main figure unchanged | event 0's last beat at 36.0 crossings without the local port, with it enabled for every kind and `ldq_axis_tready` high, and with it low throughout, the main stream identical cycle for cycle in the three runs (the seed's backpressure differs from that of `readout_resync`) | `make test ONLY=readout_ldq_resync_target` |

All twelve long throughput runs were repeated on the RTL of this tree and gave the figures above, fragment for fragment against the model. The README of the previous tree gave 279 and 270 empty events for the two unsuppressed runs. Those figures were older than that tree, whose RTL (commit dcd918a) gives 278 and 269 when run again with its own testbench, as this tree does. Every fragment of every top-level readout run is compared beat for beat with the Python model, with the trailer CRC checked against `zlib.crc32`. The short throughput entries in the default test set (`readout_throughput_*`) run a shorter version of the same cases.

## Known issues

- `gls_readout`, the readout test `suppression_selective` on the synthesized netlist, still runs out the two hours of its test table entry before its comparison with the model (three runs on the cluster finder netlist, whose last 1,238 output beats were identical, cycle for cycle, to those of the passing RTL run). It is marked as a known issue in `dv/tests/gls/table.py` and was not run on the current netlist. The readout verdict of `make gls` comes from `gls_short`, which passes.
- The layouts are of units, each with its own clock tree, and the wires between units are not counted. A layout of the whole block has not been run, so the synchronized reset is timed in each unit from the block's port delays (50 ps and 30 percent of the period), and its path from the synchronizer of `gt_top` to the units is timed only with an ideal net in `make synth`. The worst BC hold slacks left are small (8.0 ps in `gt_srp`, 8.4 ps in `gt_rin`). The port check on the fifteen layouts follows 44 connections between units and the local-DAQ chip port.
- The proof that every L1A gives one descriptor in order (`l1b_order`) is bounded. It runs with an L1A FIFO of two entries and a run queue of two runs, at 14 cycles, where its cover run reaches a full FIFO, a lost L1A, a lost L1A into a full run queue, a merge and a tracked lost descriptor. At four FIFO entries the bound reached only 12 cycles in the 3 minutes allowed for one proof, and no unbounded proof was obtained. The product's 64 entries and 16 runs are covered by `l1b_classes`, the Murphi models and simulation.
- The event-slot model holds any three packets of a link with channel decisions in flight, but it does not model the close path from a link to the event builder, so two closes of one link a few cycles apart are checked only by simulation (`readout_third_packet`) and the checker of `gt_evb_slots` (doc/event_protocol.rst).
- The deep event-protocol model once went past its 300 s limit under a machine load of about 15 (83 s to 208 s when run alone). The proof `evb_out`, which once took 616 s under such a load, now runs as three tasks, which took 1.4 s to 9.2 s in the CI run above.
- Hold (-19.6 ps) and removal (-3.5 ps) at the fast corner are negative before the clock and reset trees (`make synth`). Both are left to the layout, whose check fails on either.
- The model places missing and timeout closes at the cycle in which they leave a link, as the specification gives, but normal and error closes do not queue with them, because the specification gives a normal close only as at most 8 cycles after the trailer. It still lets `RL_COUNT_E.LISTED` and `REJECT_COUNT` fall short by the channels listed within 8 cycles and the reject decisions made within 16 cycles before a resync, whose counts the specification does not fix. `readout_overload_reject` asserts that none of its decisions falls in that margin.
- Every test runs twice in CI, once on the simulator and once under Verilator for coverage. `csr_map_two_state` runs on the simulator only, because Verilator applies a reset that is low from time 0 only at the first clock edge and its random start state then shows in the first cycle.
