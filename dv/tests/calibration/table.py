import os
from pathlib import Path

HERE = Path(__file__).resolve().parent
DV = HERE.parents[1]
PYTHONPATH = os.pathsep.join(str(p) for p in (HERE, DV / "tests" / "readout", DV, DV / "model"))
ENV = dict(PYTHONPATH=PYTHONPATH)

CHECKERS = sorted(str(path.relative_to(DV.parent)) for path in (DV / "bind").glob("*.f"))
TOP = ["dv/tb_readout/gt_readout_tb.f"] + CHECKERS


def top(name, test, seeds=(1,), timeout=900):
    return dict(name=name, toplevel="gt_readout_tb", filelists=TOP, module="test_sequencer",
                env=dict(ENV, COCOTB_TEST_FILTER=test), seeds=list(seeds), timeout=timeout,
                public=["gt_readout_tb"])


TESTS = [
    dict(name="calibration_model", toplevel="gt_model_tb", filelists=["dv/tb/gt_model_tb.f"],
         module="test_schedule", env=ENV, timeout=300),
]
# one entry per directed case, so the cases run side by side
TESTS += [
    top("calibration_sequence", "full_sequence"),
    top("calibration_loop", "loop_two_passes"),
    top("calibration_start_mid_orbit", "start_mid_orbit"),
    top("calibration_missed", "missed_l1a"),
    top("calibration_early_late", "early_and_late_l1a"),
    top("calibration_busy", "refused_while_busy"),
    top("calibration_fifo_full", "lost_with_full_fifo"),
    top("calibration_resync", "resync_mid_step"),
    top("calibration_resync_cut", "resync_cuts_calibration_crossing"),
]
