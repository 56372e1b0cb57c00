# =============================================================================
# test_policy.py
# Build and run the policy unit tests
# =============================================================================

from pathlib import Path

from cocotb_tools.runner import get_results, get_runner

REPO = Path(__file__).resolve().parents[3]
BUILD = REPO / "build" / "policy"
SEED = 4242


def file_list(path):
    return [REPO / line.strip() for line in (REPO / path).read_text().splitlines()
            if line.strip().endswith(".sv")]


def test_policy():
    runner = get_runner("verilator")
    runner.build(
        sources=file_list("rtl/lib/kun_lib.f") + file_list("rtl/policy/kun_policy.f"),
        includes=[REPO / "rtl/lib"],
        hdl_toplevel="kun_policy",
        build_args=["--assert", "-Wno-fatal"],
        build_dir=BUILD,
        timescale=("1ns", "1ps"),
    )
    results = runner.test(
        test_module="tb_policy",
        hdl_toplevel="kun_policy",
        test_dir=Path(__file__).parent,
        build_dir=BUILD,
        seed=SEED,
        extra_env={"PYTHONPATH": str(REPO / "dv")},
        results_xml=str(BUILD / "results.xml"),
    )
    tests, failed = get_results(Path(results))
    assert tests > 0
    assert failed == 0, f"{failed} of {tests} policy tests failed"
