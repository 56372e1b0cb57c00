# =============================================================================
# cocotb_review_cases.py
# Directed top-level cases for exit, halt acknowledge and escalation
# =============================================================================

import cocotb
import pyuvm
from cocotb.triggers import ReadOnly, RisingEdge, Timer

from cocotb_counterexamples import RUN_CYCLES, CounterexampleTest
from cocotb_lockstep import ModeSwitch, drop_abandoned_responses
from dv.tb import kun_types as kt
from dv.tb.env import CLOCK_PERIOD_PS, PROGRAM_DIR
from dv.tb.lockstep import RSP_VALID, plain_stores
from dv.tb.ref_model import FAULT_HEALTHY
from dv.tb.spike_trace import build_program, load_elf

TEST_CYCLES = 400_000


def review_test(cls):
    """Registers a test with a simulation-time watchdog of TEST_CYCLES."""
    return pyuvm.test(timeout_time=TEST_CYCLES * CLOCK_PERIOD_PS, timeout_unit="ps")(cls)


def steps_of(trace, op):
    return [step.index for step in trace.steps
            if step.access is not None and step.trap is None and step.access.op == op]


# -----------------------------------------------------------------------------
# Lockstep exit while a drain point waits for its epoch close
# -----------------------------------------------------------------------------


@review_test
class ExitAtDrainPoint(CounterexampleTest):
    """MODE 0 is written in the cycle the leading core presents an AMO, so
    the draining halt rises before the io unit's close request has been
    served. The AMO must complete, both cores acknowledge at one retirement
    count, and the exit finish with the fault pair at 01."""

    program = "atomics"
    mode = 1

    async def body(self):
        dut = cocotb.top
        self.setup()
        for core in self.env.cores:
            drop_abandoned_responses(core.model)
        amos = steps_of(self.trace, kt.DOP_AMO)
        amo = amos[len(amos) // 3]
        lead = self.lead
        await self.start_lockstep()
        await self.env.apb.write_pc("SPLIT_PC1", self.env.cores[1].entry)

        # The AMO is on the data port in this cycle
        for _ in range(RUN_CYCLES):
            await RisingEdge(dut.clk_i)
            await ReadOnly()
            request = lead.dreq
            if request is not None and request["op"] == kt.DOP_AMO \
                    and lead.base + lead.dreq_step == amo:
                break
        else:
            self.errors.append(f"leading core never presented the AMO of step {amo}")
            return
        await Timer(1, unit="ps")
        self.monitor.expect_exit()
        self.exit_write = self.monitor.cycle
        self.env.logger.info(f"MODE 0 written at cycle {self.exit_write} with the AMO of step "
                             f"{amo} on the data port")
        await self.write("MODE", 0)

        if not await self.wait_both_halted():
            self.errors += await self.state_dump()
            return
        stopped = (lead.position, self.trail.position)
        self.env.logger.info(f"cores halted at steps {stopped} for the exit")
        if stopped[0] <= amo:
            self.errors.append(f"leading core acknowledged at step {stopped[0]} before its AMO "
                               f"of step {amo} completed")
        if stopped[0] != stopped[1]:
            self.errors.append(f"cores stopped at steps {stopped}, expected one retirement count")
        await self.split_phase()
        if self.monitor.fault_values != {FAULT_HEALTHY}:
            self.errors.append(f"fault_o took {sorted(self.monitor.fault_values)}")


# -----------------------------------------------------------------------------
# Responses after a halt acknowledge in split mode
# -----------------------------------------------------------------------------


@review_test
class SplitAckResponses(ModeSwitch):
    """Split mode with slow fetches, then a switch to mode 1 while core 0
    has a fetch outstanding. Both cores abandon their fetches and
    acknowledge before the R beats arrive. No data or fetch response may
    reach a core in a cycle in which its halt_ack_i is high."""

    fetch_latency = 300
    latency = 40

    def make_config(self):
        cfg = super().make_config()
        cfg.programs = ("fp", "muldiv")
        self.lock_program = "smoke"
        return cfg

    async def body(self):
        self.setup()
        self.set_split_checks(True)
        for core in self.env.cores:
            drop_abandoned_responses(core.model)
        self.delivered = []
        cocotb.start_soon(self.watch_acks())
        elf, lock_trace = build_program(self.lock_program, out_dir=PROGRAM_DIR)
        lock_entry, lock_segments, _ = load_elf(elf)

        # Slow fetches in the split phase, so that fetches are outstanding
        # when both cores acknowledge the entry halt
        fetch = self.env.sets[0].fetch
        fetch.latency = self.fetch_latency
        marks = await self.split_to_lockstep(lock_trace, lock_entry, lock_segments,
                                             [core.trace for core in self.env.cores])
        fetch.latency = self.latency
        if marks is None:
            return
        finished = await self.wait_done([self.lead, self.trail])
        await self.wait_drained(len(plain_stores(lock_trace)) if finished else 0, marks[0])
        self.env.logger.info(f"responses given in a cycle with halt_ack_i high: "
                             f"{len(self.delivered)}")
        for cycle, core, name in self.delivered[:8]:
            self.errors.append(f"cycle {cycle}: {name} valid to core{core} with its halt_ack_i "
                               f"high")

    async def watch_acks(self):
        dut = cocotb.top
        ports = [(getattr(dut, f"core{core}_halt_ack_i"), getattr(dut, f"core{core}_drsp_o"),
                  getattr(dut, f"core{core}_frsp_o")) for core in range(2)]
        cycle = 0
        while True:
            await RisingEdge(dut.clk_i)
            cycle += 1
            if not int(dut.rst_ni.value):
                continue
            for core, (ack, drsp, frsp) in enumerate(ports):
                if not int(ack.value):
                    continue
                for name, handle in (("drsp_o", drsp), ("frsp_o", frsp)):
                    if int(handle.value) >> RSP_VALID & 1:
                        self.delivered.append((cycle, core, name))
