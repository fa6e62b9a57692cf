import os
from pathlib import Path

HERE = Path(__file__).resolve().parent
DV = HERE.parents[1]
PYTHONPATH = os.pathsep.join(str(p) for p in (HERE, DV, DV / "model"))

# every unit's bound checkers run at the top level
CHECKERS = sorted(str(path.relative_to(DV.parent)) for path in (DV / "bind").glob("*.f"))
TOP = ["dv/tb/gt_trigger_tb.f"] + CHECKERS

TESTS = [
    dict(name="trigger_model", toplevel="gt_model_tb", filelists=["dv/tb/gt_model_tb.f"],
         module="test_model", env=dict(PYTHONPATH=PYTHONPATH), timeout=300),
]
TESTS += [
    dict(name="trigger_top", toplevel="gt_trigger_tb", filelists=TOP, module="test_top",
         env=dict(PYTHONPATH=PYTHONPATH), seeds=[1, 2, 3, 4, 5]),
]
TESTS += [
    dict(name="trigger_lock", toplevel="gt_trigger_tb", filelists=TOP, module="test_lock",
         env=dict(PYTHONPATH=PYTHONPATH)),
]
TESTS += [
    dict(name="trigger_config", toplevel="gt_trigger_tb", filelists=TOP, module="test_config",
         env=dict(PYTHONPATH=PYTHONPATH), seeds=[1, 2]),
]
TESTS += [
    dict(name="trigger_timing", toplevel="gt_trigger_tb", filelists=TOP, module="test_timing",
         env=dict(PYTHONPATH=PYTHONPATH)),
]
TESTS += [
    dict(name="trigger_reset", toplevel="gt_trigger_tb", filelists=TOP, module="test_reset",
         env=dict(PYTHONPATH=PYTHONPATH), seeds=[1, 2], two_state="gt_top"),
]
TESTS += [
    dict(name="trigger_hist", toplevel="gt_trigger_tb", filelists=TOP, module="test_hist",
         env=dict(PYTHONPATH=PYTHONPATH)),
    dict(name="trigger_hist_two_state", toplevel="gt_trigger_tb", filelists=TOP, module="test_hist",
         env=dict(PYTHONPATH=PYTHONPATH), seeds=[2], two_state="gt_top"),
]
# auto-align with windows that end at the last bunch, at the bunch before it, mid-orbit and at bunch 0
HIST_APPLY = dict(last_bunch=0, bunch_before_last=127, across_bc0=64, ends_at_bc0=1)
TESTS += [
    dict(name=f"trigger_hist_apply_{case}", toplevel="gt_trigger_tb", filelists=TOP, module="test_hist_apply",
         env=dict(PYTHONPATH=PYTHONPATH, COCOTB_TEST_FILTER="apply_at_next_bc0", HIST_WINDOW_START=str(start)))
    for case, start in HIST_APPLY.items()
]
# a window that ends at bunch 0 with capture phase 1, whose last capture falls in the apply cycle
TESTS += [
    dict(name=f"trigger_hist_apply_phase1_{case}", toplevel="gt_trigger_tb", filelists=TOP, module="test_hist_apply",
         env=dict(PYTHONPATH=PYTHONPATH, COCOTB_TEST_FILTER="apply_with_done", HIST_BX_OFFSET=str(offset)))
    for case, offset in dict(offset1=1, offset0=0).items()
]
# CMD.HIST_START 27 cycles before the BC0 strobe inside a pass and 2, 14 and 27 cycles after it
HIST_RESTART = dict(before=-27, after2=2, after14=14, after27=27)
TESTS += [
    dict(name=f"trigger_hist_restart_{case}_align{align}", toplevel="gt_trigger_tb", filelists=TOP,
         module="test_hist_restart",
         env=dict(PYTHONPATH=PYTHONPATH, COCOTB_TEST_FILTER="restart_during_pass", HIST_RESTART_OFFSET=str(offset),
                  HIST_AUTO_ALIGN=str(align)))
    for case, offset in HIST_RESTART.items() for align in (0, 1)
]
# CMD.HIST_START 1, 8, 9 and 10 cycles after the last capture of a run, which ends at 9, and 8 and 9 without auto-align
HIST_RESTART_END = [(1, 1), (8, 1), (9, 1), (10, 1), (8, 0), (9, 0)]
TESTS += [
    dict(name=f"trigger_hist_restart_end{offset}_align{align}", toplevel="gt_trigger_tb", filelists=TOP,
         module="test_hist_restart",
         env=dict(PYTHONPATH=PYTHONPATH, COCOTB_TEST_FILTER="restart_at_run_end", HIST_END_OFFSET=str(offset),
                  HIST_AUTO_ALIGN=str(align)))
    for offset, align in HIST_RESTART_END
]
# a first CMD.HIST_START that completes 0 to 3 cycles after a BC0 strobe
TESTS += [
    dict(name=f"trigger_hist_start_after{offset}", toplevel="gt_trigger_tb", filelists=TOP,
         module="test_hist_restart",
         env=dict(PYTHONPATH=PYTHONPATH, COCOTB_TEST_FILTER="first_command_near_bc0", HIST_START_OFFSET=str(offset)))
    for offset in range(4)
]
TESTS += [
    dict(name="trigger_halo", toplevel="gt_trigger_tb", filelists=TOP, module="test_halo",
         env=dict(PYTHONPATH=PYTHONPATH), seeds=[1, 2]),
]
TESTS += [
    dict(name="trigger_cluster", toplevel="gt_trigger_tb", filelists=TOP, module="test_cluster",
         env=dict(PYTHONPATH=PYTHONPATH), seeds=[1, 2]),
    dict(name="trigger_cluster_random", toplevel="gt_trigger_tb", filelists=TOP,
         module="test_cluster_random", env=dict(PYTHONPATH=PYTHONPATH), seeds=[1, 2, 3]),
]
TESTS += [
    dict(name="trigger_parity_copy", toplevel="gt_trigger_tb", filelists=TOP, module="test_parity_copy",
         env=dict(PYTHONPATH=PYTHONPATH), seeds=[1, 2, 3]),
]
TESTS += [
    dict(name="trigger_met", toplevel="gt_trigger_tb", filelists=TOP, module="test_met",
         env=dict(PYTHONPATH=PYTHONPATH), seeds=[1, 2]),
    dict(name="trigger_met_hold", toplevel="gt_trigger_tb", filelists=TOP, module="test_met_hold",
         env=dict(PYTHONPATH=PYTHONPATH), seeds=[1, 2]),
    dict(name="trigger_met_random", toplevel="gt_trigger_tb", filelists=TOP, module="test_met_random",
         env=dict(PYTHONPATH=PYTHONPATH), seeds=[1, 2, 3, 4, 5]),
]

# the tests drive and read only the bench's own signals, so Verilator exposes no other module
for entry in TESTS:
    if entry["toplevel"] == "gt_trigger_tb":
        entry["public"] = ["gt_trigger_tb"]
