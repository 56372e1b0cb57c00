# =============================================================================
# counterexamples.py
# Transient faults and rollback watchers for directed tests
# =============================================================================

import cocotb
from cocotb.triggers import RisingEdge

from . import kun_types as kt
from .lockstep import RESTORE_DRAIN, RESTORE_HALT, RSP_VALID, _fmt

ATOMIC_ID = 0b1000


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
    def __init__(self, halt_cycle):
        self.halt_cycle = halt_cycle
        self.minstret = None
        self.pc = None
        self.first_write_cycle = None
        self.resume_cycle = None
        self.first_fetch_cycle = None
        self.axi_wait_cycles = 0


class RollbackWatch:
    """Follows the restore ports and the AXI set 0 data port every cycle.

    It records each halt of the leading core, the restore values given in
    it, and the responses given to a core while it may receive none. At a
    restore it tells both core models the minstret value written, so they
    resume at that retirement count and check the PC and every register
    against the Spike trace there.
    """

    def __init__(self, dut, models, stores):
        self.dut = dut
        self.models = models
        self.stores = stores
        self.cycle = 0
        self.halts = []
        self.errors = []
        self.presented = ([], [])
        self.reads_open = {}
        self.atomic_reads = []
        self.atomic_writes = []
        self.device_reads = []
        self.irq = []

    def start(self):
        cocotb.start_soon(self._run())

    @property
    def rollbacks(self):
        return [halt for halt in self.halts if halt.minstret is not None]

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
                "restore_o", "halt_ack_i", "drsp_o", "frsp_o", "dreq_valid_i", "dreq_ready_o",
                "dreq_i", "freq_valid_i", "irq_o")})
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

                # Halts and restore values of the leading core
                if core == 0:
                    if halt and not was_halt:
                        self.halts.append(Rollback(self.cycle))
                    if self.halts and halt:
                        self._restore(self.halts[-1], kt.RESTORE.unpack(restore))
                    if self.halts and was_halt and not halt:
                        self.halts[-1].resume_cycle = self.cycle
                    if self.halts and not halt and self.halts[-1].first_fetch_cycle is None \
                            and int(port["freq_valid_i"].value):
                        self.halts[-1].first_fetch_cycle = self.cycle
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

    def _restore(self, halt, restore):
        for lane in restore["wr"]:
            if not lane["valid"]:
                continue
            if halt.first_write_cycle is None:
                halt.first_write_cycle = self.cycle
            if lane["dest"] == kt.DEST_CSR and lane["idx"] == kt.CSR_MINSTRET:
                halt.minstret = lane["data"]
                for model in self.models:
                    model.set_resume_count(lane["data"])
        if restore["pc_load"]:
            halt.pc = restore["pc"]

    def _axi(self):
        dut = self.dut
        if self.halts and self.halts[-1].resume_cycle is None and self.reads_open:
            self.halts[-1].axi_wait_cycles += 1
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
        return [f"halt at {halt.halt_cycle}, minstret {halt.minstret}, pc "
                f"{'none' if halt.pc is None else hex(halt.pc)}, resume {halt.resume_cycle}, "
                f"first fetch {halt.first_fetch_cycle}, AXI wait {halt.axi_wait_cycles}"
                for halt in self.halts]
