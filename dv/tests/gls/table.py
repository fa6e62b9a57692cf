import os
from pathlib import Path

HERE = Path(__file__).resolve().parent
DV = HERE.parents[1]


def path(*folders):
    return os.pathsep.join(str(folder) for folder in (HERE, DV, DV / "model", *folders))


# gate-level runs of the synthesized netlist, started by make gls after make synth; the
# readout run takes about an hour on a loaded machine, so each gets two hours of wall clock;
# the short readout case took about a quarter of an hour before it waited for its local-DAQ
# copies, which lengthen its simulated time by two thirds, so it gets an hour and a half
TESTS = [
    dict(name="gls_reset", toplevel="gt_top", filelists=["dv/gls/gt_top_gls.f"],
         module="test_gls_reset", env=dict(PYTHONPATH=path()), gate_level=True, long=True,
         timeout=7200),
    dict(name="gls_trigger", toplevel="gt_trigger_tb", filelists=["dv/gls/gt_trigger_gls.f"],
         module="test_lock", gate_level=True, long=True, timeout=7200,
         env=dict(PYTHONPATH=path(DV / "tests/trigger"), COCOTB_TEST_FILTER="lock_from_power_up")),
    dict(name="gls_readout", toplevel="gt_readout_tb", filelists=["dv/gls/gt_readout_gls.f"],
         module="test_top", gate_level=True, long=True, timeout=7200,
         env=dict(PYTHONPATH=path(DV / "tests/readout"), COCOTB_TEST_FILTER="suppression_selective"),
         known_issue="runs out its two hours of wall clock before its comparison with the model"),
    dict(name="gls_short", toplevel="gt_readout_tb", filelists=["dv/gls/gt_readout_gls.f"],
         module="test_short", gate_level=True, long=True, timeout=5400,
         env=dict(PYTHONPATH=path(DV / "tests/readout"))),
]
