# =============================================================================
# test_core_model.py
# Runs the core model cocotb tests on Verilator
# =============================================================================

import os
from pathlib import Path

import pytest
from cocotb_tools.runner import get_results, get_runner

HERE = Path(__file__).resolve().parent
REPO = HERE.parents[2]
BUILD = REPO / "build" / "v1" / "core_model"

# Each pytest-xdist worker builds the harness into a folder of its own, so no
# worker relinks a binary that another one is running
HARNESS = BUILD / os.environ.get("PYTEST_XDIST_WORKER", "main")

TESTS = [
    "programs_complete",
    "skewed_models_match",
    "rollback_replays",
    "rollback_across_traps",
    "drain_halt_presents_stores",
    "halt_presents_nothing",
    "retired_stores_bounded",
    "wrong_restore_value_reported",
    "wrong_counters_reported",
    "malformed_restore_reported",
    "late_response_reported",
    "wrong_load_value_reported",
    "unexpected_fetch_error_reported",
]


@pytest.fixture(scope="module")
def harness():
    runner = get_runner("verilator")
    runner.build(
        sources=[REPO / "rtl" / "pkg" / "kun_pkg.sv", HERE / "kun_core_harness.sv"],
        hdl_toplevel="kun_core_harness",
        build_dir=HARNESS,
        build_args=["-Wno-fatal"],
    )
    return runner


@pytest.mark.parametrize("testcase", TESTS)
def test_core_model(harness, testcase):
    env = {
        "PYTHONPATH": os.pathsep.join([str(HERE), str(REPO / "dv"), os.environ.get("PYTHONPATH", "")]),
    }
    results = harness.test(
        test_module="core_model_tests",
        hdl_toplevel="kun_core_harness",
        testcase=testcase,
        seed=1,
        build_dir=HARNESS,
        test_dir=BUILD / testcase,
        results_xml=str(BUILD / testcase / "results.xml"),
        extra_env=env,
    )
    total, failed = get_results(results)
    assert total == 1 and failed == 0, f"{testcase}: {failed} of {total} failed"
