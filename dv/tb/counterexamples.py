# =============================================================================
# counterexamples.py
# Transient faults and rollback watchers for directed tests
# =============================================================================

from collections import deque

import cocotb
from cocotb.triggers import RisingEdge

from . import kun_types as kt
from .axi_mem import DEVICE_BASE, DEVICE_SIZE, RAM_BASE, RAM_SIZE
from .lockstep import DREQ_OP, RESTORE_DRAIN, RESTORE_HALT, RSP_VALID, _fmt
from .ref_model import RESP_EXOKAY, RESP_OKAY, SetModel

ATOMIC_ID = 0b1000

# The restored mcycle is checked against the cycles since lockstep entry
# with this slack, for the mirror's own pipeline and the write's place in
# the walk.
MCYCLE_SLACK = 8


# -----------------------------------------------------------------------------
# One-shot faults on a core model's ports
# -----------------------------------------------------------------------------


class TransientFault:
    """One fault on what a core model drives, fired once.

    The Injector of the lockstep checks matches a request by its step,
    so a re-executed request would be corrupted again after a rollback.
    These faults fire in exactly one cycle and then stay off.
    """

    def __init__(self, model, now):
        self.model = model
        self.now = now
        self.fired_cycle = None
        self.fired_position = None
        self.description = None
        self._drive = model._drive

    def _mark(self, text):
        self.fired_cycle = self.now()
        self.fired_position = self.model.position
        self.description = text

    def spurious_fetch(self, when):
        """A fetch request valid for one cycle in the first cycle in which
        when() holds and the core presents no fetch of its own. The other
        core presents none, so the fetch compare fails on the valid bit."""
        model = self.model

        def drive(lanes):
            self._drive(lanes)
            if self.fired_cycle is not None or model.fetch_req is not None or not when():
                return
            busy = set(model.fetch_out)
            free = [ident for ident in range(kt.MAX_FETCHES) if ident not in busy]
            if not free:
                return
            line = model.trace.pc_at(min(model.position, len(model.trace.steps) - 1)) \
                & ~(kt.LINE_BYTES - 1)
            model.freq_valid_i.value = 1
            model.freq_i.value = kt.FREQ.pack({"id": free[-1], "addr": line})
            self._mark(f"spurious fetch of line {line:#x} id {free[-1]} at step {model.position}")
        model._drive = drive

    def dreq_field(self, step, name, mask):
        """Flips mask in one field of the data request of step, in the first
        cycle it is presented."""
        model = self.model

        def hook(fields, cycle):
            if self.fired_cycle is None and model.dreq_step is not None \
                    and model.base + model.dreq_step == step:
                old = fields[name]
                fields[name] = old ^ mask
                self._mark(f"data request of step {step}: {name} {old:#x} -> {fields[name]:#x}")
            return fields
        model.dreq_hook = hook

    def record_flip(self, step, name="wdata", bit=0):
        """Flips one bit of the last record of step, once."""
        model = self.model
        record = model._record

        def flipped(step_object, rec):
            fields = record(step_object, rec)
            if step_object.index == step and rec.last and self.fired_cycle is None:
                fields[name] ^= 1 << bit
                self._mark(f"record of step {step}: {name} bit {bit} flipped")
            return fields
        model._record = flipped


# -----------------------------------------------------------------------------
# Rollback watcher
# -----------------------------------------------------------------------------


class Rollback:
    """One halt of the leading core and what the restore ports carried in
    it, per core. Cycles are the watcher's."""

    def __init__(self, halt_cycle, drain):
        self.halt_cycle = halt_cycle
        self.drain = drain
        self.minstret = None
        self.mcycle = None
        self.mcycle_cycle = None
        self.pc = None
        self.position = None
        self.first_write_cycle = None
        self.last_write_cycle = None
        self.drain_at_write = None
        self.resume_cycle = None
        self.first_fetch_cycle = None
        self.wait_cycles = []
        self.ready_cycles = []
        self.acknowledged = False
        self.halted_cycles = None
        self.writes = ([], [])
        self.pc_loads = ([], [])
        self.inv_reqs = ([], [])
        self.inv_acks = ([], [])

    @property
    def entry(self):
        """Lockstep entry: the reset halt, or a draining halt whose drain
        stays set through the writes."""
        return self.halt_cycle == 0 or bool(self.drain_at_write)

    @property
    def axi_wait_cycles(self):
        return len(self.wait_cycles)

    def recovery_from(self, detection):
        """Detection to the first fetch after the resume, less the cycles
        spent waiting for AXI responses after detection."""
        if self.first_fetch_cycle is None:
            return None
        waits = sum(1 for cycle in self.wait_cycles if cycle >= detection)
        return self.first_fetch_cycle - detection - waits

    @property
    def recovery(self):
        """Detection is taken as two cycles before the halt, the latest the
        specification allows."""
        return self.recovery_from(self.halt_cycle - 2)


class RollbackWatch:
    """Follows the restore ports and the AXI set 0 masters every cycle.

    It records each halt of the leading core with the restore traffic of
    both cores, the stores each core presented, and the atomic and device
    accesses on set 0, for the tests to time their stimulus by. The
    sequence itself is checked by the rollback monitor and the core models.
    The restored mcycle is checked here against the counter mirror's rule.
    """

    def __init__(self, dut, models, stores):
        self.dut = dut
        self.models = models
        self.stores = stores
        self.cycle = 0
        self.halts = [Rollback(0, 0)]
        self.errors = []
        self.presented = ([], [])
        self.reads_open = {}
        self.fetches_open = 0
        self.atomic_reads = []
        self.atomic_writes = []
        self.irq = []
        self.entry_resume = None
        self.lead_halted = 0
        self._task = None

    def start(self):
        self._task = cocotb.start_soon(self._run())
        return self._task

    def stop(self):
        if self._task is not None:
            self._task.cancel()
            self._task = None

    @property
    def rollbacks(self):
        return [halt for halt in self.halts if halt.first_write_cycle is not None
                and not halt.entry]

    def resolve_positions(self):
        """Each resumed rollback's step, from the leading core model's
        record of its restores, which come in the same order."""
        restores = [restore for restore in self.models[0].restores
                    if restore["kind"] == "rollback"]
        resumed = [halt for halt in self.rollbacks if halt.resume_cycle is not None]
        for halt, restore in zip(resumed, restores):
            halt.position = restore["position"]

    def _store_number(self, core, entry):
        """Program store number of a presentation. A core presents its
        stores in program order, and after a restore it starts again at an
        earlier store, so the search goes back from the next one."""
        _, addr, width, value = entry
        known = [entry[1] for entry in self.presented[core] if entry[1] is not None]
        following = known[-1] + 1 if known else 0
        if following < len(self.stores) and self.stores[following][1:] == (addr, width, value):
            return following
        for number in range(min(following, len(self.stores)) - 1, -1, -1):
            if self.stores[number][1:] == (addr, width, value):
                return number
        return None

    async def _run(self):
        dut = self.dut
        ports = []
        for core in range(2):
            prefix = f"core{core}_"
            ports.append({name: getattr(dut, prefix + name) for name in (
                "restore_o", "halt_ack_i", "inv_ack_i", "drsp_o", "frsp_o", "dreq_valid_i",
                "dreq_ready_o", "dreq_i", "freq_valid_i", "freq_ready_o", "irq_o")})
        previous = [(1, 0, 1)] * 2
        blocked = [False, False]
        while True:
            await RisingEdge(dut.clk_i)
            if not int(dut.rst_ni.value):
                continue
            self.cycle += 1
            self._axi()
            for core in range(2):
                port = ports[core]
                restore = int(port["restore_o"].value)
                halt = restore >> RESTORE_HALT & 1
                drain = restore >> RESTORE_DRAIN & 1
                ack = int(port["halt_ack_i"].value)
                was_halt, was_drain, was_ack = previous[core]
                current = self.halts[-1]

                # Responses while halted
                if was_halt and (not was_drain or was_ack) and halt:
                    blocked[core] = True
                if not halt:
                    blocked[core] = False
                for name in ("drsp_o", "frsp_o"):
                    if blocked[core] and int(port[name].value) >> RSP_VALID & 1:
                        if len(self.errors) < 8:
                            self.errors.append(f"cycle {self.cycle}: {name} valid to core{core} "
                                               f"while halted (halt_drain {drain}, halt_ack {ack})")

                # Restore port events of both cores
                if halt or was_halt:
                    self._events(core, current, kt.RESTORE.unpack(restore), drain)
                if int(port["inv_ack_i"].value):
                    current.inv_acks[core].append(self.cycle)

                # Halts of the leading core, and its ready outputs until it
                # acknowledges a halt without drain
                if core == 0:
                    self.lead_halted += halt
                    if halt and ack:
                        current.acknowledged = True
                    if halt and was_halt and not current.acknowledged and not current.drain \
                            and current.halt_cycle and len(current.ready_cycles) < 4 \
                            and (int(port["dreq_ready_o"].value)
                                 or int(port["freq_ready_o"].value)):
                        current.ready_cycles.append(self.cycle)
                    if halt and not was_halt:
                        self.halts.append(Rollback(self.cycle, drain))
                    if was_halt and not halt:
                        current.resume_cycle = self.cycle
                        if current.entry:
                            self.entry_resume = self.cycle
                            self.lead_halted = 0
                    if not halt and current.resume_cycle is not None \
                            and current.first_fetch_cycle is None \
                            and int(port["freq_valid_i"].value):
                        current.first_fetch_cycle = self.cycle
                    self.irq.append(int(port["irq_o"].value))
                    if len(self.irq) > 4096:
                        del self.irq[:2048]
                previous[core] = (halt, drain, ack)

                # Store presentations
                if int(port["dreq_valid_i"].value) and int(port["dreq_ready_o"].value):
                    raw = int(port["dreq_i"].value)
                    fields = kt.DREQ.unpack(raw)
                    if fields["op"] == kt.DOP_STORE:
                        width = 1 << fields["size"]
                        entry = (self.cycle, fields["addr"], width,
                                 fields["data"] & ((1 << (8 * width)) - 1))
                        self.presented[core].append((self.cycle, self._store_number(core, entry),
                                                     entry))

    def _events(self, core, halt, restore, drain):
        lanes = tuple((lane["dest"], lane["idx"], lane["data"]) for lane in restore["wr"]
                      if lane["valid"])
        if lanes:
            halt.writes[core].append((self.cycle, lanes))
        if restore["pc_load"]:
            halt.pc_loads[core].append((self.cycle, restore["pc"]))
        if restore["inv_req"]:
            halt.inv_reqs[core].append(self.cycle)
        if core != 0:
            return
        if lanes:
            if halt.first_write_cycle is None:
                halt.first_write_cycle = self.cycle
                halt.drain_at_write = drain
            halt.last_write_cycle = self.cycle
        for dest, idx, data in lanes:
            if dest == kt.DEST_CSR and idx == kt.CSR_MINSTRET:
                halt.minstret = data
            if dest == kt.DEST_CSR and idx == kt.CSR_MCYCLE:
                halt.mcycle = data
                halt.mcycle_cycle = self.cycle
                halt.halted_cycles = self.lead_halted
        if restore["pc_load"]:
            halt.pc = restore["pc"]

    def _axi(self):
        dut = self.dut
        current = self.halts[-1]
        quiescing = current.resume_cycle is None and current.first_write_cycle is None
        if quiescing and current.halt_cycle and (self.reads_open or self.fetches_open or any(
                entry[2] is None for entry in self.atomic_writes)):
            current.wait_cycles.append(self.cycle)

        if int(dut.m0f_axi_arvalid_o.value) and int(dut.m0f_axi_arready_i.value):
            self.fetches_open += 1
        if int(dut.m0f_axi_rvalid_i.value) and int(dut.m0f_axi_rready_o.value) \
                and int(dut.m0f_axi_rlast_i.value):
            self.fetches_open = max(0, self.fetches_open - 1)
        if int(dut.m0d_axi_arvalid_o.value) and int(dut.m0d_axi_arready_i.value):
            ident = int(dut.m0d_axi_arid_o.value)
            self.reads_open[ident] = self.reads_open.get(ident, 0) + 1
            if ident == ATOMIC_ID:
                self.atomic_reads.append([self.cycle, int(dut.m0d_axi_araddr_o.value), None])
        if int(dut.m0d_axi_rvalid_i.value) and int(dut.m0d_axi_rready_o.value) \
                and int(dut.m0d_axi_rlast_i.value):
            ident = int(dut.m0d_axi_rid_i.value)
            if self.reads_open.get(ident):
                self.reads_open[ident] -= 1
                if not self.reads_open[ident]:
                    del self.reads_open[ident]
            if ident == ATOMIC_ID:
                for entry in self.atomic_reads:
                    if entry[2] is None:
                        entry[2] = self.cycle
                        break
        if int(dut.m0d_axi_awvalid_o.value) and int(dut.m0d_axi_awready_i.value) \
                and int(dut.m0d_axi_awid_o.value) == ATOMIC_ID:
            self.atomic_writes.append([self.cycle, int(dut.m0d_axi_awaddr_o.value), None])
        if int(dut.m0d_axi_bvalid_i.value) and int(dut.m0d_axi_bready_o.value) \
                and int(dut.m0d_axi_bid_i.value) == ATOMIC_ID:
            for entry in self.atomic_writes:
                if entry[2] is None:
                    entry[2] = self.cycle
                    break

    # -------------------------------------------------------------------------
    # Checks
    # -------------------------------------------------------------------------

    def traffic_errors(self):
        """Register writes, pc_load and inv_req of a rollback go to both
        cores in the same cycles with the same values. A lockstep exit
        loads a different PC into each core, so only rollbacks count."""
        errors = []
        for halt in self.rollbacks:
            for name in ("writes", "pc_loads", "inv_reqs"):
                lead, trail = getattr(halt, name)
                if lead != trail:
                    first = next((pair for pair in zip(lead, trail) if pair[0] != pair[1]),
                                 (lead[len(trail):][:1], trail[len(lead):][:1]))
                    errors.append(f"rollback halted at cycle {halt.halt_cycle}: {name} differ, "
                                  f"core0 {first[0]} core1 {first[1]}")
        return errors[:4]

    def ready_errors(self):
        """The leading core's dreq_ready_o and freq_ready_o stay low from
        its halt for a rollback until its halt_ack_i (Rollback Sequence at
        the Ports, step 1)."""
        return [f"rollback halted at cycle {halt.halt_cycle}: core0 ready high at cycles "
                f"{halt.ready_cycles} before its halt_ack_i"
                for halt in self.rollbacks if halt.ready_cycles][:4]

    def restore_errors(self):
        """mcycle of every resumed rollback: the counter mirror counts the
        cycles since lockstep entry in which the leading core was not
        halted, and a restore writes its value at the target boundary plus
        the cycles since (Rollback Sequence at the Ports, Counter
        mirrors)."""
        errors = []
        for halt in self.rollbacks:
            if halt.resume_cycle is None or self.entry_resume is None or halt.mcycle is None:
                continue
            since = halt.mcycle_cycle - self.entry_resume
            low = since - halt.halted_cycles - MCYCLE_SLACK
            high = since + MCYCLE_SLACK
            if not low <= halt.mcycle <= high:
                errors.append(f"rollback halted at cycle {halt.halt_cycle}: mcycle restored as "
                              f"{halt.mcycle}, expected {low} to {high} from the {since} cycles "
                              f"since lockstep entry, {halt.halted_cycles} of them halted")
        return errors[:4]

    def gate_errors(self, aw_cycles, end=None):
        """Every store write must follow the trailing core's presentation of
        the same store, and the trailing core must never present that store
        again after the write, which would mean its epoch was rolled back
        after it reached AXI."""
        errors = []
        trail = [entry for entry in self.presented[1] if end is None or entry[0] < end]
        for number, cycle in enumerate(aw_cycles):
            if end is not None and cycle >= end:
                break
            before = [entry for entry in trail if entry[1] == number and entry[0] < cycle]
            after = [entry for entry in trail if entry[1] == number and entry[0] > cycle]
            store = _fmt(self.stores[number][1:]) if number < len(self.stores) else "beyond the program"
            if not before:
                errors.append(f"store {number} {store} on AXI at cycle {cycle} before the trailing "
                              f"core presented it")
            elif after:
                errors.append(f"store {number} {store} on AXI at cycle {cycle}, then presented again "
                              f"by the trailing core at cycle {after[0][0]} after a rollback")
            if errors:
                break
        return errors

    def rollback_summary(self):
        self.resolve_positions()
        return [f"halt at {halt.halt_cycle}{' (drain)' if halt.drain else ''}, minstret "
                f"{halt.minstret}, pc {'none' if halt.pc is None else hex(halt.pc)}, step "
                f"{halt.position}, writes {halt.first_write_cycle}-{halt.last_write_cycle}, "
                f"resume {halt.resume_cycle}, first fetch {halt.first_fetch_cycle}, AXI wait "
                f"{halt.axi_wait_cycles}, recovery {halt.recovery}"
                for halt in self.halts[1:]]


# -----------------------------------------------------------------------------
# Responses and halts around a resume
# -----------------------------------------------------------------------------


class ResponseLog:
    """Valid data and fetch responses to both cores and the cycles in which
    halt_req rises and falls, all counted by one sampler so that the two
    cores' events can be set side by side."""

    def __init__(self, dut):
        self.dut = dut
        self.cycle = 0
        self.responses = ([], [])
        self.rises = ([], [])
        self.falls = ([], [])
        self.taken = ([], [])
        self.reads = []
        self._task = None

    def start(self):
        self._task = cocotb.start_soon(self._run())
        return self._task

    async def _run(self):
        dut = self.dut
        requests = [(getattr(dut, f"core{core}_dreq_valid_i"), getattr(dut, f"core{core}_dreq_ready_o"),
                     getattr(dut, f"core{core}_dreq_i")) for core in range(2)]
        ports = [(getattr(dut, f"core{core}_drsp_o"), getattr(dut, f"core{core}_frsp_o"),
                  getattr(dut, f"core{core}_restore_o")) for core in range(2)]
        previous = [1, 1]
        while True:
            await RisingEdge(dut.clk_i)
            if not int(dut.rst_ni.value):
                continue
            self.cycle += 1
            for core, (drsp, frsp, restore) in enumerate(ports):
                for kind, port in (("data", drsp), ("fetch", frsp)):
                    raw = int(port.value)
                    if raw >> RSP_VALID & 1:
                        self.responses[core].append((self.cycle, kind, raw))
                halt = int(restore.value) >> RESTORE_HALT & 1
                if halt and not previous[core]:
                    self.rises[core].append(self.cycle)
                if previous[core] and not halt:
                    self.falls[core].append(self.cycle)
                previous[core] = halt
                valid, ready, request = requests[core]
                if int(valid.value) and int(ready.value):
                    self.taken[core].append((self.cycle, int(request.value) >> DREQ_OP & 7))
            if int(dut.m0d_axi_arvalid_o.value) and int(dut.m0d_axi_arready_i.value):
                self.reads.append((self.cycle, "AR", int(dut.m0d_axi_arid_o.value)))
            if int(dut.m0d_axi_rvalid_i.value) and int(dut.m0d_axi_rready_o.value):
                self.reads.append((self.cycle, "R", int(dut.m0d_axi_rid_i.value)))

    def between(self, core, first, last):
        """Responses to core in cycles [first, last)."""
        return [entry for entry in self.responses[core] if first <= entry[0] < last]

    def fall_after(self, core, cycle):
        return next((fall for fall in self.falls[core] if fall > cycle), None)

    def rise_after(self, core, cycle):
        return next((rise for rise in self.rises[core] if rise > cycle), None)


# -----------------------------------------------------------------------------
# Store buffer depth and held write responses
# -----------------------------------------------------------------------------


class StoreDepth:
    """Stores the leading core's port has taken that have no B response
    yet, at most 66 (Store Gating). Valid only on a run without a rollback
    or escalation, which drop stores without a write."""

    LIMIT = 66

    def __init__(self, dut):
        self.dut = dut
        self.taken = 0
        self.answered = 0
        self.bursts = deque()
        self.deepest = 0

    def start(self):
        return cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk_i)
            if not int(dut.rst_ni.value):
                continue
            if int(dut.core0_dreq_valid_i.value) and int(dut.core0_dreq_ready_o.value) \
                    and int(dut.core0_dreq_i.value) >> DREQ_OP & 7 == kt.DOP_STORE:
                self.taken += 1
            if int(dut.m0d_axi_awvalid_o.value) and int(dut.m0d_axi_awready_i.value) \
                    and int(dut.m0d_axi_awid_o.value) == 0:
                self.bursts.append(int(dut.m0d_axi_awlen_o.value) + 1)
            if int(dut.m0d_axi_bvalid_i.value) and int(dut.m0d_axi_bready_o.value) \
                    and int(dut.m0d_axi_bid_i.value) == 0 and self.bursts:
                self.answered += self.bursts.popleft()
            self.deepest = max(self.deepest, self.taken - self.answered)


class WriteHold:
    """Holds the B responses of the store writes whose first beat is past a
    given store number, until released. AWID 0 beats are numbered in
    order, so beat n carries program store n."""

    def __init__(self, port):
        self.port = port
        self.beats = 0
        self.after = None
        self.task = None
        port.on_write_address.append(self._number)

    def _number(self, write):
        if write.awid == 0:
            write.first_beat = self.beats
            self.beats += write.beats

    def held(self):
        return [write for write in self.port.b_queue
                if getattr(write, "first_beat", -1) > self.after]

    def hold(self, after):
        self.after = after
        self.task = cocotb.start_soon(self._run())

    async def _run(self):
        port = self.port
        while True:
            await RisingEdge(port.clock)
            for write in self.held():
                write.ready_cycle = max(write.ready_cycle, port.cycle + 2)

    def release(self):
        if self.task is not None:
            self.task.cancel()
            self.task = None


def kept_memory_errors(trace, segments, image, kept):
    """RAM bytes the program writes, against the loaded image with only the
    kept (addr, bytes, value) store writes applied in order. Words that a
    performed atomic wrote are left out, because an atomic may complete
    after an escalation."""
    model = SetModel(trace, segments, RAM_BASE, RAM_SIZE, DEVICE_BASE, DEVICE_SIZE)
    expected = bytearray(model.initial)
    for addr, width, value in kept:
        for byte in range(width):
            offset = addr + byte - RAM_BASE
            if 0 <= offset < RAM_SIZE:
                expected[offset] = value >> (8 * byte) & 0xFF
    atomic = {record.addr & ~7 for record in image.write_log
              if record.awid == ATOMIC_ID and record.resp in (RESP_OKAY, RESP_EXOKAY)}
    errors = []
    for addr in sorted(model.written_addresses()):
        offset = addr - RAM_BASE
        if addr & ~7 in atomic or not 0 <= offset < RAM_SIZE:
            continue
        if image.ram[offset] != expected[offset]:
            errors.append(f"memory {addr:#x}: expected {expected[offset]:#04x} got "
                          f"{image.ram[offset]:#04x}")
    return errors[:10]
