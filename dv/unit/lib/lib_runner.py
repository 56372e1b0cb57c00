# =============================================================================
# lib_runner.py
# Verilator build and run helper for library tests
# =============================================================================

from pathlib import Path

from cocotb_tools.runner import VerilatorControlFile, get_results, get_runner

REPO = Path(__file__).resolve().parents[3]
BUILD = REPO / "build" / "lib"

PKG = "rtl/pkg/kun_pkg.sv"
ECC_PKG = "rtl/lib/kun_ecc_pkg.sv"
MACRO_MODELS = [
    "rtl/lib/macros/fakeram7_128x64.sv",
    "rtl/lib/macros/fakeram7_256x32.sv",
]

SEED = 20261


def build(name, toplevel, sources, parameters=None, defines=None):
    """Build one configuration into build/lib/<name>."""
    runner = get_runner("verilator")
    # The runner takes the language of the last source, so control files go first
    controls = [VerilatorControlFile(REPO / source) for source in sources
                if source.endswith(".vlt")]
    runner.build(
        sources=[*controls, *(REPO / source for source in sources if not source.endswith(".vlt"))],
        includes=[REPO / "rtl" / "lib"],
        hdl_toplevel=toplevel,
        parameters=parameters or {},
        defines=defines or {},
        build_args=[
            "--assert",
            "--x-assign",
            "unique",
            "--x-initial",
            "unique",
        ],
        build_dir=BUILD / name,
        timescale=("1ns", "1ps"),
    )
    return runner


def run(
    runner,
    name,
    toplevel,
    test_module,
    testcase=None,
    plusargs=(),
    log_name=None,
    extra_env=None,
    expect_errors=False,
):
    """Run cocotb tests on a built configuration and return the results.

    With expect_errors set, a simulator exit status raised only by $error
    reports is accepted, and the caller must check the log for them.
    """
    build_dir = BUILD / name
    log_file = build_dir / (log_name or "sim.log")
    results_xml = build_dir / f"{log_file.stem}.xml"
    results_xml.unlink(missing_ok=True)
    try:
        runner.test(
            test_module=test_module,
            hdl_toplevel=toplevel,
            testcase=testcase,
            seed=SEED,
            build_dir=build_dir,
            test_dir=build_dir,
            plusargs=["+verilator+rand+reset+2", f"+verilator+seed+{SEED}", *plusargs],
            results_xml=str(results_xml),
            log_file=log_file,
            extra_env=extra_env or {},
        )
    except RuntimeError:
        if not expect_errors:
            raise
    # A missing results file means the simulation did not finish
    return get_results(results_xml), log_file


def build_and_check(
    name, toplevel, sources, test_module, parameters=None, defines=None, extra_env=None
):
    """Build, run every test in test_module and fail on any failure."""
    runner = build(name, toplevel, sources, parameters, defines)
    (tests, failed), log_file = run(runner, name, toplevel, test_module, extra_env=extra_env)
    assert tests > 0, f"no cocotb tests ran, see {log_file}"
    assert failed == 0, f"{failed} of {tests} cocotb tests failed, see {log_file}"
