FILES = ["rtl/common.f", "rtl/macros/macros.f", "rtl/ttx/ttx.f", "dv/bind/ttx.f"]

TESTS = [
    dict(name="ttx_smoke", toplevel="gt_ttx", filelists=FILES, module="test_ttx_smoke",
         seeds=[1, 2]),
    dict(name="ttx_smoke_two_state", toplevel="gt_ttx", filelists=FILES,
         module="test_ttx_smoke", seeds=[3], two_state="gt_ttx"),
]
