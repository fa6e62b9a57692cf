FILES = ["rtl/common.f", "rtl/macros/macros.f", "dv/bind/common.f",
         "dv/tests/evb_out_smoke/evb_out.f", "dv/bind/evb_out.f"]

TESTS = [
    dict(name="evb_out_smoke", toplevel="gt_evb_out", filelists=FILES, module="test_evb_out",
         seeds=[1, 2]),
    dict(name="evb_out_smoke_two_state", toplevel="gt_evb_out", filelists=FILES,
         module="test_evb_out", seeds=[3], two_state="gt_evb_out"),
]
