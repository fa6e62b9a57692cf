BXA = ["rtl/common.f", "rtl/macros/macros.f", "dv/bind/common.f", "rtl/tcd/tcd.f", "dv/bind/tcd.f",
       "rtl/bxa/bxa.f", "dv/bind/bxa.f", "dv/tests/bxa/tb.f"]

TESTS = [
    dict(name="bxa_align", toplevel="gt_bxa_tb", filelists=BXA, module="test_bxa_align",
         seeds=[1, 2, 3, 4]),
    dict(name="bxa_hist", toplevel="gt_bxa_tb", filelists=BXA, module="test_bxa_hist", seeds=[1]),
    dict(name="bxa_hist_two_state", toplevel="gt_bxa_tb", filelists=BXA, module="test_bxa_hist",
         seeds=[2], two_state="gt_bxa"),
]
