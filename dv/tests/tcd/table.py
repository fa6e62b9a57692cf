TCD = ["rtl/common.f", "rtl/macros/macros.f", "dv/bind/common.f", "rtl/tcd/tcd.f", "dv/bind/tcd.f"]

TESTS = [
    dict(name="tcd_smoke", toplevel="gt_tcd", filelists=TCD, module="test_tcd", seeds=[1, 2]),
    dict(name="tcd_two_state", toplevel="gt_tcd", filelists=TCD, module="test_tcd", seeds=[3],
         two_state="gt_tcd"),
    dict(name="tcd_full_cause", toplevel="gt_tcd", filelists=TCD, module="test_full_cause"),
]
