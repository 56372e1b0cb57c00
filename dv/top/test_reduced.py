# =============================================================================
# test_reduced.py
# Programs on the reduced-size build against Spike
# =============================================================================

import pytest

from top_build import Job

# A store-heavy program in each lockstep mode. The mode 2 run rolls back once
# on a store data mismatch. The smaller store buffer stalls store_loop to
# about 28,000 cycles, hence the cost.
JOBS = [
    Job("cocotb_reduced", "ReducedStoreRun", seed=500, cost=18, config="reduced",
        env={"KUN_SKEW": 2, "KUN_PROG": "store_loop"}),
    Job("cocotb_reduced", "ReducedRollback", seed=501, cost=2, config="reduced",
        env={"KUN_SKEW": 3, "KUN_CASE": "store_data"}),
]


def job_id(job):
    return f"{job.testcase}-skew{job.env['KUN_SKEW']}-s{job.seed}"


@pytest.mark.parametrize("job", [pytest.param(job, marks=pytest.mark.sim(job), id=job_id(job))
                                 for job in JOBS])
def test_reduced(sim, job):
    sim(job)
