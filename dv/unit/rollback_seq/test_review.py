# =============================================================================
# test_review.py
# Build and run the sequencer review tests
# =============================================================================

from pathlib import Path

import pytest
from cocotb_tools.runner import get_results, get_runner

REPO = Path(__file__).resolve().parents[3]
BUILD = REPO / "build" / "rollback_seq_review"
SEED = 9191


def file_list(name):
    lines = (REPO / name).read_text().splitlines()
    return [REPO / line.strip() for line in lines
            if line.strip() and not line.strip().startswith(("//", "#", "+"))]


def unit_sources():
    return file_list("rtl/lib/kun_lib.f") + file_list("rtl/rollback_seq/kun_rollback_seq.f")


def build(build_dir):
    runner = get_runner("verilator")
    runner.build(
        sources=unit_sources(),
        includes=[REPO / "rtl/lib"],
        hdl_toplevel="kun_rollback_seq",
        build_args=["--assert", "-Wno-fatal"],
        build_dir=build_dir,
        timescale=("1ns", "1ps"),
    )
    return runner


def run(module):
    # Each module builds in its own folder, so the two can run in parallel
    build_dir = BUILD / module
    results = build(build_dir).test(
        test_module=[module],
        hdl_toplevel="kun_rollback_seq",
        test_dir=Path(__file__).parent,
        build_dir=build_dir,
        seed=SEED,
        results_xml=str(build_dir / "results.xml"),
    )
    return get_results(Path(results))


def test_rollback_seq_review():
    tests, failed = run("tb_review")
    assert tests > 0
    assert failed == 0, f"{failed} of {tests} rollback_seq review tests failed"


# In these cases one of the sequencer's own assertions would fire, and
# Verilator stops the simulation there, so each case runs alone.
@pytest.mark.parametrize("module", ["tb_review_switch", "tb_review_exit", "tb_review_entry",
                                    "tb_review_retry"])
def test_rollback_seq_review_assertion(module):
    tests, failed = run(module)
    assert tests > 0
    assert failed == 0, f"{failed} of {tests} {module} tests failed"
