# =============================================================================
# cocotb_rollback.py
# Directed mismatches in lockstep with rollback
# =============================================================================

import json
import os
from pathlib import Path

import cocotb
import pyuvm
from cocotb.triggers import ClockCycles

from cocotb_lockstep import (ERR_INFO_CHECKED, MODE_DETECT, PROGRESS_CYCLES, LockstepTest,
                             MismatchTest, env_float, env_int, flip, pick_step)
from dv.tb import kun_types as kt
from dv.tb.axi_mem import DEVICE_BASE, DEVICE_SIZE
from dv.tb.env import CLOCK_PERIOD_PS, TbConfig, run_seed
from dv.tb.lockstep import (ERR_CRC, ERR_REQ_DATA, ERR_REQ_FETCH, ERR_WATCHDOG, FLD_ADDR,
                            FLD_AMO, FLD_DATA, FLD_FETCH_ADR, FLD_FETCH_ID, FLD_FETCH_VLD,
                            FLD_ID, FLD_NONE, FLD_OP, FLD_ORDER, FLD_PC, FLD_SIGNATURE, FLD_SIZE,
                            FLD_VALID, SRC_COMPARE, SRC_SIGNATURE, axi_store_beats, drain_steps,
                            in_ranges, plain_stores)
from dv.tb.ref_model import (CTRL_ERR_CLR, ERR_INFO_VALID, FAULT_HEALTHY, STATUS_ESCALATED,
                             STATUS_MODE)
from dv.tb.rollback import (ERR_REPLAY, RECOVERY_LIMIT, OneShot, RollbackMonitor, store_errors,
                            summary, target_errors)

DEVICE_RANGES = [(DEVICE_BASE, DEVICE_BASE + DEVICE_SIZE - 1)]
MODE_ROLLBACK = 2

# Cycle limits
TEST_CYCLES = 300_000
RUN_CYCLES = 150_000
CRC_WATCHDOG = 128

# ERR_INFO bits checked without the source unit, which the specification
# names for no replay mismatch
ERR_INFO_NO_SOURCE = 0x8000_00FF

# case: program, injection kind, field, change, cause, field code, source,
# and where the fault goes as a share of the program
CASES = {
    "fetch_id":    ("stores",  "fetch",  "id",       flip(1),    ERR_REQ_FETCH, FLD_FETCH_ID,  SRC_COMPARE,   0.25),
    "fetch_addr":  ("stores",  "fetch",  "addr",     flip(0x40), ERR_REQ_FETCH, FLD_FETCH_ADR, SRC_COMPARE,   0.25),
    "fetch_valid": ("fp",      "fetch",  None,       None,       ERR_REQ_FETCH, FLD_FETCH_VLD, SRC_COMPARE,   0.5),
    "op":          ("fp",      "load",   "op",       flip(1),    ERR_REQ_DATA,  FLD_OP,        SRC_COMPARE,   0.25),
    "id":          ("fp",      "load",   "id",       flip(1),    ERR_REQ_DATA,  FLD_ID,        SRC_COMPARE,   0.5),
    "addr":        ("fp",      "load",   "addr",     flip(0x40), ERR_REQ_DATA,  FLD_ADDR,      SRC_COMPARE,   0.25),
    "size":        ("stores",  "load",   "size",     flip(1),    ERR_REQ_DATA,  FLD_SIZE,      SRC_COMPARE,   0.5),
    "data":        ("fp",      "load",   "data",     flip(1),    ERR_REQ_DATA,  FLD_DATA,      SRC_COMPARE,   0.25),
    "store_data":  ("stores",  "store",  "data",     flip(1),    ERR_REQ_DATA,  FLD_DATA,      SRC_COMPARE,   0.4),
    "amo":         ("atomics", "amo",    "amo",      flip(1),    ERR_REQ_DATA,  FLD_AMO,       SRC_COMPARE,   0.3),
    "order_fence": ("fences",  "fence",  "pred",     flip(1),    ERR_REQ_DATA,  FLD_ORDER,     SRC_COMPARE,   0.3),
    "order_amo":   ("atomics", "amo",    "aq",       flip(1),    ERR_REQ_DATA,  FLD_ORDER,     SRC_COMPARE,   0.5),
    "pc":          ("stores",  "store",  "pc",       flip(4),    ERR_REQ_DATA,  FLD_PC,        SRC_COMPARE,   0.25),
    "valid":       ("fp",      "load",   None,       None,       ERR_REQ_DATA,  FLD_VALID,     SRC_COMPARE,   0.4),
    "crc_wdata":   ("fp",      "crc",    "wdata",    1,          ERR_CRC,       FLD_SIGNATURE, SRC_SIGNATURE, 0.25),
    "crc_pc":      ("stores",  "crc",    "pc",       4,          ERR_CRC,       FLD_SIGNATURE, SRC_SIGNATURE, 0.5),
    "crc_dest":    ("atomics", "crc",    "dest_idx", 1,          ERR_CRC,       FLD_SIGNATURE, SRC_SIGNATURE, 0.6),
    "watchdog":    ("fp",      "stop",   None,       None,       ERR_WATCHDOG,  FLD_NONE,      SRC_SIGNATURE, 0.3),
    "replay":      ("device",  "replay", "addr",     flip(0x8),  ERR_REPLAY,    FLD_NONE,      None,          0.3),
}

# Three faults in one run, each after the previous rollback: first store
# data, then a record, then a fetch address
SERIES = (("store", "data", flip(1), 0.2), ("crc", "wdata", 1, 0.5), ("fetch", "addr", flip(0x40), 0.8))


def rollback_test(cls):
    """Registers a test with a simulation-time watchdog of TEST_CYCLES."""
    return pyuvm.test(timeout_time=TEST_CYCLES * CLOCK_PERIOD_PS, timeout_unit="ps")(cls)


def device_loads(trace):
    return [step.index for step in trace.steps
            if step.access is not None and step.trap is None and step.access.op == kt.DOP_LOAD
            and in_ranges(step.access.addr, DEVICE_RANGES)]


# -----------------------------------------------------------------------------
# Base test
# -----------------------------------------------------------------------------


class RollbackTest(LockstepTest):
    """Lockstep with rollback from START, one or more one-shot faults on
    the trailing core, and the program run to its end.

    Every rollback is checked at the ports (Rollback Sequence at the
    Ports) and by the core models, which compare the restored registers,
    PC and minstret with Spike's state at the step they resume at. The
    store invariants are checked across the rollbacks, and the memory and
    device image, device reads and every load value against Spike.
    """

    case = None
    policy = {}
    mode = MODE_ROLLBACK

    def make_config(self):
        self.case = os.environ.get("KUN_CASE", self.case)
        self.mode = env_int("KUN_MODE", self.mode)
        program = os.environ.get("KUN_PROG", CASES[self.case][0] if self.case in CASES else "stores")
        return TbConfig(programs=(program, program), seed=run_seed(),
                        latency=env_int("KUN_LATENCY", 40), stall=env_float("KUN_STALL", 0.3),
                        mode=self.mode)

    def setup(self):
        super().setup()
        self.rollback_monitor = RollbackMonitor(cocotb.top, self.skew)
        self.rollback_monitor.start()
        self.faults = []
        self.fault_step = None
        self.expected = None
        self.expected_rollbacks = 1

    def now(self):
        return self.monitor.cycle

    async def start_lockstep(self, pc=None):
        pc = self.env.cores[0].entry if pc is None else pc
        await self.program_device_range()
        for name, value in self.policy.items():
            await self.write(name, value)
        await self.env.apb.write_pc("LOCK_PC", pc)
        await self.write("SKEW", self.skew)
        await self.write("MODE", self.mode)
        self.monitor.expect_entry(self.skew)
        await self.write("CTRL", 1)
        status = await self.wait_running()
        if status & STATUS_MODE != self.mode:
            self.errors.append(f"STATUS {status:#x} after START, expected mode {self.mode}")

    # Faults

    def target(self, share):
        share = env_float("KUN_SHARE", share)
        return int(len(self.trace.steps) * share)

    def inject(self, model, kind, name, change, start):
        """Arms one fault on model and returns the faulty step, or None for
        a fetch fault."""
        fault = OneShot(model, self.now)
        self.faults.append(fault)
        if kind == "fetch":
            if name is None:
                fault.freq_valid_drop(start)
            else:
                fault.freq_field(start, name, change)
            return None
        step = pick_step(self.trace, kind, start)
        if step is None:
            step = pick_step(self.trace, kind, 0)
        if step is None:
            self.errors.append(f"{self.cfg.programs[0]} has no step for a {kind} fault")
            return None
        if kind == "crc":
            fault.record_flip(step, name, change)
        elif kind == "stop":
            fault.records_stop(step)
        elif name is None:
            fault.dreq_valid_drop(step)
        else:
            fault.dreq_field(step, name, change)
        return step

    def arm(self):
        _, kind, name, change, cause, field, source, share = CASES[self.case]
        self.expected = (cause, field, source)
        self.fault_step = self.inject(self.trail, kind, name, change, self.target(share))
        return not self.errors

    # Run

    async def body(self):
        self.setup()
        if not self.arm():
            return
        if self.case == "watchdog":
            self.policy = dict(self.policy, CRC_WATCHDOG=CRC_WATCHDOG)
        await self.start_lockstep()
        stores = plain_stores(self.trace)
        finished = await self.run_program()
        await self.wait_drained(len(stores) if finished else 0)

        # A rollback after both models finished sends them back
        if finished and not (self.lead.done and self.trail.done):
            finished = await self.run_program()
            await self.wait_drained(len(stores) if finished else 0)
        await self.rollback_checks(finished, stores)

    async def run_program(self):
        """Waits for both models to finish. A model error does not end the
        run, so the checks after it still see the whole program. The fault
        pair rising, RUN_CYCLES in all or no retirement for PROGRESS_CYCLES
        does."""
        dut = cocotb.top
        models = [self.lead, self.trail]
        waited, quiet = 0, 0
        last = [model.position for model in models]
        while not all(model.done for model in models):
            await ClockCycles(dut.clk_i, 50)
            waited += 50
            if self.monitor.escalation.cycle is not None:
                self.errors.append(f"fault pair rose at cycle {self.monitor.escalation.cycle}")
                self.errors += await self.state_dump()
                return False
            now = [model.position for model in models]
            quiet = 0 if now != last else quiet + 50
            last = now
            if waited >= RUN_CYCLES or quiet >= PROGRESS_CYCLES:
                self.errors.append(f"hang: no retirement for {quiet} cycles ({waited} in all), "
                                   f"cores at steps {now} of {len(self.trace.steps)}")
                self.errors += await self.state_dump()
                return False
        return True

    async def rollback_checks(self, finished, stores):
        errors = self.errors
        for fault in self.faults:
            if fault.fired_cycle is None:
                errors.append("a fault was never injected")
            else:
                self.env.logger.info(f"fault: {fault.description} at cycle {fault.fired_cycle}")
        rollbacks = [entry for entry in self.lead.restores if entry["kind"] == "rollback"]
        for rollback in self.rollback_monitor.rollbacks:
            self.env.logger.info(f"rollback: {summary(rollback)}")
        for entry in rollbacks:
            self.env.logger.info(f"core0 resumed at step {entry['position']} (count "
                                 f"{entry['count']}) from step {entry['halt_position']}")
        self.report_latency()

        # Rollbacks at the ports and in the registers
        if len(rollbacks) != self.expected_rollbacks:
            errors.append(f"{len(rollbacks)} rollbacks, expected {self.expected_rollbacks}")
        trail = [(entry["kind"], entry["position"], entry["count"]) for entry in self.trail.restores]
        lead = [(entry["kind"], entry["position"], entry["count"]) for entry in self.lead.restores]
        if lead != trail:
            errors.append(f"core0 resumed at {lead}, core1 at {trail}")
        counted = await self.read("CNT_ROLLBACK")
        if counted != len(rollbacks):
            errors.append(f"CNT_ROLLBACK {counted}, the ports show {len(rollbacks)} rollbacks")
        mismatches = await self.read("CNT_MISMATCH")
        if mismatches < self.expected_rollbacks:
            errors.append(f"CNT_MISMATCH {mismatches}, expected at least {self.expected_rollbacks}")
        escalations = await self.read("CNT_ESCALATE")
        if escalations:
            errors.append(f"CNT_ESCALATE {escalations} after transient faults")
        status = await self.read("STATUS")
        if status & STATUS_ESCALATED:
            errors.append(f"STATUS {status:#x} shows ESCALATED")
        if self.monitor.fault_values != {FAULT_HEALTHY}:
            errors.append(f"fault_o took {sorted(self.monitor.fault_values)}, expected 01 only")
        errors += await self.err_info_errors()
        errors += await self.replay_count_errors()

        # Targets, stores, memory
        drains = drain_steps(self.trace, DEVICE_RANGES)
        errors += target_errors(self.lead.restores, self.fault_step, drains)
        observed = axi_store_beats(self.env.sets[0].image.write_log)
        found = store_errors(stores, self.rollback_monitor, [self.lead, self.trail], observed,
                             finished)
        errors += found
        if not found:
            errors += [error for error in self.image_errors(self.trace, self.env.cores[0].segments,
                                                            self.env.sets[0].image, full=finished)
                       if not error.startswith("set 0 stores")]
        if self.env.sets[1].image.write_log or self.env.sets[1].image.read_log:
            errors.append("AXI set 1 carried transactions in lockstep")

    async def err_info_errors(self):
        cause, field, source = self.expected
        mask = ERR_INFO_NO_SOURCE if source is None else ERR_INFO_CHECKED
        want = ERR_INFO_VALID | cause | field << 4 | (source or 0) << 12
        info = await self.read("ERR_INFO")
        self.env.logger.info(f"ERR_INFO {info:#010x}: cause {info & 0xF} field {info >> 4 & 0xF} "
                             f"source {info >> 12 & 0xF}")
        if info & mask != want & mask:
            text = "" if source is None else f" source {source}"
            return [f"ERR_INFO {info:#010x}: cause {info & 0xF} field {info >> 4 & 0xF} source "
                    f"{info >> 12 & 0xF} valid {info >> 31}, expected cause {cause} field "
                    f"{field}{text} valid 1"]
        return []

    async def replay_count_errors(self):
        return []

    def report_latency(self):
        """Worst and mean recovery time of the run, in the log and in the
        run folder for the summary of the test session."""
        latencies = self.rollback_monitor.latencies()
        label = f"{self.case} {self.cfg.programs[0]} skew {self.skew}"
        if latencies:
            self.env.logger.info(f"RECOVERY {label}: worst {max(latencies)} mean "
                                 f"{sum(latencies) / len(latencies):.1f} cycles over "
                                 f"{len(latencies)} rollbacks (limit {RECOVERY_LIMIT})")
        else:
            self.env.logger.info(f"RECOVERY {label}: no rollback measured")
        folder = os.environ.get("KUN_RUN_DIR")
        if folder:
            record = {"case": self.case, "program": self.cfg.programs[0], "skew": self.skew,
                      "latencies": latencies,
                      "rollbacks": [summary(r) for r in self.rollback_monitor.rollbacks]}
            Path(folder, "rollback.json").write_text(json.dumps(record, indent=1))

    # Checks

    def monitor_errors(self):
        monitor = self.monitor
        return (monitor.errors[:12] + monitor.skew_summary() + monitor.set1_errors()
                + self.rollback_monitor.errors_after())

    def check_phase(self):
        """The environment's store scoreboards expect each store once, so
        they are left out. store_errors checks the stores across rollbacks."""
        errors = list(self.errors)
        for axi_set in self.env.sets:
            errors += axi_set.protocol_errors()[:20]
        errors += self.extra_checks()
        if errors:
            raise AssertionError("\n".join(errors[:40]))


@rollback_test
class RollbackMismatch(RollbackTest):
    """One directed mismatch in mode 2, chosen by KUN_CASE, in the trailing
    core's fetch or data requests or records: one rollback, fault pair 01,
    CNT_ROLLBACK and ERR_INFO, the restored state against Spike, the store
    invariants, and the program's memory image at the end."""


# -----------------------------------------------------------------------------
# Replay mismatch
# -----------------------------------------------------------------------------


@rollback_test
class RollbackReplay(RollbackTest):
    """A record fault on the trailing core's copy of a device load rolls
    back the epoch of the load after the device read. Both cores then
    present the load again with another address, which differs from the
    replay entry (cause 5) and rolls back again. The third execution is
    answered from the replay buffer. ERR_INFO is cleared after the first
    rollback, so it must log cause 5, and the device is read only as often
    as in Spike."""

    case = "replay"

    def arm(self):
        _, _, name, change, cause, field, source, share = CASES[self.case]
        self.expected = (cause, field, source)
        self.expected_rollbacks = 2
        loads = [step for step in device_loads(self.trace) if step >= self.target(share)]
        if not loads:
            self.errors.append(f"{self.cfg.programs[0]} has no device load")
            return False
        step = loads[0]
        self.fault_step = step
        first = OneShot(self.trail, self.now)
        first.record_flip(step, "wdata", 1)
        self.faults.append(first)
        for model in (self.lead, self.trail):
            again = OneShot(model, self.now)
            again.dreq_field(step, name, change, presentation=2)
            self.faults.append(again)
        cocotb.start_soon(self.clear_after_rollback())
        return True

    async def clear_after_rollback(self):
        dut = cocotb.top
        while not any(entry["kind"] == "rollback" for entry in self.lead.restores):
            await ClockCycles(dut.clk_i, 1)
        await self.write("CTRL", CTRL_ERR_CLR)
        self.env.logger.info(f"ERR_CLR written at cycle {self.monitor.cycle}, after the first "
                             f"rollback")

    async def replay_count_errors(self):
        replays = await self.read("CNT_REPLAY")
        self.env.logger.info(f"CNT_REPLAY {replays}")
        if replays < 1:
            return [f"CNT_REPLAY {replays}, the device load's third execution must be answered "
                    f"from the replay buffer"]
        return []


# -----------------------------------------------------------------------------
# Several rollbacks in one run
# -----------------------------------------------------------------------------


@rollback_test
class RollbackSeries(RollbackTest):
    """Three one-shot faults in one run of the stores program, a request,
    a record and a fetch fault, each far enough after the previous one
    that the program progresses between the rollbacks. ERR_INFO keeps the
    first."""

    case = "series"

    def make_config(self):
        self.case = "series"
        self.mode = env_int("KUN_MODE", self.mode)
        program = os.environ.get("KUN_PROG", "stores")
        return TbConfig(programs=(program, program), seed=run_seed(),
                        latency=env_int("KUN_LATENCY", 40), stall=env_float("KUN_STALL", 0.3),
                        mode=self.mode)

    def arm(self):
        self.expected = (ERR_REQ_DATA, FLD_DATA, SRC_COMPARE)
        self.expected_rollbacks = len(SERIES)
        steps = [self.inject(self.trail, kind, name, change, self.target(share))
                 for kind, name, change, share in SERIES]
        self.fault_step = None
        self.env.logger.info(f"faults at steps {steps}")
        return not self.errors

    async def rollback_checks(self, finished, stores):
        await super().rollback_checks(finished, stores)
        fired = sorted(fault.fired_cycle for fault in self.faults if fault.fired_cycle is not None)
        halts = [rollback.halt_cycle for rollback in self.rollback_monitor.rollbacks]
        for fault_cycle in fired:
            if not any(halt > fault_cycle for halt in halts):
                self.errors.append(f"no rollback after the fault at cycle {fault_cycle}")


# -----------------------------------------------------------------------------
# Fetch mismatch beside a data request
# -----------------------------------------------------------------------------


@rollback_test
class FetchBesideData(MismatchTest):
    """Mode 1: the trailing core drops its fetch valid for one cycle in
    which both cores present the same data request. Only the fetch
    compare differs, so ERR_INFO must log cause 1 with FLD_FETCH_VLD and
    the fault pair must rise."""

    case = "fetch_beside_data"

    def make_config(self):
        program = os.environ.get("KUN_PROG", "fp")
        return TbConfig(programs=(program, program), seed=run_seed(),
                        latency=env_int("KUN_LATENCY", 40), stall=env_float("KUN_STALL", 0.3),
                        mode=MODE_DETECT)

    def arm(self):
        self.expected = (ERR_REQ_FETCH, FLD_FETCH_VLD, SRC_COMPARE)
        self.injector = OneShot(self.trail, lambda: self.monitor.cycle)
        self.injector.freq_valid_drop(len(self.trace.steps) // 4, beside_data=True)
        self.fault_step = None
        return True
