# =============================================================================
# cocotb_targets.py
# Stall and undo-bank figures of error-free mode 2 runs
# =============================================================================

import json
import os
from array import array
from collections import deque
from pathlib import Path

import cocotb
import pyuvm

from cocotb.triggers import ClockCycles, First, RisingEdge

from cocotb_lockstep import PROGRAM_CYCLES, LockProgram, env_float, env_int
from dv.tb import kun_types as kt
from dv.tb.axi_mem import DEVICE_BASE, DEVICE_SIZE, RAM_BASE
from dv.tb.core_model import RUNNING
from dv.tb.env import CLOCK_PERIOD_PS, KunTest, TbConfig, run_seed
from dv.tb.lockstep import plain_stores
from dv.tb.ref_model import (CTRL_CNT_CLR, FAULT_HEALTHY, MODE_ROLLBACK, MODE_SPLIT, REG_BY_NAME,
                             STALL_BUS, STALL_CAUSES, STATUS_MODE)

TARGETS_FILE = "targets.json"

# Limits of the targets, as fractions
STALL_LIMIT = 0.03
BANK_OUT_LIMIT = 0.70

# The targets are given for the testbench memory at 40 cycles of latency
LATENCY = 40

BANKS = 8

# Undo bank power port, kun_pwr_e per slot, slot s at [2s+1:2s]
BANK_PORT = "undo_pwr_o"
PWR_OFF, PWR_RETENTION, PWR_ACTIVE = 0, 1, 2
PWR_BITS = 2
PWR_MASK = (1 << PWR_BITS) - 1

# CNT_BANK has no latency in the Interface specification, so the port's
# count is matched to it at any one pair of lags within this range, taken
# at the clear and at the reads
BANK_LAGS = range(-8, 9)

# The port gives each bank's supply, which reaches active this many cycles
# before the bank's state that CNT_BANK counts (Interface, section 2.1)
SUPPLY_LEAD = 4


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
# Port accounts
# -----------------------------------------------------------------------------

CLASSES = ("load", "device_load", "amo", "lr", "sc", "fence", "store", "device_store", "fetch")
DRAIN_CLASSES = ("device_load", "amo", "lr", "sc", "fence")
ATOMIC_ID = 0b1000
AXI_OUTSTANDING = 16
FIGURES = ("count", "to_response", "with_ar", "to_ar", "ar_to_data", "data_to_response",
           "held", "retire_wait")


def request_class(op, addr):
    device = DEVICE_BASE <= addr < DEVICE_BASE + DEVICE_SIZE
    if op == kt.DOP_STORE:
        return "device_store" if device else "store"
    if op == kt.DOP_LOAD:
        return "device_load" if device else "load"
    return {kt.DOP_AMO: "amo", kt.DOP_LR: "lr", kt.DOP_SC: "sc"}.get(op, "fence")


class Access:
    __slots__ = ("kind", "start", "ar", "data")

    def __init__(self, kind, start):
        self.kind = kind
        self.start = start
        self.ar = None
        self.data = None


class PortAccounts:
    """Sums per request class over the accesses of core 0 and its AXI set,
    from the port handshakes of every cycle between start() and stop().

    count             accesses whose response (or last fetch beat) arrived
    to_response       handshake to response
    with_ar, to_ar    accesses with an AR, and handshake to that AR
    ar_to_data        AR to the last R beat of the same ID
    data_to_response  last R beat to the response at the port
    held              cycles the class was presented with ready low
    retire_wait       cycles the core model retired nothing because the
                      step at its head waited for this class (a data
                      response, a fetched line or a store transfer)

    Store writes (AWID 0) are summed apart: bursts, beats, AW to B, and
    the cycles with AXI_OUTSTANDING writes of any ID outstanding. The
    cycles in which a store is held at the port are split by what the data
    master does: a W beat, AW valid with no beat, writes waiting for B, or
    nothing.

    A normal load is matched to the AR of its ID. Drain points that read
    on AXI use ID 1000, one at a time, and take the first such AR after
    their handshake.
    """

    def __init__(self, dut, model):
        self.dut = dut
        self.model = model
        self.sums = {kind: dict.fromkeys(FIGURES, 0) for kind in CLASSES}
        self.writes = dict.fromkeys(("bursts", "beats", "aw_to_b", "at_limit", "w_beats",
                                     "held_w", "held_aw", "held_b", "held_idle"), 0)
        self.write_limit = int(os.environ.get("KUN_AXI_OUTSTANDING", AXI_OUTSTANDING))
        self.cycles = 0
        self.active = False
        self.task = None
        self.blocked_start = dict(model.stalls)
        self.blocked_end = None
        self.wrap_retire()

    def wrap_retire(self):
        model = self.model
        retire = model._retire

        def counted():
            lanes = retire()
            if self.active and not lanes and model.state == RUNNING and model.blocked:
                self.retire_wait(model.blocked, model._step())
            return lanes
        model._retire = counted

    def retire_wait(self, reason, step):
        if reason == "wait_fetch" or step is None or step.access is None:
            kind = "fetch"
        else:
            kind = request_class(step.access.op, step.access.addr)
        self.sums[kind]["retire_wait"] += 1

    def start(self):
        self.active = True
        self.blocked_start = dict(self.model.stalls)
        self.task = cocotb.start_soon(self.run())

    def stop(self):
        self.active = False
        self.blocked_end = dict(self.model.stalls)
        if self.task is not None:
            self.task.cancel()

    def figures(self):
        end = self.blocked_end or self.model.stalls
        return {"cycles": self.cycles, "classes": self.sums, "writes": self.writes,
                "core_stalls": {key: end[key] - self.blocked_start.get(key, 0) for key in end}}

    def finish(self, access, cycle):
        sums = self.sums[access.kind]
        sums["count"] += 1
        sums["to_response"] += cycle - access.start
        if access.ar is not None:
            sums["with_ar"] += 1
            sums["to_ar"] += access.ar - access.start
            if access.data is not None:
                sums["ar_to_data"] += access.data - access.ar
                sums["data_to_response"] += cycle - access.data

    async def run(self):
        dut = self.dut
        names = ("core0_dreq_valid_i", "core0_dreq_ready_o", "core0_dreq_i", "core0_drsp_o",
                 "core0_freq_valid_i", "core0_freq_ready_o", "core0_freq_i", "core0_frsp_o",
                 "m0d_axi_arvalid_o", "m0d_axi_arready_i", "m0d_axi_arid_o",
                 "m0d_axi_rvalid_i", "m0d_axi_rready_o", "m0d_axi_rid_i", "m0d_axi_rlast_i",
                 "m0f_axi_arvalid_o", "m0f_axi_arready_i", "m0f_axi_arid_o",
                 "m0f_axi_rvalid_i", "m0f_axi_rready_o", "m0f_axi_rid_i", "m0f_axi_rlast_i",
                 "m0d_axi_awvalid_o", "m0d_axi_awready_i", "m0d_axi_awid_o", "m0d_axi_awlen_o",
                 "m0d_axi_bvalid_i", "m0d_axi_bready_o", "m0d_axi_bid_i",
                 "m0d_axi_wvalid_o", "m0d_axi_wready_i")
        handles = {name: getattr(dut, name) for name in names}

        def read(name):
            value = handles[name].value
            return int(value) if value.is_resolvable else 0

        # Field positions, so that only the bits used are taken each cycle
        def field(struct, name):
            low, width = struct.offset(name)
            return low, (1 << width) - 1
        request_op, request_id = field(kt.DREQ, "op"), field(kt.DREQ, "id")
        request_addr = field(kt.DREQ, "addr")
        response_valid, response_id = field(kt.DRSP, "valid"), field(kt.DRSP, "id")
        fetch_id = field(kt.FREQ, "id")
        beat_valid, beat_id, beat_last = (field(kt.FRSP, "valid"), field(kt.FRSP, "id"),
                                          field(kt.FRSP, "last"))

        def take(value, position):
            return value >> position[0] & position[1]

        data_out, fetch_out = {}, {}
        by_id, atomic, fetch_by_id = {}, [], {}
        writes, store_writes = 0, deque()
        while True:
            await RisingEdge(dut.clk_i)
            self.cycles += 1
            cycle = self.cycles

            # Data port
            held_store = False
            if read("core0_dreq_valid_i"):
                request = read("core0_dreq_i")
                kind = request_class(take(request, request_op), take(request, request_addr))
                ident = take(request, request_id)
                if not read("core0_dreq_ready_o"):
                    self.sums[kind]["held"] += 1
                    held_store = kind == "store"
                elif kind in ("store", "device_store"):
                    self.sums[kind]["count"] += 1
                else:
                    access = Access(kind, cycle)
                    data_out[ident] = access
                    if kind in ("load", "device_load"):
                        by_id[ident] = access
                    if kind in ("device_load", "amo", "lr"):
                        atomic.append(access)
            response = read("core0_drsp_o")
            ident = take(response, response_id)
            if take(response, response_valid) and ident in data_out:
                access = data_out.pop(ident)
                self.finish(access, cycle)
                if by_id.get(ident) is access:
                    del by_id[ident]
                if access in atomic:
                    atomic.remove(access)

            # Data master reads
            if read("m0d_axi_arvalid_o") and read("m0d_axi_arready_i"):
                ident = read("m0d_axi_arid_o")
                if ident & ATOMIC_ID:
                    access = next((item for item in atomic if item.ar is None), None)
                else:
                    access = by_id.get(ident)
                    if access is not None and access.ar is not None:
                        access = None
                if access is not None:
                    access.ar = cycle
            if read("m0d_axi_rvalid_i") and read("m0d_axi_rready_o") and read("m0d_axi_rlast_i"):
                ident = read("m0d_axi_rid_i")
                if ident & ATOMIC_ID:
                    access = next((item for item in atomic if item.ar is not None), None)
                else:
                    access = by_id.get(ident)
                if access is not None and access.ar is not None:
                    access.data = cycle

            # Fetch port and fetch master
            if read("core0_freq_valid_i"):
                if read("core0_freq_ready_o"):
                    ident = take(read("core0_freq_i"), fetch_id)
                    fetch_out[ident] = fetch_by_id[ident] = Access("fetch", cycle)
                else:
                    self.sums["fetch"]["held"] += 1
            if read("m0f_axi_arvalid_o") and read("m0f_axi_arready_i"):
                access = fetch_by_id.pop(read("m0f_axi_arid_o") & 0x3, None)
                if access is not None:
                    access.ar = cycle
            if read("m0f_axi_rvalid_i") and read("m0f_axi_rready_o") and read("m0f_axi_rlast_i"):
                access = fetch_out.get(read("m0f_axi_rid_i") & 0x3)
                if access is not None and access.ar is not None:
                    access.data = cycle
            beat = read("core0_frsp_o")
            ident = take(beat, beat_id)
            if take(beat, beat_valid) and take(beat, beat_last) and ident in fetch_out:
                self.finish(fetch_out.pop(ident), cycle)

            # Store writes of the data master, and what the drain does while
            # a store is held at the port
            drain = self.writes
            if writes >= self.write_limit:
                drain["at_limit"] += 1
            w_beat = read("m0d_axi_wvalid_o") and read("m0d_axi_wready_i")
            drain["w_beats"] += w_beat
            if held_store:
                if w_beat:
                    drain["held_w"] += 1
                elif read("m0d_axi_awvalid_o"):
                    drain["held_aw"] += 1
                elif writes:
                    drain["held_b"] += 1
                else:
                    drain["held_idle"] += 1
            if read("m0d_axi_awvalid_o") and read("m0d_axi_awready_i"):
                writes += 1
                if read("m0d_axi_awid_o") == 0:
                    drain["bursts"] += 1
                    drain["beats"] += read("m0d_axi_awlen_o") + 1
                    store_writes.append(cycle)
            if read("m0d_axi_bvalid_i") and read("m0d_axi_bready_o"):
                writes -= 1
                if read("m0d_axi_bid_i") == 0 and store_writes:
                    drain["aw_to_b"] += cycle - store_writes.popleft()


# -----------------------------------------------------------------------------
# Undo bank power port
# -----------------------------------------------------------------------------


def bank_port(dut):
    """The undo_pwr_o handle, or None and the reason it cannot be read."""
    try:
        handle = getattr(dut, BANK_PORT)
    except AttributeError:
        return None, f"the top level has no {BANK_PORT} port"
    if len(handle) != BANKS * PWR_BITS:
        return None, (f"{BANK_PORT} has {len(handle)} bits or elements, not the {BANKS * PWR_BITS} "
                      f"bits of {BANKS} packed kun_pwr_e")
    return handle, None


def slot_states(value):
    return [value >> PWR_BITS * slot & PWR_MASK for slot in range(BANKS)]


class BankPort:
    """The power state of every undo bank at undo_pwr_o, kept as the cycles
    in which the port changes, and the cycles in which the APB transfers
    that clear and read the counters enter their ACCESS phase. Cycles are
    numbered from 1 at the first rising edge seen."""

    def __init__(self, dut):
        self.dut = dut
        self.port, self.problem = bank_port(dut)
        self.cycle = 0
        self.changes = []
        self.clear = None
        self.reads = {}
        if self.port is not None:
            cocotb.start_soon(self.run())

    async def run(self):
        dut = self.dut
        names = ("s_apb_psel_i", "s_apb_penable_i", "s_apb_pwrite_i", "s_apb_paddr_i",
                 "s_apb_pwdata_i")
        handles = {name: getattr(dut, name) for name in names}

        def read(name):
            value = handles[name].value
            return int(value) if value.is_resolvable else 0

        ctrl = REG_BY_NAME["CTRL"].offset
        last = -1
        in_access = False
        while True:
            await RisingEdge(dut.clk_i)
            self.cycle += 1

            # Bank states, unknown as None
            value = self.port.value
            value = int(value) if value.is_resolvable else None
            if value != last:
                self.changes.append((self.cycle, value))
                last = value

            # First ACCESS cycle of each APB transfer
            access = read("s_apb_psel_i") and read("s_apb_penable_i")
            if access and not in_access:
                address = read("s_apb_paddr_i")
                if not read("s_apb_pwrite_i"):
                    self.reads[address] = self.cycle
                elif address == ctrl and read("s_apb_pwdata_i") & CTRL_CNT_CLR:
                    self.clear = self.cycle
            in_access = access

    def running_counts(self):
        """Per slot, the active and off cycles up to each cycle, and the
        unknown cycles, each indexed by cycle from 0."""
        active = [array("L", [0]) for _ in range(BANKS)]
        off = [array("L", [0]) for _ in range(BANKS)]
        unknown = array("L", [0])
        ends = [cycle for cycle, _ in self.changes[1:]] + [self.cycle + 1]
        for (start, value), end in zip(self.changes, ends):
            states = slot_states(value) if value is not None else [None] * BANKS
            for slot, state in enumerate(states):
                for series, wanted in ((active[slot], PWR_ACTIVE), (off[slot], PWR_OFF)):
                    step = int(state == wanted)
                    base = series[-1]
                    series.extend(base + step * (n + 1) for n in range(end - start))
            base = unknown[-1]
            unknown.extend(base + int(value is None) * (n + 1) for n in range(end - start))
        return active, off, unknown

    def rises(self, slot, start, end):
        """Rises of the slot's supply to active from start to end."""
        found = 0
        previous = None
        for cycle, value in self.changes:
            state = slot_states(value)[slot] if value is not None else None
            if start <= cycle <= end and state == PWR_ACTIVE and previous != PWR_ACTIVE:
                found += 1
            previous = state
        return found

    def matching_lags(self, active, counts, clear, reads):
        """Every pair of lags, at the clear and at the reads, at which every
        slot's CNT_BANK value is at most its active supply cycles at the port
        and at least those less SUPPLY_LEAD for each rise to active."""
        last = len(active[0]) - 1
        pairs = []
        for clear_lag in BANK_LAGS:
            for read_lag in BANK_LAGS:
                start = clear + clear_lag
                ends = [cycle + read_lag for cycle in reads]
                if start < 0 or max(ends) > last:
                    continue
                if all(active[slot][end] - active[slot][start]
                       - SUPPLY_LEAD * (self.rises(slot, start, end) + 1)
                       <= counts[slot] <= active[slot][end] - active[slot][start]
                       for slot, end in enumerate(ends)):
                    pairs.append([clear_lag, read_lag])
        return pairs

    def figures(self, counts):
        """Bank-cycles by state from the clear to the read of CNT_CYCLES, and
        the check of CNT_BANK0 to CNT_BANK7 against the port."""
        if self.port is None:
            return {"port": False, "problem": self.problem}
        cycles_read = self.reads.get(REG_BY_NAME["CNT_CYCLES"].offset)
        bank_reads = [self.reads.get(REG_BY_NAME[f"CNT_BANK{slot}"].offset)
                      for slot in range(BANKS)]
        if not self.changes or self.clear is None or cycles_read is None or None in bank_reads:
            return {"port": True, "window": None}
        active, off, unknown = self.running_counts()
        start, end = self.clear, cycles_read
        span = end - start
        active_cycles = [active[slot][end] - active[slot][start] for slot in range(BANKS)]
        return {
            "port": True,
            "window": [start, end],
            "active": active_cycles,
            "off": [off[slot][end] - off[slot][start] for slot in range(BANKS)],
            "unknown": unknown[end] - unknown[start],
            "out_share": 1 - sum(active_cycles) / (BANKS * span) if span else None,
            "lags": self.matching_lags(active, counts, start, bank_reads),
            "at_reads": [active[slot][read] - active[slot][start]
                         for slot, read in enumerate(bank_reads)],
        }


class SplitBanks:
    """Cycles in which a slot of undo_pwr_o is not off, from the end of reset
    to report(), for the split-mode program runs."""

    def __init__(self, dut):
        self.dut = dut
        self.port, self.problem = bank_port(dut)
        self.cycles = 0
        self.not_off = [0] * BANKS
        self.first = None
        if self.port is not None:
            cocotb.start_soon(self.run())

    async def run(self):
        while True:
            await RisingEdge(self.dut.clk_i)
            self.cycles += 1
            value = self.port.value
            if value.is_resolvable and not int(value):
                continue
            states = slot_states(int(value)) if value.is_resolvable else [None] * BANKS
            for slot, state in enumerate(states):
                if state != PWR_OFF:
                    self.not_off[slot] += 1
            if self.first is None:
                self.first = (self.cycles, str(value))

    def report(self):
        if self.port is None:
            text = f"{self.problem}, off state not checked"
        else:
            text = f"{self.cycles} cycles, cycles not off by slot {self.not_off}"
            if self.first is not None:
                text += f", first in cycle {self.first[0]} ({BANK_PORT} {self.first[1]})"
        cocotb.top._log.info(f"BANKS split mode: {text}")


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
    every cause but STALL_BUS must stay at or below 3% of CNT_CYCLES. The
    undo banks must be out of the active state at undo_pwr_o for at least
    70% of the bank-cycles from the clear to the read of CNT_CYCLES, and
    each CNT_BANK value must equal its slot's active cycles at the port.
    The run is then checked as LockProgram checks it. The share that the
    subsystem adds over the split-mode run is judged by test_targets.py."""

    async def body(self):
        self.setup()
        self.accounts = PortAccounts(cocotb.top, self.lead)
        self.banks = BankPort(cocotb.top)
        await self.start_lockstep()
        await self.write("CTRL", CTRL_CNT_CLR)
        self.accounts.start()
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
        self.accounts.stop()
        return await self.figures()

    async def figures(self):
        """CNT_CYCLES is read first, in the cycle after both models finish.
        The finished models hold no request, so no stall cycle is added in
        the later reads. The port's bank figure ends at the CNT_CYCLES read,
        and each CNT_BANK value is set against the port up to its own read."""
        cycles = await self.read("CNT_CYCLES")
        stalls = [await self.read(f"CNT_STALL{k}") for k in range(len(STALL_CAUSES))]
        banks = [await self.read(f"CNT_BANK{s}") for s in range(BANKS)]
        await ClockCycles(cocotb.top.clk_i, max(BANK_LAGS) + 1)
        port = self.banks.figures(banks)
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
            "bank_out_share": port.get("out_share"),
            "bank_out_share_registers": 1 - sum(banks) / (BANKS * cycles) if cycles else None,
            "bank_port": port,
            "model_bounds": stall_bounds(self.env),
            "accounts": self.accounts.figures(),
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
        self.env.logger.info(f"TARGET {label}: {cycles} cycles, stall share by cause {shares}; "
                             f"every cause but BUS {100 * stall:.2f}% (limit "
                             f"{100 * STALL_LIMIT:.0f}%); reference model bounds "
                             f"{figures['model_bounds']}")
        if stall > STALL_LIMIT:
            self.errors.append(f"stall cycles of every cause but BUS are {100 * stall:.2f}% of "
                               f"{cycles} cycles, above {100 * STALL_LIMIT:.0f}% ({shares})")
        self.check_banks(label, figures)

    def check_banks(self, label, figures):
        port = figures["bank_port"]
        registers = figures["banks"]
        self.env.logger.info(f"TARGET {label}: CNT_BANK0-7 {registers}, out of the active "
                             f"state {100 * figures['bank_out_share_registers']:.2f}% by the "
                             f"registers")
        if not port["port"]:
            self.errors.append(f"{port['problem']}, so the undo bank figure and its check "
                               f"against CNT_BANK0 to CNT_BANK7 were not run")
            return
        if port["window"] is None or port["out_share"] is None:
            self.errors.append(f"the counter clear or reads were not seen on APB, so the undo "
                               f"bank figure was not measured at {BANK_PORT}")
            return
        out = port["out_share"]
        start, end = port["window"]
        self.env.logger.info(f"TARGET {label}: {BANK_PORT} from cycle {start} to {end}, active "
                             f"cycles {port['active']}, off cycles {port['off']}, out of the "
                             f"active state {100 * out:.2f}% of bank-cycles (limit "
                             f"{100 * BANK_OUT_LIMIT:.0f}%), CNT_BANK within the supply's "
                             f"lead of the port at lags {port['lags']}")
        if port["unknown"]:
            self.errors.append(f"{BANK_PORT} unknown in {port['unknown']} cycles of the run")
        if not port["lags"]:
            self.errors.append(f"CNT_BANK0-7 {registers} are not within the supply's lead of "
                               f"the active cycles at {BANK_PORT} up to each read, "
                               f"{port['at_reads']}, at every lag from {BANK_LAGS.start} to "
                               f"{BANK_LAGS.stop - 1} cycles")
        if out < BANK_OUT_LIMIT:
            self.errors.append(f"undo banks out of the active state at {BANK_PORT} for "
                               f"{100 * out:.2f}% of bank-cycles, below "
                               f"{100 * BANK_OUT_LIMIT:.0f}%")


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
        accounts = PortAccounts(cocotb.top, core.model)
        await self.wait_running()
        await apb.write_reg("CTRL", CTRL_CNT_CLR)
        accounts.start()
        finished = await self.wait_program(core.model)
        accounts.stop()
        cycles = await apb.read_reg("CNT_CYCLES")
        stalls = [await apb.read_reg(f"CNT_STALL{k}") for k in range(len(STALL_CAUSES))]
        write_figures({
            "mode": MODE_SPLIT,
            "program": self.cfg.programs[0],
            "seed": self.cfg.seed,
            "cycles": cycles if finished else None,
            "stalls": stalls,
            "model_bounds": stall_bounds(self.env),
            "accounts": accounts.figures(),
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
