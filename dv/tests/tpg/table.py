import os
from pathlib import Path

HERE = Path(__file__).resolve().parent
DV = HERE.parents[1]
PYTHONPATH = os.pathsep.join(str(p) for p in (HERE, DV, DV / "model"))
FILES = ["dv/tests/tpg/tb.f", "dv/bind/tpg.f"]

TESTS = [
    dict(name="tpg_unit", toplevel="gt_tpg_tb", filelists=FILES, module="test_tpg",
         env=dict(PYTHONPATH=PYTHONPATH), seeds=[1, 2]),
    dict(name="tpg_unit_two_state", toplevel="gt_tpg_tb", filelists=FILES, module="test_tpg",
         env=dict(PYTHONPATH=PYTHONPATH), seeds=[3], two_state="gt_tpg"),
]
