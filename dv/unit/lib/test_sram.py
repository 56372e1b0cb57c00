# =============================================================================
# test_sram.py
# Runs the RAM wrapper tests on Verilator, behavioral and macro paths
# =============================================================================

import re

import pytest

from lib_runner import MACRO_MODELS, PKG, build, run

WORDS = 96
WIDTH = 72
WAKE_RET = 4
WAKE_OFF = 8

NORMAL_TESTS = [
    "wake_latency",
    "write_read_random",
    "retention_keeps_data",
    "off_loses_data",
    "reset_mid_traffic",
]

ASSERTION_FAILED = re.compile(r"Assertion failed in ([\w.]+)")


@pytest.mark.parametrize("macro", [False, True], ids=["behavioral", "macro"])
def test_sram(macro):
    name = "sram_macro" if macro else "sram"
    sources = [PKG, "rtl/lib/kun_sram.sv"] + (MACRO_MODELS if macro else [])
    runner = build(
        name,
        "kun_sram",
        sources,
        parameters={"WORDS": WORDS, "WIDTH": WIDTH, "WAKE_RET": WAKE_RET, "WAKE_OFF": WAKE_OFF},
        defines={"KUN_SRAM_MACRO": 1} if macro else {},
    )
    env = {
        "SRAM_WORDS": str(WORDS),
        "SRAM_WIDTH": str(WIDTH),
        "SRAM_WAKE_RET": str(WAKE_RET),
        "SRAM_WAKE_OFF": str(WAKE_OFF),
        "SRAM_MACRO": "1" if macro else "0",
    }

    (tests, failed), log_file = run(
        runner, name, "kun_sram", "tb_sram", testcase=NORMAL_TESTS, extra_env=env
    )
    assert tests == len(NORMAL_TESTS) and failed == 0, f"see {log_file}"

    # The access check must fire, and no other assertion may
    (tests, failed), log_file = run(
        runner,
        name,
        "kun_sram",
        "tb_sram",
        testcase="access_while_inactive",
        plusargs=["+verilator+error+limit+1000"],
        log_name="access.log",
        extra_env=env,
        expect_errors=True,
    )
    assert tests == 1 and failed == 0, f"see {log_file}"
    fired = set(ASSERTION_FAILED.findall(log_file.read_text()))
    assert fired == {"kun_sram.access_while_active"}, f"assertions fired: {fired}"
