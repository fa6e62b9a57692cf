FILES = ["rtl/common.f", "rtl/macros/macros.f", "rtl/met/met.f", "dv/bind/met.f"]

TESTS = [
    dict(name="met_unit", toplevel="gt_met", filelists=FILES, module="test_met", seeds=[1, 2]),
]
