# =============================================================================
# test_signature.py
# Build and run the signature unit tests
# =============================================================================

from pathlib import Path

from cocotb_tools.runner import get_results, get_runner

REPO = Path(__file__).resolve().parents[3]
BUILD = REPO / "build" / "signature"
SEED = 777


def test_signature():
    runner = get_runner("verilator")
    lib = [REPO / line.strip() for line in (REPO / "rtl/lib/kun_lib.f").read_text().splitlines()
           if line.strip().endswith(".sv")]
    runner.build(
        sources=lib + [REPO / "rtl/pkg/kun_signature_pkg.sv", REPO / "rtl/signature/kun_sig_engine.sv",
                       REPO / "rtl/signature/kun_signature.sv"],
        includes=[REPO / "rtl/lib"],
        hdl_toplevel="kun_signature",
        build_args=["--assert", "-Wno-fatal"],
        build_dir=BUILD,
        timescale=("1ns", "1ps"),
    )
    results = runner.test(
        test_module="tb_signature",
        hdl_toplevel="kun_signature",
        test_dir=Path(__file__).parent,
        build_dir=BUILD,
        seed=SEED,
        extra_env={"PYTHONPATH": str(REPO / "dv")},
        results_xml=str(BUILD / "results.xml"),
    )
    tests, failed = get_results(Path(results))
    assert tests > 0
    assert failed == 0, f"{failed} of {tests} signature tests failed"
