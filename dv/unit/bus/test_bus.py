# =============================================================================
# test_bus.py
# Builds the bus unit under Verilator and runs its tests
# =============================================================================

from pathlib import Path

from cocotb_tools.runner import get_runner

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[2]
BUILD = ROOT / "build" / "bus"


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


def test_bus():
    runner = get_runner("verilator")
    runner.build(
        sources=sources(),
        includes=[ROOT / "rtl" / "lib"],
        hdl_toplevel="kun_bus_tb",
        build_dir=BUILD,
        build_args=["--assert", "-Wno-fatal", "-Wno-UNUSEDPARAM", "-Wno-UNUSEDSIGNAL",
                    "-O2"],
        always=True,
    )
    runner.test(
        hdl_toplevel="kun_bus_tb",
        test_module="bus_tests",
        test_dir=HERE,
        build_dir=BUILD,
        seed=1,
        results_xml=str(BUILD / "results.xml"),
        extra_env={"PYTHONPATH": str(HERE)},
    )


if __name__ == "__main__":
    test_bus()
