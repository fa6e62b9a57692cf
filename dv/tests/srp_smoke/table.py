FILES = ["rtl/common.f", "rtl/macros/macros.f", "rtl/srp/srp.f", "dv/bind/srp.f"]

TESTS = [
    dict(name="srp_smoke", toplevel="gt_srp", filelists=FILES, module="test_srp_smoke",
         seeds=[1, 2]),
    dict(name="srp_smoke_two_state", toplevel="gt_srp", filelists=FILES,
         module="test_srp_smoke", seeds=[3], two_state="gt_srp"),
]
