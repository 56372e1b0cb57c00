# =============================================================================
# test_shadow.py
# Build and run the shadow unit tests
# =============================================================================

import sys
from pathlib import Path

from cocotb_tools.runner import get_results, get_runner

REPO = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(REPO / "dv"))

from tb.register_names import misnamed_registers  # noqa: E402
BUILD = REPO / "build" / "shadow"
SEED = 5151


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


def test_shadow():
    runner = get_runner("verilator")
    runner.build(
        sources=file_list("rtl/lib/kun_lib.f") + file_list("rtl/shadow/kun_shadow.f"),
        includes=[REPO / "rtl/lib"],
        hdl_toplevel="kun_shadow",
        build_args=["--assert", "-Wno-fatal"],
        build_dir=BUILD,
        timescale=("1ns", "1ps"),
    )
    results = runner.test(
        test_module="tb_shadow",
        hdl_toplevel="kun_shadow",
        test_dir=Path(__file__).parent,
        build_dir=BUILD,
        seed=SEED,
        results_xml=str(BUILD / "results.xml"),
    )
    tests, failed = get_results(Path(results))
    assert tests > 0
    assert failed == 0, f"{failed} of {tests} shadow tests failed"


def test_register_names():
    """Every register of the unit is named with _q, ports included."""
    assert misnamed_registers(sorted((REPO / "rtl" / "shadow").glob("*.sv"))) == []
