# =============================================================================
# top_build.py
# Verilator build and simulation runs of the top level
# =============================================================================

import json
import os
import shlex
import subprocess
import time
import xml.etree.ElementTree as ElementTree
from concurrent.futures import ThreadPoolExecutor
from dataclasses import dataclass, field
from pathlib import Path

import cocotb_tools.runner
from cocotb_tools.runner import get_runner

from dv.coverage import instrument

REPO = Path(__file__).resolve().parents[2]
TOP = "kun_dcls_top"
BUILD_DIR = REPO / "build" / "top"
SIM_DIR = BUILD_DIR / "sim"
RUN_DIR = BUILD_DIR / "runs"
WHOLE_LIST = REPO / "rtl" / "kun_dcls.f"
TIMING_FILE = "timing.json"
# The make target that started the session, named in the printed figures
TARGET = os.environ.get("KUN_TARGET", "pytest")
CLOCK_PERIOD_NS = 1.74
# Niceness of the simulation runs, set by make ci so that the builds, the
# formal runs and the mutants take the cores first
SIM_NICE = int(os.environ.get("KUN_SIM_NICE", "0"))

# Relative run time of a whole run of each test program, on the scale of the
# jobs' cost fields: about one unit per 1,500 simulated cycles, or 8 s of
# CPU. The pool starts the costliest jobs first, so a long run that is
# costed low starts last and sets the end time. Programs not listed cost one.
PROGRAM_COST = {
    "lock":       65,
    "alu_branch": 21,
    "memcpy":     20,
    "store_loop": 9,
    "muldiv":     6,
    "device":     4,
    "atomics":    4,
    "traps":      2,
    "cover":      2,
}


def program_cost(*programs):
    return max(PROGRAM_COST.get(name, 1) for name in programs)


# Top-level parameters of each build. The default build takes the package
# sizes. The reduced build is the smallest store buffer that the store
# threshold allows (32 entries, St up to 16) with four outstanding writes and
# fetches. It keeps every CSR in the shadow, because the restore checks of
# the testbench expect the full list.
CONFIGS = {
    "default": {},
    "reduced": {"SB_ENTRIES": 32, "AXI_OUTSTANDING": 4},
}


def sim_dir(config="default"):
    return SIM_DIR if config == "default" else BUILD_DIR / f"sim_{config}"


def run_dir(config="default"):
    return RUN_DIR if config == "default" else BUILD_DIR / f"runs_{config}"


def build_log(config="default"):
    return BUILD_DIR / ("build.log" if config == "default" else f"build_{config}.log")


# Verilator settings: assertions on, X and uninitialized state randomized at
# run time from the seed. The C++ keeps Verilator's default -Os, because -O2
# saved only a fifth of the run time and cost more in the build.
BUILD_ARGS = [
    "--assert",
    "-Wno-fatal",
    "-Wno-lint",
    "-Wno-style",
    "--x-assign", "unique",
    "--x-initial", "unique",
]

# Line coverage is on in the test builds, and every run writes its own
# coverage file, which make coverage merges
if instrument.enabled():
    BUILD_ARGS += instrument.BUILD_ARGS


# -----------------------------------------------------------------------------
# File lists
# -----------------------------------------------------------------------------


def _parse_list(path, sources, includes, defines, seen):
    path = Path(path)
    if path in seen:
        return
    seen.add(path)
    for line in path.read_text().splitlines():
        line = line.split("//", 1)[0].strip()
        if not line:
            continue
        tokens = shlex.split(line)
        index = 0
        while index < len(tokens):
            token = tokens[index]
            if token in ("-f", "-F"):
                _parse_list(REPO / tokens[index + 1], sources, includes, defines, seen)
                index += 2
                continue
            if token.startswith("+incdir+"):
                includes.extend(REPO / item for item in token[8:].split("+") if item)
            elif token.startswith("+define+"):
                for item in token[8:].split("+"):
                    if item:
                        name, _, value = item.partition("=")
                        defines[name] = value or 1
            else:
                source = REPO / token
                if source not in sources:
                    sources.append(source)
            index += 1


def file_lists():
    """The whole-design list, or else every unit list with the library first."""
    if WHOLE_LIST.exists():
        return [WHOLE_LIST]
    lists = sorted(REPO.glob("rtl/*/*.f"))
    library = [path for path in lists if path.parent.name == "lib"]
    return library + [path for path in lists if path.parent.name != "lib"]


def design_sources():
    sources, includes, defines, seen = [], [REPO / "rtl" / "lib"], {}, set()
    for path in file_lists():
        _parse_list(path, sources, includes, defines, seen)
    if not any(source.stem == TOP for source in sources):
        raise RuntimeError(f"{TOP} is in none of the file lists {[str(p) for p in file_lists()]}")
    missing = [str(source) for source in sources if not source.exists()]
    if missing:
        raise RuntimeError(f"files in the lists do not exist: {missing}")
    return sources, includes, defines


def build(log_file=None, config="default", builds=1):
    """Builds one configuration and returns the CPU time of its processes.
    The cores are shared among the builds that run side by side."""
    sources, includes, defines = design_sources()
    directory = sim_dir(config)
    directory.mkdir(parents=True, exist_ok=True)
    # Every simulation waits for a build, so the builds together take a
    # compile job per core rather than cocotb's default of four each
    cocotb_tools.runner.MAX_PARALLEL_BUILD_JOBS = max(1, workers() // builds)
    timed = _TimedRunner()
    timed.runner.build(
        sources=sources,
        includes=includes,
        defines=defines,
        parameters=CONFIGS[config],
        hdl_toplevel=TOP,
        build_args=BUILD_ARGS,
        build_dir=directory,
        timescale=("1ns", "1ps"),
        log_file=log_file,
    )
    return timed.cpu


# -----------------------------------------------------------------------------
# Simulation runs
# -----------------------------------------------------------------------------


@dataclass
class Job:
    module: str
    testcase: str
    seed: int = 1
    env: dict = field(default_factory=dict)
    cost: int = 1
    config: str = "default"

    @property
    def name(self):
        suffix = "".join(f"-{key.lower()}_{value}" for key, value in sorted(self.env.items()))
        if self.config != "default":
            suffix += f"-{self.config}"
        return f"{self.module}.{self.testcase}{suffix}-s{self.seed}"


@dataclass
class Result:
    job: Job
    passed: bool
    message: str
    log: Path
    wall: float = 0.0
    cpu: float = 0.0
    sim_ns: float = 0.0


class _TimedRunner:
    """Adds the CPU time of the build or simulator processes, taken from
    wait4, to a cocotb runner, and runs them at the given niceness. Sharing
    getrusage among the pool's threads would mix the jobs."""

    def __init__(self, nice=0):
        self.runner = get_runner("verilator")
        self.cpu = 0.0
        self.nice = nice
        self.runner._execute_cmds = self._execute_cmds

    def _execute_cmds(self, cmds, cwd, stdout=None):
        for cmd in cmds:
            stderr = None if stdout is None else subprocess.STDOUT
            # nice execs the command in its own process, so wait4 still
            # reads the command's own CPU time
            if self.nice:
                cmd = ["nice", "-n", str(self.nice), *cmd]
            process = subprocess.Popen(cmd, cwd=cwd, env=self.runner.env, stdout=stdout,
                                       stderr=stderr)
            _, status, usage = os.wait4(process.pid, 0)
            process.returncode = os.waitstatus_to_exitcode(status)
            self.cpu += usage.ru_utime + usage.ru_stime
            if process.returncode != 0:
                raise RuntimeError(f"Command failed with return code: {process.returncode}")


def run(job):
    """Runs one job and writes its wall, CPU and simulated time to its folder."""
    start = time.monotonic()
    timed = _TimedRunner(nice=SIM_NICE)
    result = _run(job, timed.runner)
    result.wall = time.monotonic() - start
    result.cpu = timed.cpu
    directory = run_dir(job.config) / job.name
    result.sim_ns = _sim_time(directory / "results.xml")
    record = {"job": job.name, "cost": job.cost, "passed": result.passed,
              "wall_s": round(result.wall, 2), "cpu_s": round(result.cpu, 2),
              "sim_ns": round(result.sim_ns, 2),
              "cycles": round(result.sim_ns / CLOCK_PERIOD_NS)}
    (directory / TIMING_FILE).write_text(json.dumps(record) + "\n")
    return result


def _sim_time(results):
    try:
        tree = ElementTree.parse(results)
    except (OSError, ElementTree.ParseError):
        return 0.0
    return sum(float(node.get("value", 0)) for node in tree.iter("property")
               if node.get("name") == "sim_time_duration")


def _run(job, runner):
    """Runs one cocotb test on the built model and reads its result file."""
    directory = run_dir(job.config) / job.name
    directory.mkdir(parents=True, exist_ok=True)
    results = directory / "results.xml"
    log = directory / "sim.log"
    coverage = instrument.data_file(results, directory)

    # Every file of the folder is an output of the run, and one left from an
    # earlier run would be read as this run's
    for stale in directory.iterdir():
        if stale.is_file():
            stale.unlink()
    plusargs = ["+verilator+rand+reset+2", f"+verilator+seed+{job.seed}"]
    if instrument.enabled():
        plusargs.append(instrument.plusarg(coverage))
    env = {key: str(value) for key, value in job.env.items()}
    env["KUN_RUN_DIR"] = str(directory)
    env.update({f"KUN_{key}": str(value) for key, value in CONFIGS[job.config].items()})
    try:
        runner.test(
            test_module=job.module,
            hdl_toplevel=TOP,
            hdl_toplevel_lang="verilog",
            testcase=job.testcase,
            seed=job.seed,
            build_dir=sim_dir(job.config),
            test_dir=directory,
            results_xml=str(results),
            extra_env=env,
            plusargs=plusargs,
            timescale=("1ns", "1ps"),
            log_file=log,
        )
    except (Exception, SystemExit) as error:
        # The runner exits with SystemExit when a test case fails. The result
        # file then tells which one.
        if not results.exists():
            return Result(job, False, f"simulation did not finish: {error}", log)
    return _read_results(job, results, log)


def _read_results(job, results, log):
    if not results.exists():
        return Result(job, False, "no result file", log)
    tree = ElementTree.parse(results)
    cases = list(tree.iter("testcase"))
    if not cases:
        return Result(job, False, "no test case ran", log)
    messages = []
    for case in cases:
        for kind in ("failure", "error", "skipped"):
            for node in case.iter(kind):
                messages.append(f"{case.get('name')} {kind}: {node.get('message', '')}")
    return Result(job, not messages, "; ".join(messages), log)


def tail(path, lines=40):
    try:
        text = Path(path).read_text(errors="replace").splitlines()
    except OSError:
        return ""
    return "\n".join(text[-lines:])


def workers():
    """KUN_TOP_JOBS simulations at once, or one per core up to eight."""
    requested = int(os.environ.get("KUN_TOP_JOBS", "0"))
    return requested if requested > 0 else max(1, min(8, os.cpu_count() or 1))


if __name__ == "__main__":
    # make top-build: the models alone, side by side
    BUILD_DIR.mkdir(parents=True, exist_ok=True)
    with ThreadPoolExecutor(max_workers=len(CONFIGS)) as builder:
        builds = [builder.submit(build, log_file=build_log(name), config=name,
                                 builds=len(CONFIGS)) for name in CONFIGS]
    for future in builds:
        future.result()
