FILES = ["rtl/common.f", "rtl/macros/macros.f", "dv/bind/common.f",
         "dv/tests/evb_smoke/core.f", "dv/bind/evb.f"]
FULL_FILES = ["rtl/common.f", "rtl/macros/macros.f", "dv/bind/common.f", "rtl/evb/evb.f",
              "dv/bind/evb.f", "dv/bind/evb_out.f"]

TESTS = [
    dict(name="evb_smoke", toplevel="gt_evb_core", filelists=FILES, module="test_evb_smoke",
         seeds=[1, 2, 3]),
    dict(name="evb_smoke_two_state", toplevel="gt_evb_core", filelists=FILES,
         module="test_evb_smoke", seeds=[4], two_state="gt_evb_core"),
    dict(name="evb_full", toplevel="gt_evb", filelists=FULL_FILES, module="test_evb_full",
         seeds=[1, 2]),
]
