# =============================================================================
# test_kun_control.py
# Builds and runs the control unit tests
# =============================================================================

import os
import shutil
import subprocess
import sys
from pathlib import Path

import pytest
from cocotb_tools.runner import get_results, get_runner

HERE = Path(__file__).resolve().parent
REPO = HERE.parents[2]
BUILD = REPO / "build" / "control"
HEADER_DIR = REPO / "sw" / "include"
SEED = 20260

sys.path.insert(0, str(HERE))

import kun_regmap as rm  # noqa: E402
from kun_header import Header, register_offset  # noqa: E402


def file_list(path):
    entries = []
    for line in path.read_text().splitlines():
        line = line.split("//")[0].strip()
        if line and not line.startswith("+"):
            entries.append(REPO / line)
    return entries


def sources():
    return [REPO / "rtl" / "pkg" / "kun_pkg.sv"] + file_list(REPO / "rtl/control/kun_control.f")


# -----------------------------------------------------------------------------
# Header
# -----------------------------------------------------------------------------


def test_header_matches_map():
    header = Header(HEADER_DIR / "kun_dcls_regs.h")
    for reg in rm.REGS:
        assert register_offset(header, reg) == reg.offset, reg.name
        assert header.value(f"KUN_{reg.header_key}_RESET") == reg.reset, reg.name
        assert header.value(f"KUN_{reg.header_key}_MASK") == reg.mask, reg.name
    assert header.value("KUN_MODE_ROLLBACK") == rm.MODE_ROLLBACK
    assert header.value("KUN_ERR_BUS_WRITE") == rm.ERR_BUS_WRITE
    assert header.value("KUN_PWR_ACTIVE") == rm.PWR_ACTIVE
    assert header.value("KUN_STORE_THRESH_MAX") == rm.STORE_THRESH_MAX
    assert header.value("KUN_STATUS_BUS_ERR_MASK") == rm.STATUS_BUS_ERR
    assert header.value("KUN_CTRL_BUSERR_CLR_MASK") == rm.CTRL_BUSERR_CLR


def test_header_compiles():
    gcc = shutil.which("gcc")
    assert gcc, "gcc not found"
    BUILD.mkdir(parents=True, exist_ok=True)
    program = BUILD / "header_check"
    subprocess.run([gcc, "-std=c99", "-Wall", "-Wextra", "-Werror", "-pedantic",
                    f"-I{HEADER_DIR}", str(HERE / "header_check.c"), "-o", str(program)],
                   check=True)
    output = subprocess.run([str(program)], check=True, capture_output=True, text=True).stdout
    printed = dict(line.split() for line in output.splitlines())
    for name, value in printed.items():
        if name in rm.BY_NAME:
            assert int(value) == rm.BY_NAME[name].offset, name
    assert int(printed["BANK_STATE_SLOT_MASK7"]) == 0xC000
    assert len(printed) == 4 * rm.NUM_DEV_RANGES + rm.NUM_STALL + rm.NUM_SLOTS + 4


# -----------------------------------------------------------------------------
# Simulation
# -----------------------------------------------------------------------------


def test_kun_control_sim():
    assert shutil.which("verilator"), "verilator not found"
    runner = get_runner("verilator")
    sim_dir = BUILD / "sim"
    runner.build(
        sources=sources(),
        includes=[REPO / "rtl" / "lib"],
        hdl_toplevel="kun_control",
        build_args=["--assert", "-Wno-fatal", "-Wno-UNUSEDPARAM"],
        build_dir=sim_dir,
        timescale=("1ns", "1ps"),
        always=True,
    )
    results = runner.test(
        hdl_toplevel="kun_control",
        test_module="kun_control_tb",
        test_dir=sim_dir,
        build_dir=sim_dir,
        results_xml=str(sim_dir / "results.xml"),
        seed=SEED,
        extra_env={"PYTHONPATH": os.pathsep.join([str(HERE), os.environ.get("PYTHONPATH", "")])},
    )
    total, failed = get_results(results)
    assert total > 0, "no test ran"
    assert failed == 0, f"{failed} of {total} tests failed"


if __name__ == "__main__":
    sys.exit(pytest.main([__file__, "-v"]))
