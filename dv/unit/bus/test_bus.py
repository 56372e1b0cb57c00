# =============================================================================
# test_bus.py
# Builds the bus unit under Verilator and runs its tests
# =============================================================================

from pathlib import Path

import pytest
from cocotb_tools.runner import get_runner

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[2]
BUILD = ROOT / "build" / "bus"

# The shipped size and one that is not a power of two
OUTSTANDING = [16, 12]


def sources():
    files = [ROOT / "rtl" / "pkg" / "kun_pkg.sv",
             ROOT / "rtl" / "lib" / "kun_fifo.sv",
             ROOT / "rtl" / "lib" / "kun_axi_slice.sv"]
    for line in (ROOT / "rtl" / "bus" / "kun_bus.f").read_text().splitlines():
        line = line.strip()
        if line and not line.startswith("//") and not line.startswith("+"):
            files.append(ROOT / line)
    files.append(HERE / "kun_bus_tb.sv")
    return files


def build_dir(outstanding):
    return BUILD if outstanding == 16 else BUILD.with_name(f"bus_out{outstanding}")


@pytest.mark.parametrize("outstanding", OUTSTANDING, ids=[f"out{n}" for n in OUTSTANDING])
def test_bus(outstanding):
    build = build_dir(outstanding)
    runner = get_runner("verilator")
    runner.build(
        sources=sources(),
        includes=[ROOT / "rtl" / "lib"],
        hdl_toplevel="kun_bus_tb",
        parameters={"AXI_OUTSTANDING": outstanding},
        build_dir=build,
        build_args=["--assert", "-Wno-fatal", "-Wno-UNUSEDPARAM", "-Wno-UNUSEDSIGNAL",
                    "-O2"],
        always=True,
    )
    runner.test(
        hdl_toplevel="kun_bus_tb",
        test_module="bus_tests",
        test_dir=HERE,
        build_dir=build,
        seed=1,
        results_xml=str(build / "results.xml"),
        extra_env={"PYTHONPATH": str(HERE), "AXI_OUTSTANDING": str(outstanding)},
    )


if __name__ == "__main__":
    for size in OUTSTANDING:
        test_bus(size)
