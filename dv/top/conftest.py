# =============================================================================
# conftest.py
# One top-level build and parallel simulation runs
# =============================================================================

import sys
import threading
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

import pytest

HERE = Path(__file__).resolve().parent
REPO = HERE.parents[1]
for path in (str(REPO), str(HERE)):
    if path not in sys.path:
        sys.path.insert(0, path)

import top_build  # noqa: E402


FULL_ONLY_FILE = top_build.BUILD_DIR / "full_only.txt"


def pytest_configure(config):
    config.addinivalue_line("markers", "sim(job): cocotb job run on the top level")
    config.addinivalue_line("markers", "merge_last: runs after every other test")
    config.addinivalue_line("markers", "full(reason): runs in make test-top only, not in the "
                                       "per-landing set (make test-top-landing)")
    config.full_only = []


def pytest_collection_modifyitems(items):
    """The cover merge waits for every run, so it is placed last."""
    items.sort(key=lambda item: item.get_closest_marker("merge_last") is not None)


def pytest_deselected(items):
    """Keeps the tests that the per-landing selection leaves to make test-top."""
    for item in items:
        if "full" not in (item.config.option.markexpr or ""):
            continue
        marker = item.get_closest_marker("full")
        if marker is not None:
            item.config.full_only.append((item.nodeid, marker.args[0] if marker.args else ""))


def pytest_terminal_summary(terminalreporter, config):
    """Lists every test left to make test-top, by reason, and writes them to
    build/top/full_only.txt, so that none is dropped unseen."""
    if not config.full_only:
        FULL_ONLY_FILE.unlink(missing_ok=True)
        return
    reasons = {}
    for nodeid, reason in config.full_only:
        reasons.setdefault(reason, []).append(nodeid)
    lines = [f"{len(config.full_only)} tests run in make test-top only:"]
    for reason, nodeids in reasons.items():
        lines.append(f"  {len(nodeids):3d}  {reason}")
    terminalreporter.write_line("\n".join(lines))
    top_build.BUILD_DIR.mkdir(parents=True, exist_ok=True)
    FULL_ONLY_FILE.write_text("".join(f"{nodeid}\t{reason}\n"
                                      for nodeid, reason in config.full_only))


class SimPool:
    """Builds the top level once per configuration that the selected jobs
    use, the builds side by side, and runs every selected job in parallel
    as soon as the build of its configuration is ready."""

    def __init__(self, jobs):
        self.jobs = jobs
        self.futures = {}
        self.lock = threading.Lock()
        self.build_times = {}
        top_build.BUILD_DIR.mkdir(parents=True, exist_ok=True)
        configs = sorted({job.config for job in jobs} or {"default"},
                         key=lambda config: config != "default")
        self.builder = ThreadPoolExecutor(max_workers=len(configs))
        self.builds = {config: self.builder.submit(self.build, config, len(configs))
                       for config in configs}
        self.executor = ThreadPoolExecutor(max_workers=top_build.workers())

        # Longest runs start first so that they do not set the end time
        for job in sorted(jobs, key=lambda job: -job.cost):
            self.submit(job)

    def build(self, config, builds):
        start = time.monotonic()
        cpu = top_build.build(log_file=top_build.build_log(config), config=config,
                              builds=builds)
        self.build_times[config] = (time.monotonic() - start, cpu)

    def start(self, job):
        """Runs a job once its build is ready. A failed build leaves the
        job unrun, and result() reports the build."""
        if self.builds[job.config].exception() is not None:
            return None
        return top_build.run(job)

    def submit(self, job):
        with self.lock:
            if job.name not in self.futures:
                self.futures[job.name] = self.executor.submit(self.start, job)
            return self.futures[job.name]

    def result(self, job):
        error = self.builds[job.config].exception()
        if error is not None:
            pytest.fail(f"top-level build ({job.config}) failed: {error}\n"
                        f"{top_build.tail(top_build.build_log(job.config))}", pytrace=False)
        return self.submit(job).result()

    def close(self):
        self.executor.shutdown(wait=True, cancel_futures=True)
        self.builder.shutdown(wait=True, cancel_futures=True)
        self.write_timing()

    def write_timing(self):
        """Simulated cycles, wall and CPU time of every finished job, longest first."""
        results = [future.result() for future in self.futures.values()
                   if future.done() and not future.cancelled() and future.exception() is None
                   and future.result() is not None]
        if not results:
            return
        results.sort(key=lambda result: -result.cpu)
        rows = [("Job", "Cost", "Cycles", "Wall (s)", "CPU (s)", "Passed")]
        rows += [(result.job.name, result.job.cost,
                  round(result.sim_ns / top_build.CLOCK_PERIOD_NS), f"{result.wall:.1f}",
                  f"{result.cpu:.1f}", "yes" if result.passed else "no")
                 for result in results]
        widths = [max(len(str(row[column])) for row in rows) for column in range(len(rows[0]))]
        lines = ["  ".join(str(value).ljust(width) for value, width in zip(row, widths))
                 for row in rows]
        lines.append(f"{len(results)} jobs, {sum(r.cpu for r in results):.0f} s of CPU, "
                     f"{sum(r.wall for r in results):.0f} s of wall time summed over the jobs")
        for config, (wall, cpu) in self.build_times.items():
            lines.append(f"top-level build ({config}) {wall:.0f} s of wall time, "
                         f"{cpu:.0f} s of CPU")
        (top_build.BUILD_DIR / "timing.txt").write_text("\n".join(lines) + "\n")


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
