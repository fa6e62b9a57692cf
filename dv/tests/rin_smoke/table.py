FILES = ["rtl/common.f", "rtl/macros/macros.f", "rtl/rin/rin.f", "dv/bind/common.f",
         "dv/bind/rin.f"]

TESTS = [
    dict(name="rin_smoke", toplevel="gt_rin", filelists=FILES, module="test_rin_smoke",
         parameters={"LINK_INDEX": 5}, seeds=[1, 2, 3]),
    dict(name="rin_smoke_two_state", toplevel="gt_rin", filelists=FILES,
         module="test_rin_smoke", parameters={"LINK_INDEX": 5}, seeds=[1, 2],
         two_state="gt_rin"),
]
