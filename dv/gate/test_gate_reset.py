# =============================================================================
# test_gate_reset.py
# Netlist reset from X in Icarus
# =============================================================================

import gate_build
from top_build import Job, _read_results


def test_control_known_after_reset():
    runner, directory = gate_build.build_icarus()
    job = Job("cocotb_gate_reset", "control_known_after_reset")
    run = directory / "run"
    run.mkdir(exist_ok=True)
    results = run / "results.xml"
    results.unlink(missing_ok=True)
    try:
        runner.test(test_module=job.module, hdl_toplevel=gate_build.TOP, testcase=job.testcase,
                    build_dir=directory, test_dir=run, results_xml=str(results),
                    timescale=("1ns", "1ps"), log_file=run / "sim.log")
    except (Exception, SystemExit):
        pass
    result = _read_results(job, results, run / "sim.log")
    assert result.passed, f"{result.message} (log {result.log})"
