# =============================================================================
# test_ingress.py
# Build and run the ingress unit tests
# =============================================================================

from pathlib import Path

from cocotb_tools.runner import get_results, get_runner

REPO = Path(__file__).resolve().parents[3]
BUILD = REPO / "build" / "ingress"
SEED = 5150
UNIT_SOURCES = [
    "rtl/bus/kun_bus_dev_match.sv",
    "rtl/pkg/kun_ingress_pkg.sv",
    "rtl/ingress/kun_skew_line.sv",
    "rtl/ingress/kun_ingress_format.sv",
    "rtl/ingress/kun_ingress.sv",
]


def library_sources():
    lines = (REPO / "rtl/lib/kun_lib.f").read_text().splitlines()
    return [REPO / line.strip() for line in lines
            if line.strip() and not line.strip().startswith(("//", "#", "+"))]


def test_ingress():
    runner = get_runner("verilator")
    runner.build(
        sources=library_sources() + [REPO / name for name in UNIT_SOURCES],
        includes=[REPO / "rtl/lib"],
        hdl_toplevel="kun_ingress",
        build_args=["--assert", "-Wno-fatal"],
        build_dir=BUILD,
        timescale=("1ns", "1ps"),
    )
    results = runner.test(
        test_module=["tb_ingress", "tb_ingress_rollback", "tb_ingress_release"],
        hdl_toplevel="kun_ingress",
        test_dir=Path(__file__).parent,
        build_dir=BUILD,
        seed=SEED,
        results_xml=str(BUILD / "results.xml"),
    )
    tests, failed = get_results(Path(results))
    assert tests > 0
    assert failed == 0, f"{failed} of {tests} ingress tests failed"
