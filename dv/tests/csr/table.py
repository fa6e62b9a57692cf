from pathlib import Path

ROOT = Path(__file__).resolve().parents[3]
CSR = ["rtl/common.f", "rtl/macros/macros.f", "dv/bind/common.f", "rtl/csr/csr.f", "dv/bind/csr.f"]

TESTS = [
    dict(name="csr_map", toplevel="gt_csr", filelists=CSR, module="test_csr_map"),
    dict(name="csr_shadow", toplevel="gt_csr", filelists=CSR, module="test_csr_shadow"),
    dict(name="csr_hold", toplevel="gt_csr", filelists=CSR, module="test_csr_hold"),
    dict(name="csr_status", toplevel="gt_csr", filelists=CSR, module="test_csr_status"),
    dict(name="csr_spy", toplevel="gt_csr", filelists=CSR, module="test_csr_spy"),
    dict(name="csr_map_two_state", toplevel="gt_csr", filelists=CSR, module="test_csr_map",
         seeds=[1, 2], two_state="gt_csr",
         env={"COCOTB_TEST_FILTER": "reset_values|access_types|reset_mid_transfer"},
         verilator_skip="Verilator starts every variable at random and applies a reset that is "
                        "low from time 0 only at the first clock edge, so the checker sees the random "
                        "pready of that edge; the simulator runs it from a random state of gt_csr"),
    dict(name="csr_spy_two_state", toplevel="gt_csr", filelists=CSR, module="test_csr_spy",
         seeds=[3], two_state="gt_csr"),
]

# the same register tests through the top level, once every unit of it is present
TOP = ["rtl/gt_top.f"] + sorted(str(p.relative_to(ROOT)) for p in (ROOT / "dv/bind").glob("*.f"))
TOP_READY = all((ROOT / "rtl" / unit / f"{unit}.f").exists()
                for unit in ("tcd", "lrx", "bxa", "tpg", "tet", "srp", "ttx", "l1b", "rin", "evb"))
if TOP_READY:
    TESTS += [
        dict(name="csr_top_map", toplevel="gt_top", filelists=TOP, module="test_csr_map"),
        dict(name="csr_top_shadow", toplevel="gt_top", filelists=TOP, module="test_csr_shadow",
             env={"COCOTB_TEST_FILTER": "apply_at_bc0|scrub_repairs_from_applied|filter_latch"
                                        "|hist_start_pulse"}),
    ]

# the top-level runs reach only the ports and the register block, so Verilator exposes no more
for entry in TESTS:
    if entry["toplevel"] == "gt_top":
        entry["public"] = ["gt_top", "gt_csr"]
