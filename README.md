# Giau-TRC

Giau-TRC is the trigger-and-readout concentrator of one 4 x 8 tile of 5 x 5-crystal calorimeter towers. It takes 32 trigger links and 32 readout links, sends fixed-latency trigger primitives with quadrant sums, a total energy and its window bits on two trigger lanes, and builds one selectively zero-suppressed fragment per Level-1 accept on a 128-bit AXI4-Stream. The design is synthesizable SystemVerilog for one 384 MHz clock in ASAP7.

```
 trigger links x32                                              trigger lanes x2
 ---> gt_lrx x32 -> gt_bxa -> gt_tpg -+-> gt_tet ----------+--> gt_ttx --->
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

## Features

- Trigger link framing that tests every word position at once, locks on three good frames, moves the lock at once after a word slip and zeroes bad frames without shifting the timing.
- Per-link delays of 0 to 15 crossings, bunch-count checks and histogram-based phase measurement with auto-align, with a window that may cross BC0.
- 20 time-shared FIR engines (6 signed taps, 5-tap mode) with a peak finder, strip map, tower Et, fine-grain ratio without division and 16-segment compression.
- Quadrant and total sums with offset and window bits, and two trigger lanes with CRC-16 at a fixed latency.
- Interest classes with 3 x 3 dilation across the tile and eight halo ports whose late or missing words force readout.
- A 1,024-crossing latency buffer with SECDED and crossing stamps, a 64-entry L1A FIFO, lost and flushed runs, and an 8-slot ring.
- Readout packet checks, two-threshold selective zero suppression, kept-peak sums and SECDED derandomizers.
- Four row builders that publish only after the readout energy filter has decided, and an output handler with CRC-32 trailers, backpressure and truncation at resync.
- APB4 registers with staging, active and last-applied copies, parity scrub, error counters and a spy buffer.

The specification is [doc/interface.rst](doc/interface.rst), the microarchitecture [doc/architecture.rst](doc/architecture.rst), the register map [doc/registers.rst](doc/registers.rst) (generated, with the C header `sw/gt_regs.h`) and the review table [doc/design_review.rst](doc/design_review.rst). Tool versions and which tool runs each step are in [tools/README.rst](tools/README.rst).

## Build and test

```
make lint     # Verilator -Wall and slang on every shipped build
make test     # self-checking unit and top-level tests
make elab     # synthesis read of every build: no latch, loop, undriven or multiply driven net
make mutants  # deliberate one-line test bugs, each run against the test that should catch it
make mutant-proofs  # equivalence proofs of the mutants that no test can catch
make model    # Murphi model of the event-slot protocol (outside CI)
make pnr      # layout of each unit top, report check and equivalence of the routed netlist (outside CI)
make regs     # regenerate the register package, C header and register manual
```

CI runs `.ci/run`, which installs the Python packages of `dv/requirements.txt` and runs `make lint elab mutant-proofs mutants` and then `make test`.

## Measured results

| Figure | Target | Measured | Make target |
|---|---|---|---|
| primitive latency | 32 cycles on every crossing | 32 cycles on every scored crossing (295, 475 and 187 crossings on three seeds) | `make test ONLY=trigger_top` |
| relock after a word slip | within 4 clean frames | locked again on the third clean frame with `UNLOCK_COUNT` 15 | `make test ONLY=trigger_lock` |
| single corrupted frame | costs only its crossing | only that crossing differs from a clean run | `make test ONLY=trigger_lock` |
| throttle at 1 MHz Poisson L1A, 25% backpressure, selective suppression | never past WARNING | READY throughout (507 L1As, 24,000 crossings) | `READOUT_LONG=1 make test ONLY='readout_throughput_long_*'` |
| output occupancy, same run | under 512 beats | high-water mark 79 beats, mean normal fragment 44 beats | same |
| stress case, minimal threshold 0 | reported beside the target | READY throughout, high-water mark 180 beats, mean fragment 89 beats | same |
| suppression off | BUSY asserts, no fragment lost | BUSY reached, 278 of 504 L1As empty, none lost, every fragment bit-exact | same |
| mutants | every row killed or proved equivalent, at most two waived | 26 of 30 killed by their tests, 4 proved equivalent, none waived | `make mutants`, `make mutant-proofs` |
| unit layouts at 384 MHz, WC and BC | every net routed, no DRC violation, no negative slack, routed netlist equal to the RTL | 9 of 11 unit tops pass, all 11 routed with no DRC violation and proved equal, `gt_l1b` and `gt_evb` miss hold ([doc/layout.rst](doc/layout.rst)) | `make pnr` |
| event-slot protocol models | no violation, every cover point reached, each under 5 minutes | 783,765 and 531,061 states, no violation, 25 s and 31 s | `make model` |
| first correct fragment after resync | within 64 crossings | last beat of event 0 at 39.5 crossings, starting from FULL with an L1A in the resync crossing | `make test ONLY=readout_resync` |

Every fragment of every top-level readout run is compared beat for beat with the Python model, with the trailer CRC checked against `zlib.crc32`. The short throughput entries in the default test set (`readout_throughput_*`) run a shorter version of the same cases.

## Known issues

- The run queue of lost and flushed events holds 16 runs. A new run starts at every resync or event-counter reset that finds events still pending. If a seventeenth run is needed, the two oldest flushed runs merge (or the L1A joins the newest run), and the lost or flushed fragments of the merged run carry consecutive rather than exact event numbers. Normal and empty fragments always keep their own numbers.
- The Murphi output model checks slightly looser lost-L1A rules than the RTL follows (every L1A lost until resync after one loss, event-counter reset deferred while FULL). The differences are listed in doc/event_protocol.rst, and the output model has not been rerun with the RTL's rules. A full run queue does not force the throttle to FULL.
- The port `csr_rin_timeout` of the readout input is unused, because slot timeouts are generated centrally in the latency buffer.
- Coverage (line, branch and cover points), formal proofs and the synthesis and equivalence runs (`make synth`) are not built yet.
- The layouts of `gt_l1b` and `gt_evb` miss hold (`gt_l1b` -127.2 ps at WC and -89.8 ps at BC, `gt_evb` -15.8 ps at BC). The clock trees of these macro-heavy units are long, and hold repair reaches its buffer limit before every path is padded (doc/layout.rst).
