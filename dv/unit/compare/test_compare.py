# =============================================================================
# test_compare.py
# Build and run the compare unit tests
# =============================================================================

from pathlib import Path

from cocotb_tools.runner import get_results, get_runner

REPO = Path(__file__).resolve().parents[3]
BUILD = REPO / "build" / "compare"
SEED = 4242


def test_compare():
    runner = get_runner("verilator")
    sources = [REPO / line.strip() for line in (REPO / "rtl/lib/kun_lib.f").read_text().splitlines()
               if line.strip().endswith(".sv")]
    runner.build(
        sources=sources + [REPO / "rtl/pkg/kun_compare_pkg.sv",
                           REPO / "rtl/compare/kun_compare.sv"],
        includes=[REPO / "rtl/lib"],
        hdl_toplevel="kun_compare",
        build_args=["--assert", "-Wno-fatal"],
        build_dir=BUILD,
        timescale=("1ns", "1ps"),
    )
    results = runner.test(
        test_module="tb_compare",
        hdl_toplevel="kun_compare",
        test_dir=Path(__file__).parent,
        build_dir=BUILD,
        seed=SEED,
        results_xml=str(BUILD / "results.xml"),
    )
    tests, failed = get_results(Path(results))
    assert tests > 0
    assert failed == 0, f"{failed} of {tests} compare tests failed"
