FILES = ["rtl/common.f", "rtl/macros/macros.f", "rtl/clu/clu.f", "dv/bind/clu.f"]

TESTS = [
    dict(name="clu_unit", toplevel="gt_clu", filelists=FILES, module="test_clu", seeds=[1, 2]),
    dict(name="clu_unit_two_state", toplevel="gt_clu", filelists=FILES, module="test_clu",
         seeds=[3], two_state="gt_clu"),
]
