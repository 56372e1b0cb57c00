# =============================================================================
# env.py
# pyuvm environment for the top level
# =============================================================================

import os
import random
from pathlib import Path
from dataclasses import dataclass, field

import cocotb
from cocotb.clock import Clock
from cocotb.handle import Immediate
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge, Timer
from cocotb.utils import get_sim_time
from pyuvm import ConfigDB, uvm_component, uvm_env, uvm_test

from . import kun_types as kt
from .apb import ApbDriver
from .axi_mem import DEVICE_BASE, DEVICE_SIZE, RAM_BASE, RAM_SIZE, AxiSlavePort, MemImage
from .cover import CoverCollector
from .device import Device
from .ref_model import (FAULT_HEALTHY, PortSample, RegModel, SetModel, StallModel,
                        StoreScoreboard, performed_writes)

# The clock runs at the target period of 1.74 ns on a 1 ps time step.
CLOCK_PERIOD_PS = 1740
RESET_CYCLES = 8
SYNC_EDGES = 2

AXI_PREFIXES = (("m0f", "m0d"), ("m1f", "m1d"))
PROGRAM_DIR = Path(__file__).resolve().parents[2] / "build" / "top" / "programs"


@dataclass
class TbConfig:
    """Settings of one run. programs[n] is core n's program, or None for a
    core held idle."""
    programs: tuple = (None, None)
    seed: int = 1
    latency: int = 40
    stall: float = 0.3
    reorder: bool = True
    exclusive_monitor: bool = True
    exclusive_fail: float = 0.0
    mode: int = 0
    timeout_cycles: int = 400_000
    extra: dict = field(default_factory=dict)


def get_config():
    return ConfigDB().get(None, "", "CFG")


def run_seed(default=1):
    return int(os.environ.get("KUN_SEED", os.environ.get("COCOTB_RANDOM_SEED", default)))


# -----------------------------------------------------------------------------
# Clock and reset
# -----------------------------------------------------------------------------


async def start_clock(dut):
    cocotb.start_soon(Clock(dut.clk_i, CLOCK_PERIOD_PS, unit="ps").start())


async def start_in_reset(dut):
    """Lowers rst_ni, high from time zero, and then starts the clock. The
    falling edge runs the asynchronous reset of every flop before the first
    clock edge."""
    await Timer(1, unit="ps")
    dut.rst_ni.value = 0
    await Timer(1, unit="ps")
    await start_clock(dut)


async def assert_reset(dut):
    """Asserts rst_ni between clock edges, as an asynchronous reset may."""
    await FallingEdge(dut.clk_i)
    await Timer(CLOCK_PERIOD_PS // 4, unit="ps")
    dut.rst_ni.value = 0


async def release_reset(dut):
    """Releases rst_ni between edges and returns at the rising edge that
    ends the block's reset, so the next cycle is the first after reset."""
    await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 1
    for _ in range(SYNC_EDGES):
        await RisingEdge(dut.clk_i)


async def reset(dut, cycles=RESET_CYCLES):
    await assert_reset(dut)
    await ClockCycles(dut.clk_i, cycles)
    await release_reset(dut)


def drive_core_idle(dut, core):
    prefix = f"core{core}_"
    for name, value in (("retire_i", 0), ("dreq_valid_i", 0), ("dreq_i", 0), ("freq_valid_i", 0),
                        ("freq_i", 0), ("halt_ack_i", 1), ("inv_ack_i", 0)):
        getattr(dut, prefix + name).value = Immediate(value)


def drive_inputs_idle(dut):
    """Drives every input before the first evaluation, so that only the
    block's own state starts random. rst_ni starts high, and start_in_reset
    lowers it."""
    dut.rst_ni.value = Immediate(1)
    dut.clk_i.value = Immediate(0)
    dut.test_mode_i.value = Immediate(0)
    for core in range(2):
        drive_core_idle(dut, core)
    dut.irq0_i.value = Immediate(0)
    dut.irq1_i.value = Immediate(0)


# -----------------------------------------------------------------------------
# Idle core
# -----------------------------------------------------------------------------


class IdleCore(uvm_component):
    """A core that runs no program.

    It follows halt_req with halt_ack one cycle later, answers inv_req with
    an inv_ack pulse and records every restore-port event. After a resume
    it can fetch a list of lines, up to four at a time, from the first
    cycle on, to check that the port accepts requests at once. With
    acknowledge cleared it never raises halt_ack again once it falls, and
    with invalidate cleared it never answers inv_req.
    """

    def build_phase(self):
        self.dut = cocotb.top
        self.core = self.index
        self.fetch_lines = []
        self.acknowledge = True
        self.invalidate = True
        self.clear()

    def clear(self):
        self.events = []
        self.cycle = 0
        self.pc = None
        self.resume_cycle = None
        self.first_accept_cycle = None
        self.first_present_cycle = None
        self.lines = {}
        self.beats = {}
        self.free_ids = [0, 1, 2, 3]
        self.completed = []
        self.queue = []
        self.running = False
        self.errors = []

    def reset_inputs(self):
        prefix = f"core{self.core}_"
        getattr(self.dut, prefix + "freq_valid_i").value = 0
        getattr(self.dut, prefix + "freq_i").value = 0
        getattr(self.dut, prefix + "inv_ack_i").value = 0
        getattr(self.dut, prefix + "halt_ack_i").value = 1

    async def run_phase(self):
        dut = self.dut
        prefix = f"core{self.core}_"
        restore = getattr(dut, prefix + "restore_o")
        halt_ack = getattr(dut, prefix + "halt_ack_i")
        inv_ack = getattr(dut, prefix + "inv_ack_i")
        freq_valid = getattr(dut, prefix + "freq_valid_i")
        freq = getattr(dut, prefix + "freq_i")
        freq_ready = getattr(dut, prefix + "freq_ready_o")
        frsp = getattr(dut, prefix + "frsp_o")
        presenting = None
        previous_halt = 1
        while True:
            await RisingEdge(dut.clk_i)
            self.cycle += 1
            if not dut.rst_ni.value:
                presenting = None
                previous_halt = 1
                continue
            word = restore.value
            if not word.is_resolvable:
                self.errors.append(f"core{self.core} restore_o unknown at cycle {self.cycle}")
                continue
            fields = kt.RESTORE.unpack(int(word))
            halt = fields["halt_req"]
            inv_ack.value = fields["inv_req"] if self.invalidate else 0
            if fields["pc_load"]:
                self.pc = fields["pc"]
            if fields["pc_load"] or fields["inv_req"] or any(w["valid"] for w in fields["wr"]) \
                    or halt != previous_halt:
                self.events.append((self.cycle, fields))

            # Fetch handshake and response beats
            if presenting is not None and freq_ready.value:
                if self.first_accept_cycle is None:
                    self.first_accept_cycle = self.cycle
                presenting = None
            response = frsp.value
            if response.is_resolvable:
                beat = kt.FRSP.unpack(int(response))
                if beat["valid"]:
                    self._beat(beat)
            else:
                self.errors.append(f"core{self.core} frsp_o unknown at cycle {self.cycle}")

            if previous_halt and not halt:
                self.resume_cycle = self.cycle
                self.running = True
                self.queue = list(self.fetch_lines)
            if halt:
                self.running = False
            if presenting is None:
                freq_valid.value = 0
                if self.running and self.queue and self.free_ids:
                    ident = self.free_ids.pop(0)
                    line = self.queue.pop(0)
                    self.lines[ident] = line
                    self.beats[ident] = []
                    freq.value = kt.FREQ.pack(id=ident, addr=line)
                    freq_valid.value = 1
                    presenting = ident
                    if self.first_present_cycle is None:
                        self.first_present_cycle = self.cycle + 1
            halt_ack.value = halt if self.acknowledge else 0
            previous_halt = halt

    def _beat(self, beat):
        ident = beat["id"]
        if ident not in self.lines:
            self.errors.append(f"core{self.core} fetch beat for id {ident} with none outstanding")
            return
        self.beats[ident].append((beat["data"], beat["err"]))
        if beat["last"]:
            beats = self.beats.pop(ident)
            line = self.lines.pop(ident)
            self.completed.append((line, beats))
            self.free_ids.append(ident)


# -----------------------------------------------------------------------------
# AXI set: memory, device and two slave ports
# -----------------------------------------------------------------------------


class AxiSet(uvm_component):
    def build_phase(self):
        cfg = get_config()
        dut = cocotb.top
        self.device = Device(DEVICE_BASE, DEVICE_SIZE, name=f"device{self.index}")
        self.image = MemImage(f"set{self.index}", RAM_BASE, RAM_SIZE, device=self.device,
                              exclusive_monitor=cfg.exclusive_monitor,
                              exclusive_fail=cfg.exclusive_fail, seed=cfg.seed * 16 + self.index)
        fetch, data = AXI_PREFIXES[self.index]
        seed = cfg.seed * 16 + self.index * 2
        self.fetch = AxiSlavePort(dut, fetch, self.image, dut.clk_i, seed=seed,
                                  latency=cfg.latency, stall=cfg.stall, write=False,
                                  fetch=True, reorder=cfg.reorder)
        self.data = AxiSlavePort(dut, data, self.image, dut.clk_i, seed=seed + 1,
                                 latency=cfg.latency, stall=cfg.stall, write=True,
                                 reorder=cfg.reorder)

    def start(self):
        self.fetch.start()
        self.data.start()

    def reset(self):
        self.fetch.reset()
        self.data.reset()

    def protocol_errors(self):
        return self.fetch.protocol_errors + self.data.protocol_errors


# -----------------------------------------------------------------------------
# Program core
# -----------------------------------------------------------------------------


class ProgramCore(uvm_component):
    """Core model replaying one program's Spike trace on core port N."""

    def build_phase(self):
        from .core_model import CoreModel
        from .spike_trace import build_program, load_elf
        cfg = get_config()
        self.program = cfg.programs[self.index]
        self.elf, self.trace = build_program(self.program, out_dir=PROGRAM_DIR)
        self.entry, self.segments, self.symbols = load_elf(self.elf)
        device = [(DEVICE_BASE, DEVICE_BASE + DEVICE_SIZE - 1)]
        self.model = CoreModel(cocotb.top, self.index, self.trace, cocotb.top.clk_i,
                               device_ranges=device, name=f"core{self.index}:{self.program}")
        self.model.loads_past_drain = os.environ.get("KUN_PAST_DRAIN", "0") == "1"
        self.model.hold_at_halt = os.environ.get("KUN_HOLD_AT_HALT", "0") == "1"
        self.model.fetch_through_halt = os.environ.get("KUN_FETCH_THROUGH_HALT", "0") == "1"
        self.model.data_through_halt = os.environ.get("KUN_DATA_THROUGH_HALT", "0") == "1"

    def load(self, image):
        for addr, data in self.segments:
            image.load(addr, data)

    def reset_inputs(self):
        pass

    @property
    def errors(self):
        return self.model.errors

    async def run_phase(self):
        self.model.start()


# -----------------------------------------------------------------------------
# Store monitor and scoreboard
# -----------------------------------------------------------------------------


class StoreMonitor(uvm_component):
    """Feeds every store accepted on a core's data port, and every store
    write that completes on its AXI set, to a StoreScoreboard."""

    def build_phase(self):
        self.board = StoreScoreboard(f"stores{self.index}")

    def connect_phase(self):
        self.axi_set_component.data.on_write.append(self.axi_write)

    def axi_write(self, write):
        if write.awid == 0b1000:
            return
        for beat, (data, strb) in enumerate(write.data):
            if strb == 0:
                continue
            low = (strb & -strb).bit_length() - 1
            count = bin(strb).count("1")
            lane = (write.addr & ~7) + 8 * beat
            value = (data >> (8 * low)) & ((1 << (8 * count)) - 1)
            self.board.axi_write(lane + low, count, value)

    async def run_phase(self):
        dut = cocotb.top
        prefix = f"core{self.index}_"
        valid = getattr(dut, prefix + "dreq_valid_i")
        ready = getattr(dut, prefix + "dreq_ready_o")
        request = getattr(dut, prefix + "dreq_i")
        while True:
            await RisingEdge(dut.clk_i)
            if not dut.rst_ni.value:
                self.board.reset()
                continue
            if valid.value and ready.value:
                fields = kt.DREQ.unpack(int(request.value))
                if fields["op"] == kt.DOP_STORE:
                    self.board.retire(fields["addr"], fields["size"], fields["data"])


# -----------------------------------------------------------------------------
# Stall counters
# -----------------------------------------------------------------------------


class StallMonitor(uvm_component):
    """Feeds the ports of every cycle to a StallModel, which checks each
    read of the stall counters against the causes the ports allow."""

    def build_phase(self):
        self.model = StallModel(sb_entries=int(os.environ.get("KUN_SB_ENTRIES", 64)),
                                axi_outstanding=int(os.environ.get("KUN_AXI_OUTSTANDING", 16)))

    @property
    def errors(self):
        return self.model.errors

    async def run_phase(self):
        dut = cocotb.top
        op_low, op_width = kt.DREQ.offset("op")
        addr_low, addr_width = kt.DREQ.offset("addr")
        halt_low, _ = kt.RESTORE.offset("halt_req")
        drain_low, _ = kt.RESTORE.offset("halt_drain")
        op_mask, addr_mask = (1 << op_width) - 1, (1 << addr_width) - 1
        handles = {name: getattr(dut, name) for name in (
            "rst_ni", "core0_dreq_valid_i", "core0_dreq_ready_o", "core0_dreq_i", "core0_restore_o",
            "fault_o", "m0d_axi_awvalid_o", "m0d_axi_awready_i", "m0d_axi_awid_o",
            "m0d_axi_awlen_o", "m0d_axi_wvalid_o", "m0d_axi_wready_i", "m0d_axi_wlast_o",
            "m0d_axi_bvalid_i", "m0d_axi_bready_o", "m0d_axi_bid_i", "s_apb_psel_i",
            "s_apb_penable_i", "s_apb_pready_o", "s_apb_pwrite_i", "s_apb_paddr_i",
            "s_apb_pwdata_i", "s_apb_pstrb_i", "s_apb_prdata_o", "s_apb_pslverr_o")}

        def read(name):
            value = handles[name].value
            return int(value) if value.is_resolvable else 0

        model = self.model
        while True:
            await RisingEdge(dut.clk_i)
            sample = PortSample(rst_n=read("rst_ni"))
            if not sample.rst_n:
                model.sample(sample)
                continue
            sample.dreq_valid = read("core0_dreq_valid_i")
            sample.dreq_ready = read("core0_dreq_ready_o")
            if sample.dreq_valid:
                request = read("core0_dreq_i")
                sample.dreq_op = request >> op_low & op_mask
                sample.dreq_addr = request >> addr_low & addr_mask
            restore = read("core0_restore_o")
            sample.halt_req = restore >> halt_low & 1
            sample.halt_drain = restore >> drain_low & 1
            sample.fault = read("fault_o")
            sample.aw_valid = read("m0d_axi_awvalid_o")
            if sample.aw_valid:
                sample.aw_ready = read("m0d_axi_awready_i")
                sample.aw_id = read("m0d_axi_awid_o")
                sample.aw_len = read("m0d_axi_awlen_o")
            sample.w_valid = read("m0d_axi_wvalid_o")
            if sample.w_valid:
                sample.w_ready = read("m0d_axi_wready_i")
                sample.w_last = read("m0d_axi_wlast_o")
            sample.b_valid = read("m0d_axi_bvalid_i")
            if sample.b_valid:
                sample.b_ready = read("m0d_axi_bready_o")
                sample.b_id = read("m0d_axi_bid_i")
            if read("s_apb_psel_i") and read("s_apb_penable_i") and read("s_apb_pready_o"):
                sample.apb_done = 1
                sample.apb_write = read("s_apb_pwrite_i")
                sample.apb_addr = read("s_apb_paddr_i")
                sample.apb_wdata = read("s_apb_pwdata_i")
                sample.apb_strb = read("s_apb_pstrb_i")
                sample.apb_rdata = read("s_apb_prdata_o")
                sample.apb_error = read("s_apb_pslverr_o")
            model.sample(sample)


# -----------------------------------------------------------------------------
# Scoreboard
# -----------------------------------------------------------------------------


class SetScoreboard(uvm_component):
    """Final memory, write order and device reads of one AXI set against
    the reference model."""

    def build_phase(self):
        self.axi_set = None
        self.program = None
        self.failed_steps = ()
        self.errors = []

    def compare(self):
        errors = []
        if self.program is None:
            writes = performed_writes(self.axi_set.image.write_log)
            if writes:
                errors.append(f"set {self.index} idle but {len(writes)} writes performed")
            return errors
        model = SetModel(self.program.trace, self.program.segments, RAM_BASE, RAM_SIZE,
                         DEVICE_BASE, DEVICE_SIZE, self.failed_steps)
        image = self.axi_set.image
        errors += [f"set {self.index} memory {e}" for e in model.compare_ram(image.ram)[:10]]
        errors += [f"set {self.index} order {e}" for e in model.compare_write_order(image.write_log)]
        errors += [f"set {self.index} {e}" for e in model.unexpected_writes(image.write_log)[:10]]
        expected_reads = model.device_reads()
        observed_reads = dict(self.axi_set.device.read_counts)
        if expected_reads != observed_reads:
            errors.append(f"set {self.index} device reads expected {expected_reads} "
                          f"got {observed_reads}")
        return errors


# -----------------------------------------------------------------------------
# Environment and base test
# -----------------------------------------------------------------------------


class KunEnv(uvm_env):
    def build_phase(self):
        cfg = get_config()
        self.dut = cocotb.top
        self.regs = RegModel()
        self.sets = []
        self.cores = []
        self.boards = []
        self.store_monitors = []
        for index in range(2):
            axi_set = AxiSet(f"set{index}", self)
            axi_set.index = index
            self.sets.append(axi_set)
            if cfg.programs[index] is None:
                core = IdleCore(f"core{index}", self)
            else:
                core = ProgramCore(f"core{index}", self)
            core.index = index
            self.cores.append(core)
            board = SetScoreboard(f"board{index}", self)
            board.index = index
            self.boards.append(board)
            monitor = StoreMonitor(f"store_monitor{index}", self)
            monitor.index = index
            monitor.axi_set_component = axi_set
            self.store_monitors.append(monitor)
        self.stall_monitor = StallMonitor("stall_monitor", self)
        self.cover = CoverCollector("cover", self)
        self.cover.period = CLOCK_PERIOD_PS
        self.apb = None

    def connect_phase(self):
        for index in range(2):
            self.boards[index].axi_set = self.sets[index]
            core = self.cores[index]
            self.boards[index].program = core if isinstance(core, ProgramCore) else None
            if isinstance(core, ProgramCore):
                core.load(self.sets[index].image)
        self.cover.connect(self.sets)
        self.apb = ApbDriver(self.dut, self.dut.clk_i)

    def protocol_errors(self):
        errors = []
        for axi_set in self.sets:
            errors += axi_set.protocol_errors()[:20]
        for monitor in self.store_monitors:
            errors += monitor.board.errors[:10]
        errors += self.stall_monitor.errors[:4]
        return errors


class KunTest(uvm_test):
    """Starts clock, models and reset. Subclasses give body() and may add
    checks in extra_checks()."""

    config = TbConfig()

    def build_phase(self):
        cfg = self.make_config()
        ConfigDB().set(None, "*", "CFG", cfg)
        self.cfg = cfg
        self.random = random.Random(cfg.seed)
        drive_inputs_idle(cocotb.top)
        self.env = KunEnv("env", self)
        self.errors = []

    def make_config(self):
        return TbConfig(seed=run_seed())

    async def run_phase(self):
        self.raise_objection()
        dut = cocotb.top
        await start_in_reset(dut)
        for axi_set in self.env.sets:
            axi_set.start()
        await ClockCycles(dut.clk_i, 2)
        await reset(dut)
        try:
            await self.body()
        finally:
            self.drop_objection()

    async def body(self):
        pass

    def extra_checks(self):
        return []

    def check_phase(self):
        errors = list(self.errors)
        errors += self.env.protocol_errors()
        errors += self.extra_checks()
        if errors:
            raise AssertionError("\n".join(errors[:40]))

    # Common steps

    async def program_device_range(self):
        apb = self.env.apb
        await apb.write_reg("DEV0_BASE_LO", DEVICE_BASE & 0xFFFF_FFFF)
        await apb.write_reg("DEV0_BASE_HI", (DEVICE_BASE >> 32) | 1 << 31)
        limit = DEVICE_BASE + DEVICE_SIZE - 1
        await apb.write_reg("DEV0_LIMIT_LO", limit & 0xFFFF_FFFF)
        await apb.write_reg("DEV0_LIMIT_HI", limit >> 32)
        for name in ("DEV0_BASE_LO", "DEV0_BASE_HI", "DEV0_LIMIT_LO", "DEV0_LIMIT_HI"):
            self.env.regs.write(self._offset(name), await apb.read_reg(name))

    @staticmethod
    def _offset(name):
        from .ref_model import REG_BY_NAME
        return REG_BY_NAME[name].offset

    async def start_split(self, pcs=(RAM_BASE, RAM_BASE)):
        apb = self.env.apb
        regs = self.env.regs
        for core, pc in enumerate(pcs):
            await apb.write_pc(f"SPLIT_PC{core}", pc)
            regs.write(self._offset(f"SPLIT_PC{core}_LO"), pc & 0xFFFF_FFFF)
            regs.write(self._offset(f"SPLIT_PC{core}_HI"), pc >> 32)
        await apb.write_reg("MODE", 0)
        await apb.write_reg("CTRL", 1)
        regs.write(self._offset("CTRL"), 1)

    async def wait_running(self, limit=2000):
        for _ in range(limit):
            status = await self.env.apb.read_reg("STATUS")
            if status & (1 << 3) and not status & (1 << 2):
                return status
        raise AssertionError(f"STATUS.RUNNING not set within {limit} reads")

    def program_cores(self):
        return [core for core in self.env.cores if isinstance(core, ProgramCore)]

    async def run_programs(self, timeout_cycles=None):
        """Starts split mode at each program's entry and waits until every
        program has finished and every write has its response."""
        dut = cocotb.top
        timeout_cycles = timeout_cycles or self.cfg.timeout_cycles
        pcs = [core.entry if isinstance(core, ProgramCore) else RAM_BASE
               for core in self.env.cores]
        await self.program_device_range()
        await self.start_split(tuple(pcs))
        await self.wait_running()
        cores = self.program_cores()
        waited = 0
        while not all(core.model.done for core in cores):
            await ClockCycles(dut.clk_i, 100)
            waited += 100
            if waited >= timeout_cycles:
                stuck = [f"{core.program} at step {core.model.position} of {len(core.trace)}"
                         for core in cores if not core.model.done]
                self.errors.append(f"programs not finished after {waited} cycles: {stuck}")
                return False
            if any(core.model.errors for core in cores):
                await ClockCycles(dut.clk_i, 20)
                return False
        await self.wait_axi_idle()
        return True

    async def wait_axi_idle(self, limit=5000):
        dut = cocotb.top
        for _ in range(limit):
            await RisingEdge(dut.clk_i)
            if all(axi_set.data.outstanding_writes == 0 and axi_set.data.outstanding_reads == 0
                   and axi_set.fetch.outstanding_reads == 0 for axi_set in self.env.sets):
                break
        await ClockCycles(dut.clk_i, 50)

    def program_errors(self):
        errors = []
        for monitor in self.env.store_monitors:
            errors += monitor.board.check_drained()
        for core in self.env.cores:
            errors += [f"core{core.index}: {e}" for e in core.errors[:10]]
        for board in self.env.boards:
            errors += board.compare()
        return errors

    async def watch_fault_pair(self, expected=FAULT_HEALTHY):
        dut = cocotb.top
        while True:
            await RisingEdge(dut.clk_i)
            value = dut.fault_o.value
            if not value.is_resolvable or int(value) != expected:
                self.errors.append(f"fault_o {value} at {get_sim_time('ns')} ns, "
                                   f"expected {expected:02b}")
                return
