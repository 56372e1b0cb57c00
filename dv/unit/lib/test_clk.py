# =============================================================================
# test_clk.py
# Runs the clock gate and synchronizer tests on Verilator
# =============================================================================

from lib_runner import PKG, build_and_check

SOURCES = [
    PKG,
    "rtl/lib/kun_clock_gate.sv",
    "rtl/lib/kun_sync.sv",
    "rtl/lib/kun_reset_sync.sv",
    "dv/unit/lib/kun_clk_tb.sv",
    "dv/unit/lib/kun_clk_tb.vlt",
]


def test_clk():
    build_and_check("clk", "kun_clk_tb", SOURCES, "tb_clk")
