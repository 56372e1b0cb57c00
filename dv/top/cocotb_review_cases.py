# =============================================================================
# cocotb_review_cases.py
# Directed top-level cases for exit, halt acknowledge and escalation
# =============================================================================

import cocotb
import pyuvm
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge, Timer

from cocotb_counterexamples import EVENT_CYCLES, RUN_CYCLES, CounterexampleTest
from cocotb_lockstep import ModeSwitch, drop_abandoned_responses
from dv.tb import kun_types as kt
from dv.tb.env import CLOCK_PERIOD_PS, PROGRAM_DIR
from dv.tb.lockstep import RSP_VALID, axi_store_beats, plain_stores
from dv.tb.ref_model import FAULT_HEALTHY
from dv.tb.spike_trace import build_program, load_elf

TEST_CYCLES = 400_000

# Internal signals read by the escalation case
SLOTS = 8
SEQ_W = 32
EPOCH_W = 4
ERR_REQ_FETCH = 1
FLD_FETCH_ADR = 12
ERR_VALID_BIT = 52
ERR_CAUSE_LSB = 48
ERR_FIELD_LSB = 44


def review_test(cls):
    """Registers a test with a simulation-time watchdog of TEST_CYCLES."""
    return pyuvm.test(timeout_time=TEST_CYCLES * CLOCK_PERIOD_PS, timeout_unit="ps")(cls)


def steps_of(trace, op):
    return [step.index for step in trace.steps
            if step.access is not None and step.trap is None and step.access.op == op]


def field(value, index, width):
    return (value >> (index * width)) & ((1 << width) - 1)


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


# -----------------------------------------------------------------------------
# Verification in flight at an escalation
# -----------------------------------------------------------------------------


@review_test
class VerifyAtEscalation(CounterexampleTest):
    """A request mismatch is registered in the cycle in which the oldest
    unverified epoch's CRC pair is reported equal, with every store of that
    epoch already compared. The epoch verified no later than the detection
    cycle, so its stores are written and no younger store is. The mismatch
    is written into the compare unit's error register, so it is registered
    in exactly the chosen cycle."""

    program = "stores"
    mode = 1
    policy = {"DIST_MIN": 1024, "DIST_MAX": 1024, "STORE_THRESH": 4, "STORE_AGE": 512}

    async def body(self):
        dut = cocotb.top
        self.setup()
        await self.start_lockstep()
        start = len(self.trace.steps) // 3
        checkpoint = dut.u_checkpoint
        signature = dut.u_signature
        compare = dut.u_compare
        chosen = None
        for _ in range(RUN_CYCLES):
            await RisingEdge(dut.clk_i)
            await ReadOnly()
            if self.lead.position < start:
                continue
            result = int(signature.result_o.value)
            valid, epoch, match = result >> 5 & 1, result >> 1 & 0xF, result & 1
            if not (valid and match):
                continue
            head = int(checkpoint.head_q.value)
            following = (head + 1) % SLOTS
            epochs = int(checkpoint.epoch_q.value)
            starts = int(checkpoint.start_seq_q.value)
            if field(epochs, head, EPOCH_W) != epoch:
                continue
            first = field(starts, head, SEQ_W)
            end = field(starts, following, SEQ_W)
            compared = int(compare.store_seq_q.value)
            if end > first and compared >= end:
                chosen = (epoch, first, end, compared)
                break
        if chosen is None:
            self.errors.append("no epoch with stores was reported equal after its stores")
            return
        await Timer(1, unit="ps")
        report = (1 << ERR_VALID_BIT) | (ERR_REQ_FETCH << ERR_CAUSE_LSB) \
            | (FLD_FETCH_ADR << ERR_FIELD_LSB)
        compare.err_q.value = report
        detection = self.monitor.cycle
        epoch, first, end, compared = chosen
        self.env.logger.info(f"cycle {detection}: epoch {epoch:#x} (stores {first} to {end - 1}) "
                             f"reported equal with {compared} stores compared, request "
                             f"mismatch registered in the same cycle")
        if not await self.until(lambda: self.monitor.escalation.cycle is not None, EVENT_CYCLES,
                                "the escalation", healthy=False):
            return
        await ClockCycles(dut.clk_i, 1000)
        await self.wait_idle()
        written = len(axi_store_beats(self.env.sets[0].image.write_log))
        epochs = await self.read("CNT_EPOCHS")
        self.env.logger.info(f"{written} stores written, CNT_EPOCHS {epochs}")
        if written < end:
            self.errors.append(f"{written} stores written, but the epoch holding stores {first} "
                               f"to {end - 1} verified by the detection cycle")
        if written > end:
            self.errors.append(f"{written} stores written, store {end} of a younger epoch "
                               f"reached AXI after the escalation")

    def monitor_errors(self):
        monitor = self.monitor
        return monitor.errors[:12] + monitor.skew_summary() + monitor.set1_errors()
