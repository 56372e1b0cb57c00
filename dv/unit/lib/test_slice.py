# =============================================================================
# test_slice.py
# Runs the register slice tests on Verilator
# =============================================================================

from lib_runner import PKG, build_and_check


def test_slice():
    build_and_check(
        "slice",
        "kun_axi_slice",
        [PKG, "rtl/lib/kun_axi_slice.sv"],
        "tb_slice",
        parameters={"WIDTH": 32},
    )
