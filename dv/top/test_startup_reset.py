# =============================================================================
# test_startup_reset.py
# Start-up and reset tests on the top level
# =============================================================================

import pytest

from top_build import Job

JOBS = [
    Job("cocotb_startup", "StartHaltedUntilStart", seed=1),
    Job("cocotb_startup", "StartIgnoredTwice", seed=2),
    Job("cocotb_reset", "ResetMidTraffic", seed=3),
    Job("cocotb_reset", "ResetMidTraffic", seed=4),
    Job("cocotb_reset", "ResetDuringApbAccess", seed=5),
]


@pytest.mark.parametrize("job", [pytest.param(job, marks=pytest.mark.sim(job),
                                              id=f"{job.testcase}-s{job.seed}")
                                 for job in JOBS])
def test_startup_reset(sim, job):
    sim(job)
