# =============================================================================
# test_registers.py
# Register tests on the top level
# =============================================================================

import pytest

from top_build import Job

TESTS = ["RegResetValues", "RegReadWrite", "RegUnmapped", "RegIllegalValues", "RegByteStrobes",
         "RegModeBusy"]
JOBS = [Job("cocotb_registers", name, seed=1) for name in TESTS]


@pytest.mark.parametrize("job", [pytest.param(job, marks=pytest.mark.sim(job), id=job.testcase)
                                 for job in JOBS])
def test_registers(sim, job):
    sim(job)
