# Giau-TRC

Giau-TRC is the trigger-and-readout concentrator of one 4 x 8 tile of 5 x 5-crystal calorimeter towers. It takes 32 trigger links and 32 readout links, sends fixed-latency trigger primitives with quadrant sums, a total energy and its window bits on two trigger lanes and up to eight electron and photon candidates on a third, and builds one selectively zero-suppressed fragment per Level-1 accept on a 128-bit AXI4-Stream. The design is synthesizable SystemVerilog for one 384 MHz clock in ASAP7.

```
 trigger links x32                                              trigger lanes x3
 ---> gt_lrx x32 -> gt_bxa -> gt_tpg -+-> gt_tet, gt_clu --+--> gt_ttx --->
                     (rings,          |                    |
                      histogram)      +-> gt_srp <-> halo ports x8
                                      |      |             |
 fast commands                        v      v             v
 ---> gt_tcd (timing, throttle)     gt_l1b (latency buffer, L1A FIFO, runs, slots)
                                      |  slot broadcast          | descriptors
 readout links x32                    v                          v
 ---> gt_rin x32 (match, suppress, derandomize) ---> gt_evb (builders, filter, output) ---> AXI4-Stream
                                                                        ^
 APB4 <---> gt_csr (shadow registers, scrub, counters, spy buffer) -----+
```

## Release status

Release 1.0 is commit 2f1618a (tag `v1.0`), and the README of that commit gives the figures measured on it. Since then the cluster finder, the first item of the later work, has been added: the unit `gt_clu`, a third trigger lane, a candidate column in the latency buffer, and a candidate block in every normal fragment, whose header now carries format version 1. Lanes 0 and 1 and the primitive latency are as in release 1.0. One fault of release 1.0 has been fixed since: after a resync in mid-crossing, the lookup of the crossing cut short could arrive after the L1A of the new crossing, which then took its record as never read and had every latency-buffer part marked stale (`readout_resync_misplaced`). The figures below are those of the current tree, except where a row says release 1.0. Nothing in the known-issues list is a data corruption or a hang.

## Features

- Trigger link framing that tests every word position at once, locks on three good frames, moves the lock at once after a word slip and zeroes bad frames without shifting the timing.
- Per-link delays of 0 to 15 crossings, bunch-count checks and histogram-based phase measurement with auto-align, with a window that may cross BC0.
- 20 time-shared FIR engines (6 signed taps, 5-tap mode) with a peak finder, strip map, tower Et, fine-grain ratio without division and 16-segment compression.
- Quadrant and total sums with offset and window bits, and three trigger lanes with CRC-16 at a fixed latency.
- A cluster finder with local-maximum seeds, full-width 3 x 3 energies, 2 x 2 cores and an isolation compare without division, whose up to eight candidates per crossing leave on the third lane with the primitives and are kept in the latency buffer and in a candidate block of every normal fragment.
- Interest classes with 3 x 3 dilation across the tile and eight halo ports whose late or missing words force readout, with incoming words placed by crossing count so that any orbit length from 64 to 4,096 loses no on-time word.
- A 1,024-crossing latency buffer with SECDED and crossing stamps, a 64-entry L1A FIFO, lost and flushed runs in a 16-run queue whose overflow is marked in every fragment it renumbers, counted and held at FULL, and an 8-slot ring.
- Readout packet checks, two-threshold selective zero suppression, kept-peak sums and SECDED derandomizers.
- Four row builders that publish only after the readout energy filter has decided, and an output handler with CRC-32 trailers, backpressure and truncation at resync.
- A throttle with warning and busy levels that have hysteresis, and FULL and OUT_OF_SYNC states that hold until resync.
- APB4 registers with one wait state, staging, active and last-applied copies, parity scrub, error counters and a spy buffer.

The specification is [doc/interface.rst](doc/interface.rst), the microarchitecture [doc/architecture.rst](doc/architecture.rst), the formal proofs [doc/formal.rst](doc/formal.rst), the test plan with its cover points [doc/test_plan.rst](doc/test_plan.rst), the layout [doc/layout.rst](doc/layout.rst), the register map [doc/registers.rst](doc/registers.rst) (generated, with the C header `sw/gt_regs.h`) and the review table [doc/design_review.rst](doc/design_review.rst). Tool versions and which tool runs each step are in [tools/README.rst](tools/README.rst).

## Build and test

```
make lint       # Verilator -Wall and slang on every shipped build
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

CI runs `.ci/run`, which installs what the checks use (the Python packages of `dv/requirements.txt`, and `make`, `gcc`, `g++`, `perl` and `ccache` from Debian) and runs `make lint elab mutant-proofs mutants`, then `make formal`, `make test` and `make coverage`. Synthesis, equivalence, the gate-level runs, the layout and the Murphi models run outside CI from the make targets above, on a clean clone. The synthesis and layout steps need the ASAP7 platform of the OpenROAD flow in `$FLOW_HOME`. Which tool runs each step is in [tools/README.rst](tools/README.rst).

## Measured results

| Figure | Target | Measured | Make target |
|---|---|---|---|
| primitive latency | 32 cycles on every crossing | 32 cycles on every scored crossing of every lane, candidates included (295, 475, 187, 294 and 474 crossings on five seeds, capture phases 5, 7, 2, 0 and 1; 123 crossings in each test of `trigger_lock` with errors and unlock) | `make test ONLY=trigger_top,trigger_lock` |
| relock after a word slip | within 4 clean frames | locked again on the third clean frame with `UNLOCK_COUNT` 15 | `make test ONLY=trigger_lock` |
| single corrupted frame | costs only its crossing | only that crossing differs from a clean run | `make test ONLY=trigger_lock` |
| throttle at 1 MHz Poisson L1A, 25% backpressure, selective suppression | never past WARNING | READY throughout (507 L1As over 23,635 crossings), on commit 1068b77 | `READOUT_LONG=1 make test ONLY='readout_throughput_long_*'` |
| output occupancy, same run | under 512 beats | high-water mark 79 beats, mean normal fragment 46.0 beats (44 at release 1.0, before the candidate block) | same |
| stress case, minimal threshold 0 | reported beside the target | READY throughout, high-water mark 180 beats, mean fragment 90.9 beats | same |
| suppression off | BUSY asserts, no fragment lost | BUSY reached, 279 of 504 L1As empty, none lost, every fragment bit-exact | same |
| mutants | every row killed or proved equivalent, at most two waived | 40 live rows, 10 of them drawn from the cluster finder and the lines changed for it: 35 killed by their tests, 4 proved equivalent, 1 waived (m31, whose equivalence `make formal` proves, reason in `dv/mutants/waivers.tsv`); 2 rows left the table because their lines are gone | `make mutants`, `make mutant-proofs` |
| event-slot protocol models | no violation, every cover point reached, each under 5 minutes | 783,765, 618,073 and 347,598 states (protocol, output, output at 16 runs), no violation, 21 s, 55 s and 81 s at a load average of 13, on commit 1068b77 | `make model` |
| formal proofs | every proof passes, a bounded one states its depth | 13 of 13 proofs pass (12 unbounded, `l1b_order` bounded at 12 cycles), the cluster finder's seed rule and compaction (`clu_cand`) included, and all 10 cover runs reach their cases; L1As, resyncs and ECRs may come in any cycle in `l1b_order` and `l1b_classes` | `make formal` |
| cells and area, full size | (reported) | 975,108 cells (210,876 registers), 268,969 um2 with 63 macros (25 fakeram7_256x256, 4 fakeram7_64x256, 34 fakeram_256x128, 2,818,048 bits); largest array in flops 3,456 bits | `make synth` |
| setup slack, slow corner, 384 MHz | no negative slack | +345.8 ps by the synthesis estimate of wires and clock tree, built with 550 ps held back for the layout; +715.6 ps by static timing with ideal clocks | `make synth` |
| hold slack, fast corner, before the clock tree | reported | -18.4 ps at the histogram macro's write-data pins (ideal clocks, no hold buffers, repaired by the layout) | `make synth` |
| equivalence, synthesized netlist against the RTL | proved | equivalent on commit 7c29f97, whose RTL is the current one, full size in one job (mode replace, pulse rule off as `tools/README.rst` says), 11 minutes | `make equiv` |
| gate-level netlist from X | every control output known after reset; one short trigger and one short readout test pass | on the netlist of commit 1068b77: every control output known in reset and in the 200 cycles after it, and `lock_from_power_up` (trigger, all three lanes against the model) passes; `suppression_selective` (readout) ran out its two hours before its verdict, with its 1,238 output beats identical, cycle for cycle, to those of the RTL run of the same test and seed, which passed against the model (see the known issues) | `make gls` |
| unit layouts at 384 MHz, WC and BC, release 1.0 | every net routed, no DRC violation, no negative slack, routed netlist equal to the RTL | all 11 unit tops on one commit: every net routed, no router DRC violation, setup and hold met at both corners (worst setup +287.8 ps at WC in `gt_bxa`, worst hold +3.7 ps at BC in `gt_l1b`) and every routed netlist proved equal to its RTL (table in [doc/layout.rst](doc/layout.rst)) | `make pnr` |
| unit layouts of the cluster finder RTL | as above | all 12 unit tops in one run on commit 1068b77 pass (worst setup +182.6 ps at WC in `gt_l1b`, worst hold +6.3 ps at BC in `gt_evb`); with the held outputs of the current SDC, 11 of 12 pass and `gt_bxa` misses hold at BC by 12.8 ps at its held outputs (see the known issues); every routed netlist equal to its RTL (tables in [doc/layout.rst](doc/layout.rst)) | `make pnr` |
| outputs of the sending units against the receivers' port delays | every connection within the delays its receiver assumes | 27 of 28 connections on the current layouts; `evb_release` into `gt_l1b` arrives 484.7 ps late at WC (7 of 28 on the layouts of commit 1068b77 before the held outputs) | `make pnr` (`pnr/ports.py`) |
| line and branch coverage of the RTL | 90% of lines and of branches in every unit and overall | 99.5% of lines and 99.1% of branches overall; `gt_clu` 99.6% and 97.8%; every unit at least 90.5% of lines (`common`) and 95.5% of branches (`common`), the rest at least 98.9% and 96.6% | `make coverage` |
| cover points of the test plan | every point hit | 106 of 106 hit, the cluster finder's included | `make coverage` |
| first correct fragment after resync | within 64 crossings | last beat of event 0 at 39.5 crossings, starting from FULL with an L1A in the resync crossing | `make test ONLY=readout_resync` |

Every fragment of every top-level readout run is compared beat for beat with the Python model, with the trailer CRC checked against `zlib.crc32`. The short throughput entries in the default test set (`readout_throughput_*`) run a shorter version of the same cases.

## Known issues

- `make gls` does not complete on the cluster finder netlist. `gls_reset` and `gls_trigger` pass, but `gls_readout` ran out the two hours of its test table entry before its comparison with the model, in each of three runs on a shared machine. In the last run (netlist of commit 1068b77) its 1,238 output beats were identical, cycle for cycle, to those of the RTL run of the same test and seed, which passed against the model. The gate-level runs were not repeated on the netlist of the resync lookup fix (commit 7c29f97), which `make equiv` proves equal to its RTL.
- `pnr/ports.py` fails for one connection. `evb_release` leaves `gt_evb` through logic from the held `tcd_timing` and reaches `gt_l1b` 484.7 ps after the maximum input delay, more than the 389.4 ps of setup slack in the `gt_l1b` layout. A larger maximum delay on that input, or a register on the output, was not tried.
- `gt_bxa` misses hold at BC at its held outputs in both layouts with them: by 12.8 ps held for 230 ps, and by 28.4 ps held 40 ps longer, where its outputs still arrive 11.6 ps after what `gt_tpg` assumes. The routed clock tree came out earlier than at the hold repair, and the repair reached its buffer limit after the clock tree. The SDC keeps the first figure.
- The layouts are of units, each with its own clock tree, and the wires between units are not counted. A layout of the whole block has not been run. The worst BC hold slacks left are small (3.9 ps in `gt_csr`, 6.4 ps in `gt_evb`).
- The proof that every L1A gives one descriptor in order (`l1b_order`) is bounded at 12 cycles, which reaches neither a full L1A FIFO nor a full run queue. Its cover run reaches a full run queue and a run merge in cycle 19. A deeper bound and an unbounded proof with lemmas on the run queue took longer than the 3 minutes allowed for one proof. Lost events and run merges are covered by `l1b_classes`, the Murphi models and simulation.
- Mutant m31 is waived rather than listed as proved. The proof `l1b_m31` (`make formal`) shows it equal to the product, but `make mutant-proofs` runs equivalence configurations only. The guard it changes in `gt_l1b_slots` is kept, and `l1b_flags` proves that it never holds a broadcast back, because a slot's flags are always committed before its broadcast.
- The trigger-path units copy their settings from the active registers as the BC0-tagged crossing passes, and the parity scrub repairs only the active registers. An upset of an active word that is copied before its repair (up to about 157 cycles) stays in use until the next BC0-tagged crossing. Driving the copies from the last applied value while the word's parity is bad would close it, and was not done.
- `gt_clu` holds the reset values of its setting copies (256, 8 and 26) as literals rather than taking them from the generated register package, so a change of the register description would not reach them.
- Hold at the fast corner is negative before the clock tree (-18.4 ps at macro data pins, `make synth`). It is left to the layout's hold repair.
- Every test runs twice in CI, once on the simulator and once under Verilator for coverage. `csr_map_two_state` runs on the simulator only, because Verilator applies a reset that is low from time 0 only at the first clock edge and its random start state then shows in the first cycle.
