# =============================================================================
# test_reset_pulse.py
# Short reset pulse on the top level
# =============================================================================

import pytest

from top_build import Job

JOBS = [
    Job("cocotb_reset_pulse", "ResetPulseMidTraffic", seed=6),
    Job("cocotb_reset_pulse", "ResetPulseMidTraffic", seed=7),
]


@pytest.mark.parametrize("job", [pytest.param(job, marks=pytest.mark.sim(job),
                                              id=f"{job.testcase}-s{job.seed}")
                                 for job in JOBS])
def test_reset_pulse(sim, job):
    sim(job)
