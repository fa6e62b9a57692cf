import os
from pathlib import Path

HERE = Path(__file__).resolve().parent
DV = HERE.parents[1]
PYTHONPATH = os.pathsep.join(str(p) for p in (HERE, DV, DV / "model"))
ENV = dict(PYTHONPATH=PYTHONPATH)

# every unit's bound checkers run at the top level
CHECKERS = sorted(str(path.relative_to(DV.parent)) for path in (DV / "bind").glob("*.f"))
TOP = ["dv/tb_readout/gt_readout_tb.f"] + CHECKERS


def top(name, module, seeds=(1,), timeout=900, env=ENV, **extra):
    return dict(name=name, toplevel="gt_readout_tb", filelists=TOP, module=module, env=env,
                seeds=list(seeds), timeout=timeout, **extra)


TESTS = [
    dict(name="readout_model", toplevel="gt_model_tb", filelists=["dv/tb/gt_model_tb.f"],
         module="test_model", env=ENV, timeout=300),
]
TESTS += [
    top("readout_top", "test_top", seeds=[1, 2]),
]
TESTS += [
    top("readout_backpressure", "test_backpressure"),
]
TESTS += [
    top("readout_resync", "test_resync"),
    top("readout_resync_misplaced", "test_resync_misplaced"),
    top("readout_l1b", "test_l1b"),
    top("readout_l1b_two_state", "test_l1b", seeds=[2], two_state="gt_top"),
    top("readout_candidates", "test_candidates", seeds=[1, 2]),
]
# transverse-energy sums in the fragments, one entry per case
MET_CASES = dict(sums="random_sums", enable="enable_mid_run", inject="injected_sum_errors", busy="empty_under_busy")
TESTS += [
    top(f"readout_met_{case}", "test_met", seeds=[1, 2] if case == "sums" else [1],
        env=dict(ENV, COCOTB_TEST_FILTER=test))
    for case, test in MET_CASES.items()
]
TESTS += [
    top("readout_runs", "test_runs"),
    top("readout_throttle", "test_throttle"),
    top("readout_throttle_states", "test_throttle_states"),
]
TESTS += [
    top("readout_errors", "test_errors", seeds=[1, 2]),
    top("readout_filter", "test_filter"),
]
TESTS += [
    top("readout_short", "test_short"),
]
# one entry per case, so the cases run side by side
THROUGHPUT = dict(target="target", stress="stress_minimal_zero", off="suppression_off")
TESTS += [
    top(f"readout_throughput_{case}", "test_throughput", env=dict(ENV, COCOTB_TEST_FILTER=test))
    for case, test in THROUGHPUT.items()
]
# the full measurement, about 500 L1As per case, listed only with READOUT_LONG set
TESTS += [] if not os.environ.get("READOUT_LONG") else [
    top(f"readout_throughput_long_{case}", "test_throughput", timeout=7200,
        env=dict(ENV, COCOTB_TEST_FILTER=test, READOUT_THROUGHPUT_CROSSINGS="24000"))
    for case, test in THROUGHPUT.items()
]
# the same traffic with the transverse-energy sums off and on, short in the default set and long when named
MET_THROUGHPUT = dict(target="met_selective", off="met_unsuppressed")
TESTS += [
    top("readout_throughput_met", "test_throughput", timeout=1800, env=dict(ENV, COCOTB_TEST_FILTER="met_selective")),
]
TESTS += [] if not os.environ.get("READOUT_LONG") else [
    top(f"readout_throughput_long_met_{case}", "test_throughput", timeout=10800,
        env=dict(ENV, COCOTB_TEST_FILTER=test, READOUT_THROUGHPUT_CROSSINGS="24000"))
    for case, test in MET_THROUGHPUT.items()
]
TESTS += [
    top("readout_reset", "test_reset", seeds=[1, 2], two_state="gt_top"),
]
# the same neighbour scenario on an orbit that is and one that is not a multiple of 16
TESTS += [
    top("readout_halo_100", "test_halo", env=dict(ENV, HALO_ORBIT="100")),
    top("readout_halo_128", "test_halo", env=dict(ENV, HALO_ORBIT="128")),
]

# the tests drive and read only the bench's own signals, so Verilator exposes no other module
for entry in TESTS:
    if entry["toplevel"] == "gt_readout_tb":
        entry["public"] = ["gt_readout_tb"]

# channel timing: modes and settings changes, and the throughput cases with timing suppression and pile-up
TIMING_THROUGHPUT = dict(target="target", stress="stress_minimal_zero", off="suppression_off")
TESTS += [
    top("readout_timing_modes", "test_timing", seeds=[1, 2], public=["gt_readout_tb"],
        env=dict(ENV, COCOTB_TEST_FILTER="timing_modes")),
    top("readout_timing_bc0", "test_timing", public=["gt_readout_tb"],
        env=dict(ENV, COCOTB_TEST_FILTER="settings_at_bc0")),
    top("readout_throughput_timing", "test_timing", timeout=1800, public=["gt_readout_tb"],
        env=dict(ENV, COCOTB_TEST_FILTER="target|stress_minimal_zero|suppression_off")),
]
TESTS += [] if not os.environ.get("READOUT_LONG") else [
    top(f"readout_throughput_long_timing_{case}", "test_timing", timeout=7200, public=["gt_readout_tb"],
        env=dict(ENV, COCOTB_TEST_FILTER=test, READOUT_THROUGHPUT_CROSSINGS="24000"))
    for case, test in TIMING_THROUGHPUT.items()
]

# channel timing: directed cases of the readout inputs, one cocotb test per case
TESTS += [
    top("readout_timing_cases", "test_timing_cases", seeds=[1, 2], public=["gt_readout_tb"]),
]

# a packet cut two words in behind packets whose decisions are in flight
TESTS += [
    top("readout_third_packet", "test_third_packet", seeds=[1, 2], public=["gt_readout_tb"]),
]

# runs of two-beat fragments under no backpressure: flushed at a resync, and empty behind a timed-out event
TESTS += [
    top("readout_back_to_back_flushed", "test_back_to_back", public=["gt_readout_tb"],
        env=dict(ENV, COCOTB_TEST_FILTER="flushed_run")),
    top("readout_back_to_back_empty", "test_back_to_back", public=["gt_readout_tb"],
        env=dict(ENV, COCOTB_TEST_FILTER="empty_run")),
]

# local-DAQ port: the model against hand-worked cases
TESTS += [
    dict(name="readout_ldq_model", toplevel="gt_model_tb", filelists=["dv/tb/gt_model_tb.f"],
         module="test_ldq_model", env=ENV, timeout=300),
]

# local-DAQ port at the top level, one entry per case; the calibration bench gives the calibration events
LDQ_ENV = dict(ENV, PYTHONPATH=os.pathsep.join((PYTHONPATH, str(DV / "tests" / "calibration"))))
LDQ_CASES = dict(
    disabled=("disabled_at_reset", [1]),
    every_kind=("every_kind_no_backpressure", [1, 2]),
    prescale=("prescale_mixed_kinds", [1]),
    cal_alone=("calibration_bit_alone", [1]),
    fill=("stopped_until_full", [1, 2]),
    room=("exact_room", [1]),
    largest=("largest_fragment", [1]),
    cal_full=("calibration_unsuppressed", [1]),
    backpressure_25=("local_backpressure_25", [1, 2]),
    backpressure_75=("local_backpressure_75", [1, 2]),
    streaming=("one_word_per_cycle", [1, 2]),
)
TESTS += [
    top(f"readout_ldq_{case}", "test_ldq_port", seeds=seeds, public=["gt_readout_tb"],
        env=dict(LDQ_ENV, COCOTB_TEST_FILTER=test))
    for case, (test, seeds) in LDQ_CASES.items()
]

# local-DAQ port: resyncs that cut a copy, and the resync target with the port enabled
TESTS += [
    top("readout_ldq_resync_copy", "test_ldq_resync", public=["gt_readout_tb"],
        env=dict(ENV, COCOTB_TEST_FILTER="truncated_copy")),
    top("readout_ldq_resync_target", "test_ldq_resync", timeout=1800, public=["gt_readout_tb"],
        env=dict(ENV, COCOTB_TEST_FILTER="recovery_unchanged")),
]
# local-DAQ port: LDQ_CFG and counter clears written around a header, and the enable cleared with copies
# queued
TESTS += [
    top("readout_ldq_cfg_write", "test_ldq_settings", public=["gt_readout_tb"],
        env=dict(ENV, COCOTB_TEST_FILTER="write_around_header")),
    top("readout_ldq_enable", "test_ldq_settings", public=["gt_readout_tb"],
        env=dict(ENV, COCOTB_TEST_FILTER="enable_cleared_queued")),
    top("readout_ldq_counter_clear", "test_ldq_settings", public=["gt_readout_tb"],
        env=dict(ENV, COCOTB_TEST_FILTER="counter_clear_around_decision")),
]
# local-DAQ port: reset with the port busy and an access in the first cycle after it
TESTS += [
    top("readout_ldq_reset", "test_ldq_reset", two_state="gt_top", public=["gt_readout_tb"]),
]
# the throughput cases without the local port and with every kind selected, short in the default set and long
# when named
LOCAL_THROUGHPUT = dict(target="local_every_kind", off="local_unsuppressed", stopped="local_stopped")
TESTS += [
    top(f"readout_throughput_ldq_{case}", "test_throughput", timeout=1800, public=["gt_readout_tb"],
        env=dict(ENV, COCOTB_TEST_FILTER=test))
    for case, test in LOCAL_THROUGHPUT.items()
]
TESTS += [] if not os.environ.get("READOUT_LONG") else [
    top(f"readout_throughput_long_ldq_{case}", "test_throughput", timeout=10800, public=["gt_readout_tb"],
        env=dict(ENV, COCOTB_TEST_FILTER=test, READOUT_THROUGHPUT_CROSSINGS="24000"))
    for case, test in LOCAL_THROUGHPUT.items()
]
# local-DAQ registers: LDQ_CFG active copy and upsets, status, counters and the drop interrupt
TESTS += [
    top("readout_ldq_registers", "test_ldq_registers", public=["gt_readout_tb"]),
]
# the L1A FIFO with descriptors queued behind a held output, runs of two-beat fragments and resyncs
FIFO_CASES = dict(bursts="held_bursts", short="short_run", resync="resync_with_entries")
TESTS += [
    top(f"readout_l1a_fifo_{case}", "test_l1a_fifo", public=["gt_readout_tb"],
        env=dict(ENV, COCOTB_TEST_FILTER=test))
    for case, test in FIFO_CASES.items()
]
# the local-DAQ reader with tready toggling and with holds at and inside pairs
LDQ_READER_CASES = dict(toggle="ready_toggling", pair_stalls="pair_stalls")
TESTS += [
    top(f"readout_ldq_reader_{case}", "test_ldq_reader", seeds=[1, 2], public=["gt_readout_tb"],
        env=dict(ENV, COCOTB_TEST_FILTER=test))
    for case, test in LDQ_READER_CASES.items()
]
# the spy buffer read back under traffic, and the derandomizers behind a stalled output
RAM_PATH_CASES = dict(spy_traffic="spy_during_traffic", derandomizer_held="derandomizer_held")
TESTS += [
    top(f"readout_{case}", "test_ram_paths", public=["gt_readout_tb"], env=dict(ENV, COCOTB_TEST_FILTER=test))
    for case, test in RAM_PATH_CASES.items()
]
# overload cases of the counters: rejects decided and then flushed, and packets of old events still arriving
# at a resync
TESTS += [
    top("readout_overload_reject", "test_overload_counters", public=["gt_readout_tb"],
        env=dict(ENV, COCOTB_TEST_FILTER="reject_then_flushed")),
    top("readout_overload_mismatch", "test_overload_counters", timeout=1800, public=["gt_readout_tb"],
        env=dict(ENV, COCOTB_TEST_FILTER="mismatch_behind")),
]
# the L1A FIFO read-ahead under bursts at the minimum spacing, held output and a resync, with the local port
# copying every kind at one word every other cycle
TESTS += [
    top("readout_read_ahead", "test_read_ahead", seeds=[1, 2], public=["gt_readout_tb"]),
]
