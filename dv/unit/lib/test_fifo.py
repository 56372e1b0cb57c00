# =============================================================================
# test_fifo.py
# Runs the FIFO tests on Verilator
# =============================================================================

import pytest

from lib_runner import PKG, build_and_check

SOURCES = [PKG, "rtl/lib/kun_fifo.sv"]
WIDTH = 16


@pytest.mark.parametrize("depth", [4, 5, 1])
def test_fifo(depth):
    build_and_check(
        f"fifo_d{depth}",
        "kun_fifo",
        SOURCES,
        "tb_fifo",
        parameters={"WIDTH": WIDTH, "DEPTH": depth},
        extra_env={"FIFO_DEPTH": str(depth), "FIFO_WIDTH": str(WIDTH)},
    )
