import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge

RESET_CYCLES = 16
CHECK_CYCLES = 200

CONTROL_OUTPUTS = [
    "throttle_o",
    "m_axis_tvalid",
    "m_axis_tlast",
    "ldq_axis_tvalid",
    "ldq_axis_tlast",
    "pready",
    "pslverr",
    "irq_o",
    "tt_valid_o",
    "tp_valid_o",
] + [f"halo_{port}_out_valid_o" for port in ("n", "ne", "e", "se", "s", "sw", "w", "nw")]

DATA_INPUTS = [
    "tl_data_i", "tl_valid_i", "rl_data_i", "rl_valid_i", "fc_cmd_i", "fc_strobe_i",
    "psel", "penable", "pwrite", "paddr", "pwdata", "pstrb", "pprot",
] + [f"halo_{port}_in_{field}_i" for port in ("n", "ne", "e", "se", "s", "sw", "w", "nw")
     for field in ("valid", "stamp", "edge")]


def unknown_outputs(dut):
    return [name for name in CONTROL_OUTPUTS if not getattr(dut, name).value.is_resolvable]


@cocotb.test()
async def leaves_reset_known(dut):
    """Every register starts unknown; after reset every control output is known."""
    for name in DATA_INPUTS:
        getattr(dut, name).value = 0
    dut.m_axis_tready.value = 1
    dut.ldq_axis_tready.value = 1
    dut.rst_n.value = 0
    cocotb.start_soon(Clock(dut.clk, 2604, unit="ps").start())

    for _ in range(RESET_CYCLES):
        await RisingEdge(dut.clk)
    await FallingEdge(dut.clk)
    unknown = unknown_outputs(dut)
    assert not unknown, f"unknown in reset: {unknown}"
    assert int(dut.pready.value) == 0, "pready asserted in reset"
    assert int(dut.m_axis_tvalid.value) == 0, "tvalid asserted in reset"
    assert int(dut.ldq_axis_tvalid.value) == 0, "local-DAQ tvalid asserted in reset"

    dut.rst_n.value = 1
    for cycle in range(CHECK_CYCLES):
        await FallingEdge(dut.clk)
        unknown = unknown_outputs(dut)
        assert not unknown, f"unknown {cycle} cycles after reset: {unknown}"
        assert int(dut.ldq_axis_tvalid.value) == 0, f"local-DAQ tvalid {cycle} cycles after reset"
