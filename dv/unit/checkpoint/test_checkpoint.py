# =============================================================================
# test_checkpoint.py
# Build and run the checkpoint unit tests
# =============================================================================

from pathlib import Path

import pytest
from cocotb_tools.runner import get_results, get_runner

REPO = Path(__file__).resolve().parents[3]
BUILD = REPO / "build" / "checkpoint" / "unit"
SEED = 6161


def file_list(path):
    """Source files of a file list, paths relative to the repository."""
    files = []
    for line in (REPO / path).read_text().splitlines():
        line = line.strip()
        if line.startswith("-f "):
            files += file_list(line[3:].strip())
        elif line.endswith(".sv"):
            files.append(REPO / line)
    return files


@pytest.mark.parametrize("macro", [False, True], ids=["behavioral", "macro"])
def test_checkpoint(macro):
    """The macro build runs the undo RAMs on the macro models."""
    build = BUILD.with_name("unit_macro") if macro else BUILD
    sources = file_list("rtl/lib/kun_lib.f") + file_list("rtl/checkpoint/kun_checkpoint.f")
    if macro:
        sources += file_list("rtl/lib/kun_macro_models.f")
    runner = get_runner("verilator")
    runner.build(
        sources=sources,
        includes=[REPO / "rtl/lib"],
        hdl_toplevel="kun_checkpoint",
        defines={"KUN_SRAM_MACRO": 1} if macro else {},
        build_args=["--assert", "-Wno-fatal"],
        build_dir=build,
        timescale=("1ns", "1ps"),
    )
    results = runner.test(
        test_module="tb_checkpoint",
        hdl_toplevel="kun_checkpoint",
        test_dir=Path(__file__).parent,
        build_dir=build,
        seed=SEED,
        extra_env={"CKPT_MACRO": "1" if macro else "0"},
        results_xml=str(build / "results.xml"),
    )
    tests, failed = get_results(Path(results))
    assert tests > 0
    assert failed == 0, f"{failed} of {tests} checkpoint tests failed"


def test_undo_pair():
    runner = get_runner("verilator")
    build = REPO / "build" / "checkpoint" / "pair"
    runner.build(
        sources=file_list("rtl/lib/kun_lib.f") + file_list("rtl/shadow/kun_shadow.f") +
        file_list("rtl/checkpoint/kun_checkpoint.f") +
        [Path(__file__).parent / "kun_undo_pair_tb.sv"],
        includes=[REPO / "rtl/lib"],
        hdl_toplevel="kun_undo_pair_tb",
        build_args=["--assert", "-Wno-fatal"],
        build_dir=build,
        timescale=("1ns", "1ps"),
    )
    results = runner.test(
        test_module="tb_undo_pair",
        hdl_toplevel="kun_undo_pair_tb",
        test_dir=Path(__file__).parent,
        build_dir=build,
        seed=SEED,
        results_xml=str(build / "results.xml"),
    )
    tests, failed = get_results(Path(results))
    assert tests > 0
    assert failed == 0, f"{failed} of {tests} shadow and checkpoint tests failed"
