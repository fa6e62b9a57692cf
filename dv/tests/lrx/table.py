LRX = ["rtl/common.f", "rtl/macros/macros.f", "dv/bind/common.f", "rtl/lrx/lrx.f", "dv/bind/lrx.f"]

TESTS = [
    dict(name="lrx_smoke", toplevel="gt_lrx", filelists=LRX, module="test_lrx", seeds=[1, 2, 3]),
    dict(name="lrx_two_state", toplevel="gt_lrx", filelists=LRX, module="test_lrx", seeds=[4],
         two_state="gt_lrx"),
]
