FILES = ["rtl/common.f", "rtl/macros/macros.f", "dv/bind/common.f", "rtl/l1b/l1b.f",
         "dv/bind/l1b.f"]

TESTS = [
    dict(name="l1b_smoke", toplevel="gt_l1b", filelists=FILES, module="test_l1b"),
    dict(name="l1b_smoke_two_state", toplevel="gt_l1b", filelists=FILES, module="test_l1b",
         seeds=[3], two_state="gt_l1b"),
]
