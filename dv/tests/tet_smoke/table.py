FILES = ["rtl/common.f", "rtl/macros/macros.f", "rtl/tet/tet.f", "dv/bind/tet.f"]

TESTS = [
    dict(name="tet_smoke", toplevel="gt_tet", filelists=FILES, module="test_tet_smoke",
         seeds=[1, 2]),
    dict(name="tet_smoke_two_state", toplevel="gt_tet", filelists=FILES,
         module="test_tet_smoke", seeds=[3], two_state="gt_tet"),
]
