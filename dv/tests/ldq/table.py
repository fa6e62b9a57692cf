FILES = ["rtl/common.f", "rtl/macros/macros.f", "dv/bind/common.f", "rtl/ldq/ldq.f",
         "dv/bind/ldq.f"]

TESTS = [
    dict(name="ldq_unit", toplevel="gt_ldq", filelists=FILES, module="test_ldq",
         seeds=[1, 2, 3]),
    dict(name="ldq_unit_two_state", toplevel="gt_ldq", filelists=FILES, module="test_ldq",
         seeds=[4], two_state="gt_ldq"),
]
