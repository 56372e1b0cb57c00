# =============================================================================
# cocotb_targets.py
# Stall and undo-bank figures of error-free mode 2 runs
# =============================================================================

import json
import os
from pathlib import Path

import cocotb
import pyuvm

from cocotb.triggers import ClockCycles, First

from cocotb_lockstep import PROGRAM_CYCLES, LockProgram, env_float, env_int
from dv.tb.axi_mem import RAM_BASE
from dv.tb.env import CLOCK_PERIOD_PS, KunTest, TbConfig, run_seed
from dv.tb.lockstep import plain_stores
from dv.tb.ref_model import (CTRL_CNT_CLR, FAULT_HEALTHY, MODE_ROLLBACK, MODE_SPLIT, STALL_BUS,
                             STALL_CAUSES, STATUS_MODE)

TARGETS_FILE = "targets.json"

# Limits of the targets, as fractions
STALL_LIMIT = 0.03
BANK_OUT_LIMIT = 0.70

# The targets are given for the testbench memory at 40 cycles of latency
LATENCY = 40

BANKS = 8


def target_test(cls):
    """Registers a test with a simulation-time watchdog."""
    return pyuvm.test(timeout_time=2 * PROGRAM_CYCLES * CLOCK_PERIOD_PS, timeout_unit="ps")(cls)


def write_figures(figures):
    folder = os.environ.get("KUN_RUN_DIR")
    if folder:
        Path(folder, TARGETS_FILE).write_text(json.dumps(figures, indent=1) + "\n")


def subsystem_stall(stalls):
    """Stall cycles of every cause but STALL_BUS, the stall that the
    subsystem causes (Interface, Counters)."""
    return sum(stalls) - stalls[STALL_BUS]


def stall_bounds(env):
    """The reference model's bounds per cause at the last counter read."""
    checks = env.stall_monitor.model.checks
    return checks[-1] if checks else None


# -----------------------------------------------------------------------------
# Lockstep in a chosen mode
# -----------------------------------------------------------------------------


class ModeProgram(LockProgram):
    """A program on both cores in the lockstep mode of the class, started
    with MODE written before CTRL.START."""

    mode = MODE_ROLLBACK

    def make_config(self):
        program = os.environ.get("KUN_PROG", self.default_program)
        return TbConfig(programs=(program, program), seed=run_seed(),
                        latency=env_int("KUN_LATENCY", LATENCY),
                        stall=env_float("KUN_STALL", 0.3), mode=self.mode)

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


# -----------------------------------------------------------------------------
# Error-free figures
# -----------------------------------------------------------------------------


@target_test
class RollbackTargets(ModeProgram):
    """One program on both cores in mode 2 with no fault. The counters are
    cleared once STATUS shows the cores running and read in the cycle the
    models finish, so the figures cover the program's run. Stall cycles of
    every cause but STALL_BUS must stay at or below 3% of CNT_CYCLES, and
    the undo banks
    must be out of the active state for at least 70% of bank-cycles. The
    run is then checked as LockProgram checks it."""

    async def body(self):
        self.setup()
        await self.start_lockstep()
        await self.write("CTRL", CTRL_CNT_CLR)
        measure = cocotb.start_soon(self.figures_at_end())
        finished = await self.wait_done([self.lead, self.trail])
        if finished:
            self.check_figures(await measure)
        else:
            measure.cancel()
        await self.wait_drained(len(plain_stores(self.trace)) if finished else 0)
        await self.final_checks(finished)

    async def figures_at_end(self):
        await self.lead.wait_done()
        await self.trail.wait_done()
        return await self.figures()

    async def figures(self):
        """CNT_CYCLES is read first, in the cycle after both models finish.
        Banks can only gain active cycles in the later reads, and the
        finished models hold no request, so no stall cycle is added."""
        cycles = await self.read("CNT_CYCLES")
        stalls = [await self.read(f"CNT_STALL{k}") for k in range(len(STALL_CAUSES))]
        banks = [await self.read(f"CNT_BANK{s}") for s in range(BANKS)]
        block = subsystem_stall(stalls)
        figures = {
            "mode": self.mode,
            "program": self.cfg.programs[0],
            "skew": self.skew,
            "seed": self.cfg.seed,
            "cycles": cycles,
            "stalls": stalls,
            "banks": banks,
            "stall_share": block / cycles if cycles else None,
            "bank_out_share": 1 - sum(banks) / (BANKS * cycles) if cycles else None,
            "model_bounds": stall_bounds(self.env),
        }
        write_figures(figures)
        return figures

    def check_figures(self, figures):
        cycles = figures["cycles"]
        if not cycles:
            self.errors.append("CNT_CYCLES 0 at the end of the program")
            return
        label = f"{figures['program']} skew {self.skew}"
        shares = ", ".join(f"{k} {name} {100 * value / cycles:.2f}%"
                           for k, (name, value) in enumerate(zip(STALL_CAUSES, figures["stalls"])))
        stall = figures["stall_share"]
        out = figures["bank_out_share"]
        self.env.logger.info(f"TARGET {label}: {cycles} cycles, stall share by cause {shares}; "
                             f"every cause but BUS {100 * stall:.2f}% (limit "
                             f"{100 * STALL_LIMIT:.0f}%); reference model bounds "
                             f"{figures['model_bounds']}")
        self.env.logger.info(f"TARGET {label}: undo bank active cycles {figures['banks']}, "
                             f"out of the active state {100 * out:.2f}% of bank-cycles "
                             f"(limit {100 * BANK_OUT_LIMIT:.0f}%)")
        if stall > STALL_LIMIT:
            self.errors.append(f"stall cycles of every cause but BUS are {100 * stall:.2f}% of "
                               f"{cycles} cycles, above {100 * STALL_LIMIT:.0f}% ({shares})")
        if out < BANK_OUT_LIMIT:
            self.errors.append(f"undo banks out of the active state for {100 * out:.2f}% of "
                               f"bank-cycles, below {100 * BANK_OUT_LIMIT:.0f}%")


# -----------------------------------------------------------------------------
# Split-mode cross-check
# -----------------------------------------------------------------------------


@target_test
class SplitTargets(KunTest):
    """The program of a RollbackTargets run on core 0 alone in split mode,
    with the same memory model and seed. The counters are cleared and read
    as RollbackTargets does, so its CNT_CYCLES can be set against the
    mode 2 run's. Every stall cycle here is STALL_BUS or, around the start,
    STALL_MODE, which the reference model checks. The store stream and
    memory are checked by the scoreboards."""

    def make_config(self):
        program = os.environ.get("KUN_PROG", "smoke")
        return TbConfig(programs=(program, None), seed=run_seed(),
                        latency=env_int("KUN_LATENCY", LATENCY),
                        stall=env_float("KUN_STALL", 0.3), mode=MODE_SPLIT)

    async def body(self):
        apb = self.env.apb
        core = self.env.cores[0]
        cocotb.start_soon(self.watch_fault_pair(FAULT_HEALTHY))
        await self.program_device_range()
        await self.start_split((core.entry, RAM_BASE))
        await self.wait_running()
        await apb.write_reg("CTRL", CTRL_CNT_CLR)
        finished = await self.wait_program(core.model)
        cycles = await apb.read_reg("CNT_CYCLES")
        stalls = [await apb.read_reg(f"CNT_STALL{k}") for k in range(len(STALL_CAUSES))]
        write_figures({
            "mode": MODE_SPLIT,
            "program": self.cfg.programs[0],
            "seed": self.cfg.seed,
            "cycles": cycles if finished else None,
            "stalls": stalls,
            "model_bounds": stall_bounds(self.env),
        })
        self.env.logger.info(f"TARGET {self.cfg.programs[0]} split mode: {cycles} cycles, "
                             f"CNT_STALL0-6 {stalls}")
        await self.wait_axi_idle()

    async def wait_program(self, model, limit=PROGRAM_CYCLES):
        """Returns in the cycle after the model finishes, as RollbackTargets
        does, or False on a model error or after limit cycles."""
        done = cocotb.start_soon(model.wait_done())
        await First(done, ClockCycles(cocotb.top.clk_i, limit))
        if model.done:
            return not model.errors
        done.cancel()
        self.errors.append(f"program not finished after {limit} cycles, at step "
                           f"{model.position} of {len(model.trace)}")
        return False

    def extra_checks(self):
        return self.program_errors()
