import os
from pathlib import Path

HERE = Path(__file__).resolve().parent
DV = HERE.parents[1]
PYTHONPATH = os.pathsep.join(str(p) for p in (HERE, DV / "tests" / "readout", DV / "tests" / "trigger", DV,
                                              DV / "model"))
ENV = dict(PYTHONPATH=PYTHONPATH)

TESTS = [
    dict(name="calibration_cases_model", toplevel="gt_model_tb", filelists=["dv/tb/gt_model_tb.f"],
         module="test_model", env=ENV, timeout=300),
]
