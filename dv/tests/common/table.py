COMMON = ["rtl/common.f", "rtl/macros/macros.f", "dv/bind/common.f", "dv/tests/common/tb.f"]

TESTS = [
    dict(name="common_crc", toplevel="gt_crc_tb", filelists=COMMON, module="test_crc"),
]
TESTS += [
    dict(name=f"common_secded_{width}", toplevel="gt_secded_tb", filelists=COMMON,
         module="test_secded", parameters={"DATA_W": width})
    for width in (64, 104)
]

RAM_SHAPES = [
    dict(WIDTH=24, DEPTH=100),
    dict(WIDTH=112, DEPTH=256, MACRO_DEPTH=256, MACRO_WIDTH=128),
    dict(WIDTH=300, DEPTH=200, MACRO_DEPTH=64, MACRO_WIDTH=256),
    dict(WIDTH=39, DEPTH=4096, MACRO_DEPTH=2048, MACRO_WIDTH=39),
    dict(WIDTH=256, DEPTH=1024, MACRO_DEPTH=256, MACRO_WIDTH=256),
    dict(WIDTH=64, DEPTH=512, MACRO_DEPTH=256, MACRO_WIDTH=64),
    dict(WIDTH=40, DEPTH=256, MACRO_DEPTH=256, MACRO_WIDTH=32),
]
TESTS += [
    dict(name=f"common_ram_{shape['WIDTH']}x{shape['DEPTH']}", toplevel="gt_ram_sp",
         filelists=COMMON, module="test_ram", parameters=shape)
    for shape in RAM_SHAPES
]

FIFO_SHAPES = [
    dict(WIDTH=16, DEPTH=8, ALMOST_FULL=6),
    dict(WIDTH=32, DEPTH=64, ALMOST_FULL=60),
    dict(WIDTH=100, DEPTH=64, ALMOST_FULL=48),
    dict(WIDTH=40, DEPTH=512, ALMOST_FULL=500, MACRO_DEPTH=256, MACRO_WIDTH=32),
    dict(WIDTH=128, DEPTH=1024, ALMOST_FULL=1000),
]
TESTS += [
    dict(name=f"common_fifo_{shape['WIDTH']}x{shape['DEPTH']}", toplevel="gt_fifo_sync",
         filelists=COMMON, module="test_fifo", parameters=shape)
    for shape in FIFO_SHAPES
]
TESTS += [
    dict(name="common_fifo_two_state", toplevel="gt_fifo_sync", filelists=COMMON,
         module="test_fifo", parameters=FIFO_SHAPES[2], seeds=[1, 2], two_state="gt_fifo_sync"),
    dict(name="common_rst_sync", toplevel="gt_rst_sync", filelists=COMMON, module="test_rst_sync"),
    dict(name="common_rst_sync_3", toplevel="gt_rst_sync", filelists=COMMON,
         module="test_rst_sync", parameters=dict(STAGES=3)),
]
