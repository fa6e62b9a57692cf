TPG = ["rtl/common.f", "rtl/macros/macros.f", "dv/bind/common.f", "rtl/tpg/tpg.f", "dv/bind/tpg.f"]

TESTS = [
    dict(name="tpg_smoke", toplevel="gt_tpg", filelists=TPG, module="test_tpg_smoke"),
    dict(name="tpg_smoke_two_state", toplevel="gt_tpg", filelists=TPG, module="test_tpg_smoke",
         seeds=[2], two_state="gt_tpg"),
]
