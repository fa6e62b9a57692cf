import os
from pathlib import Path

HERE = Path(__file__).resolve().parent
DV = HERE.parents[1]
# the calibration bench and the readout harness first, the trigger bench's read scoring after them
PYTHONPATH = os.pathsep.join(str(p) for p in (HERE, DV / "tests" / "calibration", DV / "tests" / "readout",
                                              DV / "tests" / "trigger", DV, DV / "model"))
ENV = dict(PYTHONPATH=PYTHONPATH)

CHECKERS = sorted(str(path.relative_to(DV.parent)) for path in (DV / "bind").glob("*.f"))
TOP = ["dv/tb_readout/gt_readout_tb.f"] + CHECKERS


def top(name, module, test, seeds=(1,), timeout=900, **extra):
    return dict(name=name, toplevel="gt_readout_tb", filelists=TOP, module=module,
                env=dict(ENV, COCOTB_TEST_FILTER=test, **extra), seeds=list(seeds), timeout=timeout,
                public=["gt_readout_tb"])


TESTS = [
    dict(name="calibration_cases_model", toplevel="gt_model_tb", filelists=["dv/tb/gt_model_tb.f"],
         module="test_model", env=ENV, timeout=300),
]
# one entry per directed case, so the cases run side by side
SCHEDULE = ["delay_across_bc0", "delay_over_two_orbits", "delay_past_max_latency", "delay_equal_to_period",
            "fire_bunch_beyond_orbit", "firing_while_pending", "settings_before_read", "count_and_steps_lowered",
            "stop_with_pending"]
TESTS += [top(f"calibration_cases_{case}", "test_schedule_cases", case) for case in SCHEDULE]
TESTS += [
    top("calibration_cases_hist_mask_on", "test_hist_mask", "mask_on"),
    top("calibration_cases_hist_mask_off", "test_hist_mask", "mask_off"),
    top("calibration_cases_resync_l1a", "test_resync_cases", "l1a_in_resync_crossing"),
    top("calibration_cases_resync_phase", "test_resync_cases", "resync_away_from_phase_zero"),
    top("calibration_cases_cut_firing", "test_cut_cases", "cut_firing"),
    top("calibration_cases_cut_orbit_start", "test_cut_cases", "cut_orbit_start"),
    top("calibration_cases_cut_pending", "test_cut_cases", "cut_pending"),
    top("calibration_cases_reset", "test_recovery", "reset_mid_sequence"),
    top("calibration_cases_parity", "test_recovery", "parity_upset"),
    top("calibration_cases_registers", "test_registers", "register_copies"),
    top("calibration_cases_throughput", "test_throughput_cal", "throughput_with_calibration", timeout=1800),
]
# the full measurement, listed only with READOUT_LONG set
TESTS += [] if not os.environ.get("READOUT_LONG") else [
    top("calibration_cases_throughput_long", "test_throughput_cal", "throughput_with_calibration", timeout=7200,
        READOUT_THROUGHPUT_CROSSINGS="24000"),
]
