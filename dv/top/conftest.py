# =============================================================================
# conftest.py
# One top-level build and parallel simulation runs
# =============================================================================

import sys
import threading
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

import pytest

HERE = Path(__file__).resolve().parent
REPO = HERE.parents[1]
for path in (str(REPO), str(HERE)):
    if path not in sys.path:
        sys.path.insert(0, path)

import top_build  # noqa: E402


def pytest_configure(config):
    config.addinivalue_line("markers", "sim(job): cocotb job run on the top level")
    config.addinivalue_line("markers", "merge_last: runs after every other test")


def pytest_collection_modifyitems(items):
    """The cover merge waits for every run, so it is placed last."""
    items.sort(key=lambda item: item.get_closest_marker("merge_last") is not None)


class SimPool:
    """Builds the top level once per configuration that the selected jobs
    use, then runs every selected job in parallel."""

    def __init__(self, jobs):
        self.jobs = jobs
        self.futures = {}
        self.lock = threading.Lock()
        self.build_errors = {}
        self.executor = ThreadPoolExecutor(max_workers=top_build.workers())
        top_build.BUILD_DIR.mkdir(parents=True, exist_ok=True)
        configs = sorted({job.config for job in jobs} or {"default"},
                         key=lambda config: config != "default")
        for config in configs:
            suffix = "" if config == "default" else f"_{config}"
            log = top_build.BUILD_DIR / f"build{suffix}.log"
            try:
                top_build.build(log_file=log, config=config)
            except Exception as error:
                self.build_errors[config] = (f"top-level build ({config}) failed: {error}\n"
                                             f"{top_build.tail(log)}")
        # Longest runs start first so that they do not set the end time
        for job in sorted(jobs, key=lambda job: -job.cost):
            if job.config not in self.build_errors:
                self.submit(job)

    def submit(self, job):
        with self.lock:
            if job.name not in self.futures:
                self.futures[job.name] = self.executor.submit(top_build.run, job)
            return self.futures[job.name]

    def result(self, job):
        if job.config in self.build_errors:
            pytest.fail(self.build_errors[job.config], pytrace=False)
        return self.submit(job).result()

    def close(self):
        self.executor.shutdown(wait=True, cancel_futures=True)


@pytest.fixture(scope="session")
def sim_pool(request):
    jobs = []
    for item in request.session.items:
        marker = item.get_closest_marker("sim")
        if marker is not None:
            jobs.append(marker.args[0])
    pool = SimPool(jobs)
    yield pool
    pool.close()


@pytest.fixture
def sim(sim_pool):
    def check(job):
        result = sim_pool.result(job)
        if not result.passed:
            pytest.fail(f"{job.name}: {result.message}\nlog {result.log}\n"
                        f"{top_build.tail(result.log)}", pytrace=False)
    return check
