FILES = ["rtl/common.f", "rtl/macros/macros.f", "dv/bind/common.f", "rtl/cal/cal.f", "dv/bind/cal.f"]

TESTS = [
    dict(name="cal", toplevel="gt_cal", filelists=FILES, module="test_cal", seeds=[1, 2]),
    dict(name="cal_two_state", toplevel="gt_cal", filelists=FILES, module="test_cal", seeds=[3],
         two_state="gt_cal"),
    dict(name="cal_resync_cut_after_l1a", toplevel="gt_cal", filelists=FILES, module="test_cal_cut",
         seeds=[1]),
]
