# =============================================================================
# test_read_stop.py
# Build and run the sequencer read-stop tests
# =============================================================================

from pathlib import Path

from cocotb_tools.runner import get_results, get_runner

REPO = Path(__file__).resolve().parents[3]
BUILD = REPO / "build" / "rollback_seq_read_stop"
SEED = 9191


def file_list(name):
    lines = (REPO / name).read_text().splitlines()
    return [REPO / line.strip() for line in lines
            if line.strip() and not line.strip().startswith(("//", "#", "+"))]


def unit_sources():
    return file_list("rtl/lib/kun_lib.f") + file_list("rtl/rollback_seq/kun_rollback_seq.f")


def test_rollback_seq_read_stop():
    runner = get_runner("verilator")
    runner.build(
        sources=unit_sources(),
        includes=[REPO / "rtl/lib"],
        hdl_toplevel="kun_rollback_seq",
        build_args=["--assert", "-Wno-fatal"],
        build_dir=BUILD,
        timescale=("1ns", "1ps"),
    )
    results = runner.test(
        test_module=["tb_read_stop"],
        hdl_toplevel="kun_rollback_seq",
        test_dir=Path(__file__).parent,
        build_dir=BUILD,
        seed=SEED,
        results_xml=str(BUILD / "results.xml"),
    )
    tests, failed = get_results(Path(results))
    assert tests > 0
    assert failed == 0, f"{failed} of {tests} rollback_seq read-stop tests failed"
