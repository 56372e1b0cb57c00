# =============================================================================
# tb_checkpoint.py
# Checkpoint unit: slots, verification, bank power, restore walk
# =============================================================================

import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly

from ckpt_model import (BOUNDARY, CFG, CLOSED, CODE_LANES, CSR_MCYCLE, CSR_MINSTRET, DEST_CSR,
                        EPOCH_LANES, ERR, ERR_SHADOW_ECC, ERR_UNDO_ECC, FREE, IDX_LANES,
                        MCYCLE_ENTRY, MINSTRET_ENTRY, MODE_DETECT, MODE_ROLLBACK, NUM_SHADOW,
                        NUM_SLOTS, OPEN, PWR, PWR_ACTIVE, PWR_OFF, PWR_RETENTION, REC_LANES,
                        REST_LANES, SIG_RESULT, TARGET, UNDO_LANES, VERIFIED, CheckpointModel,
                        MirrorModel, decode, encode, mode_switch, next_epoch)

ENTRY_PC = 0x8000_0000
VERIFY_LAG = 2
# The walk's output register and the mirror's two-cycle add
MCYCLE_SEND_LAG = 4
MASK64 = (1 << 64) - 1
SEQ_MASK = 0xFFFF_FFFF
SETTLE = {PWR_OFF: 2, PWR_RETENTION: 16, PWR_ACTIVE: 16}

# Built with KUN_SRAM_MACRO, the undo words are split over two macro models
MACRO = os.environ.get("CKPT_MACRO") == "1"
DATA_W = 64
CHECK_WORD_W = 32

# -----------------------------------------------------------------------------
# Bench
# -----------------------------------------------------------------------------


def epoch_dict(epoch):
    return {"wrap": epoch[0], "slot": epoch[1]}


def epoch_tuple(value):
    return (value["wrap"], value["slot"])


class Bench:
    """One clock cycle per tick, every output checked against the model.

    Inputs are driven after the falling edge and outputs are sampled once the
    cycle has settled, so a sample shows the state left by earlier cycles and
    the combinational response to this cycle's inputs.
    """

    def __init__(self, dut, rng, mode=MODE_ROLLBACK):
        self.dut = dut
        self.rng = rng
        self.mode = mode
        self.mode_req = mode
        self.model = CheckpointModel()
        self.mirror = MirrorModel()
        self.switches = []
        self.boundary_cycles = []
        self.n = 0
        self.eligible_since = None
        self.wake_all = False
        self.restoring = False
        self.desired = [(PWR_OFF, 0)] * NUM_SLOTS
        self.active_cycles = 0
        self.cycles = 0
        self.verified = []
        self.rest_writes = []
        self.restore_done_at = None
        self.errors = []
        self.shadow = [encode(rng.getrandbits(64)) for _ in range(NUM_SHADOW)]
        self.shadow_idx = [0, 0]
        self.check_power = True
        self.last_ready = 0

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk_i, 2, unit="ns").start())
        self.zero_inputs()
        dut.rst_ni.value = 0
        await ClockCycles(dut.clk_i, 3)
        await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 1

    def zero_inputs(self):
        dut = self.dut
        dut.cfg_i.value = CFG.pack(mode_req=self.mode_req, lock_entry_pc=ENTRY_PC)
        dut.mode_i.value = self.mode
        for name in ("entry_i", "boundary_i", "undo_wr_i", "sig_result_i", "store_seq_i",
                     "taken_seq_i", "freeze_i", "wake_warn_i", "wake_all_i", "restore_start_i",
                     "shadow_rd_code_i", "rec_i", "rec_epoch_i", "lead_run_i"):
            getattr(dut, name).value = 0

    # One cycle -------------------------------------------------------------

    async def tick(self, make_inputs=None, now=False):
        dut = self.dut
        if not now:
            await FallingEdge(dut.clk_i)
        # A boundary follows the slot_ready shown in the previous cycle, as
        # the policy's decision does
        inputs = make_inputs(self.last_ready) if make_inputs else {}
        self.drive(inputs)
        await ReadOnly()
        out = self.sample()
        self.check(inputs, out)
        self.update(inputs, out)
        self.n += 1
        self.last_ready = out["slot_ready"]
        return out

    def drive(self, inputs):
        dut = self.dut
        self.zero_inputs()
        dut.shadow_rd_code_i.value = CODE_LANES.pack([self.shadow[i] for i in self.shadow_idx])
        dut.store_seq_i.value = inputs.get("store_seq", self.model.store_seq)
        dut.taken_seq_i.value = inputs.get("taken_seq", self.model.taken_seq)
        dut.freeze_i.value = int(inputs.get("freeze", 0))
        dut.wake_warn_i.value = int(inputs.get("wake_warn", 0))
        dut.wake_all_i.value = int(inputs.get("wake_all", 0))
        dut.restore_start_i.value = int(inputs.get("restore_start", 0))
        dut.entry_i.value = int(inputs.get("entry", 0))
        dut.lead_run_i.value = int(inputs.get("lead_run", 0))
        recs = inputs.get("recs", [{}, {}])
        dut.rec_i.value = REC_LANES.pack(recs)
        dut.rec_epoch_i.value = EPOCH_LANES.pack(
            [epoch_dict(e) for e in inputs.get("epochs", [(0, 0), (0, 0)])])
        if inputs.get("boundary"):
            b = inputs["boundary"]
            dut.boundary_i.value = BOUNDARY.pack(valid=1, trigger=0, epoch=epoch_dict(b["epoch"]),
                                                 count=b["count"], start_pc=b["start_pc"],
                                                 store_seq=b["store_seq"])
        undo = inputs.get("undo", [None, None])
        dut.undo_wr_i.value = UNDO_LANES.pack(
            [{"valid": 1, "epoch": epoch_dict(u["epoch"]), "idx": u["idx"], "code": u["sent"]}
             if u else {} for u in undo])
        if inputs.get("sig") is not None:
            dut.sig_result_i.value = SIG_RESULT.pack(valid=1, epoch=epoch_dict(inputs["sig"]),
                                                     match=1)

    def sample(self):
        dut = self.dut
        return {
            "slot_ready": int(dut.slot_ready_o.value),
            "mode_switch": int(dut.mode_switch_o.value),
            "used": dut.used_o.value.to_unsigned(),
            "verified": VERIFIED.unpack(dut.verified_o.value.to_unsigned()),
            "all_verified": int(dut.all_verified_o.value),
            "target": TARGET.unpack(dut.target_o.value.to_unsigned()),
            "open_epoch": dut.open_epoch_o.value.to_unsigned(),
            "restore_done": int(dut.restore_done_o.value),
            "shadow_idx": IDX_LANES.unpack(dut.shadow_rd_idx_o.value.to_unsigned()),
            "rest_wr": REST_LANES.unpack(dut.rest_wr_o.value.to_unsigned()),
            "pwr": PWR.unpack(dut.bank_pwr_o.value.to_unsigned()),
            "err": ERR.unpack(dut.err_o.value.to_unsigned()),
        }

    # Checks ----------------------------------------------------------------

    def desired_power(self, index, warn):
        model = self.model
        slot = model.slots[index]
        free = model.free_slots()
        warned = warn and index == model.next_slot()
        if self.mode != MODE_ROLLBACK:
            # A requested switch to rollback mode raises every free bank
            prewarm = self.mode == MODE_DETECT and self.mode_req == MODE_ROLLBACK
            if prewarm and index in free:
                return PWR_ACTIVE if warned else PWR_RETENTION
            return PWR_OFF
        if slot.state == OPEN:
            return PWR_ACTIVE
        if slot.state == CLOSED:
            return PWR_ACTIVE if self.wake_all else PWR_RETENTION
        if index in free:
            return PWR_ACTIVE if warned else PWR_RETENTION
        return PWR_OFF

    def check(self, inputs, out):
        model = self.model
        n = self.n
        assert out["used"] == (model.used if model.running else 0), \
            f"cycle {n}: used {out['used']} expected {model.used}"
        assert out["all_verified"] == int(model.all_verified()), f"cycle {n}: all_verified"
        target = model.target()
        assert out["target"]["valid"] == int(target is not None), f"cycle {n}: target valid"
        if target is not None:
            got = out["target"]
            assert (epoch_tuple(got["epoch"]), got["logged"], got["count"], got["start_pc"],
                    got["store_seq"]) == (target["epoch"], target["logged"], target["count"],
                                          target["start_pc"], target["store_seq"]), \
                f"cycle {n}: target {got} expected {target}"
        if model.running:
            wrap, slot = model.epoch_of(model.open)
            assert out["open_epoch"] == (wrap << 3 | slot), \
                f"cycle {n}: open epoch {out['open_epoch']:#x} expected {(wrap, slot)}"
        switch = None
        if inputs.get("boundary") and model.running and not inputs.get("entry"):
            switch = mode_switch(self.mode, self.mode_req, out["pwr"][model.next_slot()])
        assert out["mode_switch"] == int(switch is not None), \
            f"cycle {n}: mode_switch {out['mode_switch']} expected {switch}"

        # A boundary in this cycle takes the next slot, so readiness is that
        # of the slot after it, in the mode that holds from the boundary on
        awake = [pwr != PWR_OFF for pwr in out["pwr"]]
        after = (model.next_slot() + 1) % NUM_SLOTS
        if inputs.get("boundary") and model.running and not inputs.get("entry"):
            logged = switch == MODE_ROLLBACK or (switch is None and self.mode == MODE_ROLLBACK)
            ready = model.used + 1 < NUM_SLOTS and (not logged or awake[after])
        else:
            ready = model.has_room() and (self.mode != MODE_ROLLBACK or awake[model.next_slot()])
        ready = ready and not self.restoring
        assert out["slot_ready"] == int(ready), f"cycle {n}: slot_ready {out['slot_ready']}"

        # Verification: never before the model allows it, never late
        verified = out["verified"]
        frozen = inputs.get("freeze", 0)
        if verified["valid"]:
            assert not frozen, f"cycle {n}: verified while frozen"
            assert self.eligible_since is not None, f"cycle {n}: early verify {verified}"
            head = model.epoch_of(model.head)
            assert epoch_tuple(verified["epoch"]) == head, \
                f"cycle {n}: verified {verified} expected {head}"
        elif self.eligible_since is not None and not frozen and not self.restoring:
            assert n - self.eligible_since <= VERIFY_LAG, \
                f"cycle {n}: epoch {model.epoch_of(model.head)} eligible since " \
                f"{self.eligible_since} not verified"

        # Bank power
        for index in range(NUM_SLOTS):
            self.active_cycles += out["pwr"][index] == PWR_ACTIVE
            want, since = self.desired[index]
            if self.check_power and n - since >= SETTLE[want]:
                assert out["pwr"][index] == want, \
                    f"cycle {n}: bank {index} power {out['pwr'][index]} expected {want} " \
                    f"since {since}, slots {[(s.state, s.epoch) for s in model.slots]}, " \
                    f"head {model.head} open {model.open} wake_all {self.wake_all}"
        self.cycles += 1

        # Restore walk and errors
        for lane in range(2):
            if out["rest_wr"][lane]["valid"]:
                self.rest_writes.append((n, out["rest_wr"][lane]["idx"],
                                         out["rest_wr"][lane]["data"]))
                if out["rest_wr"][lane]["idx"] == MCYCLE_ENTRY:
                    self.mcycle_sent = (self.mirror.free, out["rest_wr"][lane]["data"])
        if out["err"]["valid"]:
            self.errors.append((n, out["err"]["cause"], out["err"]["addr"]))
        if out["restore_done"]:
            assert self.restoring, f"cycle {n}: restore_done without a restore"
            self.restore_done_at = n

    def update(self, inputs, out):
        model = self.model
        if inputs.get("entry"):
            model.entry(ENTRY_PC, logged=self.mode == MODE_ROLLBACK)
            self.mirror.entry()
            self.wake_all = False
        else:
            if out["verified"]["valid"]:
                self.verified.append(model.commit())
            opened = None
            if inputs.get("boundary"):
                b = inputs["boundary"]
                self.boundary_cycles.append(self.n)
                opened = (model.next_slot(), b["epoch"])
            self.mirror.cycle(inputs.get("recs", [{}, {}]),
                              inputs.get("epochs", [None, None]),
                              inputs.get("lead_run", 0), opened)
            for lane in range(2):
                if out["rest_wr"][lane]["valid"] and out["rest_wr"][lane]["idx"] == MCYCLE_ENTRY:
                    self.mirror.sent(out["rest_wr"][lane]["data"])
            if inputs.get("boundary"):
                mode = self.mode
                if out["mode_switch"]:
                    mode = mode_switch(self.mode, self.mode_req, out["pwr"][model.next_slot()])
                    self.switches.append((self.n, mode))
                    self.mode = mode
                model.boundary(b["epoch"], b["count"], b["start_pc"], b["store_seq"],
                               logged=mode == MODE_ROLLBACK)
            # Writes for slots opened in detection-only mode are dropped
            for lane, u in enumerate(inputs.get("undo", [None, None])):
                if u and model.slots[u["epoch"][1]].logged and self.mode == MODE_ROLLBACK:
                    model.undo(lane, u["epoch"], u["idx"], u["stored"])
            if inputs.get("sig") is not None:
                model.sig_result(inputs["sig"])
            if out["restore_done"]:
                model.reopen()
                self.restoring = False
                self.wake_all = False
        model.store_seq = inputs.get("store_seq", model.store_seq)
        model.taken_seq = inputs.get("taken_seq", model.taken_seq)
        if inputs.get("wake_all") or inputs.get("restore_start"):
            self.wake_all = True
        if inputs.get("restore_start"):
            self.restoring = True
        self.shadow_idx = out["shadow_idx"]

        # Eligibility on everything seen up to this cycle
        if out["verified"]["valid"] or inputs.get("entry") or out["restore_done"]:
            self.eligible_since = None
        if self.eligible_since is None and model.eligible():
            self.eligible_since = self.n

        warn = bool(inputs.get("wake_warn"))
        for index in range(NUM_SLOTS):
            want = self.desired_power(index, warn)
            if want != self.desired[index][0]:
                self.desired[index] = (want, self.n + 1)

    async def idle(self, cycles, **fixed):
        for _ in range(cycles):
            await self.tick(lambda ready: dict(fixed))


# -----------------------------------------------------------------------------
# Traffic
# -----------------------------------------------------------------------------

class Traffic:
    """Leading-core side: boundaries, undo writes, stores and verdicts."""

    def __init__(self, bench, rng, boundary_rate=0.08, undo_rate=0.5, store_rate=0.1,
                 sig_delay=(3, 40), warn=True, single_errors=0.0, double_errors=0.0,
                 lanes=(0, 1), store_base=0, record_rate=0.7, csr_rate=0.03, halt_rate=0.0):
        self.bench = bench
        self.rng = rng
        self.boundary_rate = boundary_rate
        self.undo_rate = undo_rate
        self.store_rate = store_rate
        self.sig_delay = sig_delay
        self.warn = warn
        self.single_errors = single_errors
        self.double_errors = double_errors
        self.lanes = lanes
        self.record_rate = record_rate
        self.csr_rate = csr_rate
        self.halt_rate = halt_rate
        self.stopped = False
        self.freeze = False
        self.count = 0
        self.pc = 0x1000
        self.stores = store_base
        self.store_seq = store_base
        self.taken_seq = store_base
        self.pending_sig = []
        self.history = []
        self.warn_left = 0

    def open_epoch(self):
        model = self.bench.model
        return model.epoch_of(model.open) if model.running else None

    def resync(self):
        """Forget the shadow pipeline after entry or a restore."""
        self.history = []
        self.pending_sig = []

    def __call__(self, ready):
        rng = self.rng
        bench = self.bench
        model = bench.model
        inputs = {"freeze": self.freeze}
        self.history.append(self.open_epoch())

        if not self.stopped and model.running:
            # Undo writes lag the records by the shadow pipeline
            # and are sent only in rollback mode
            epoch = self.history[-3] if len(self.history) >= 3 else None
            if epoch is not None and self.alive(epoch) and bench.mode == MODE_ROLLBACK:
                undo = [None, None]
                taken = set()
                slot = model.slots[epoch[1]]
                for lane in self.lanes:
                    if rng.random() < self.undo_rate:
                        free = [i for i in range(NUM_SHADOW)
                                if i not in slot.dirty and i not in taken]
                        if free:
                            idx = rng.choice(free)
                            taken.add(idx)
                            undo[lane] = self.undo_word(epoch, idx)
                inputs["undo"] = undo

            # Boundary, with the wake warning some cycles ahead
            if self.warn_left:
                self.warn_left -= 1
                inputs["wake_warn"] = 1
            closing = self.open_epoch()
            recs = self.records()
            epochs = [closing, closing]
            if ready and rng.random() < self.boundary_rate and (
                    not self.warn or self.warn_left == 0):
                inputs["boundary"] = {"epoch": next_epoch(closing), "count": self.count,
                                      "start_pc": self.pc, "store_seq": self.stores & SEQ_MASK}
                delay = rng.randint(*self.sig_delay)
                self.pending_sig.append((bench.n + delay, closing))
                # Lanes from the boundary's position on belong to the new epoch
                position = rng.randint(0, 2)
                epochs = [next_epoch(closing) if lane >= position else closing
                          for lane in range(2)]
            elif self.warn and not self.warn_left and rng.random() < self.boundary_rate:
                self.warn_left = rng.randint(1, 6)

            inputs["recs"] = recs
            inputs["epochs"] = epochs
            inputs["lead_run"] = int(rng.random() >= self.halt_rate)
            self.count += rng.randint(0, 2)
            self.pc += 4 * rng.randint(0, 2)
            if rng.random() < self.store_rate:
                self.stores += 1

        # Verdicts in any order, store compare behind the stores
        due = [item for item in self.pending_sig if item[0] <= bench.n]
        if due:
            item = rng.choice(due)
            self.pending_sig.remove(item)
            inputs["sig"] = item[1]
        if self.store_seq < self.stores and rng.random() < 0.4:
            self.store_seq += rng.randint(1, self.stores - self.store_seq)
        if self.taken_seq < self.stores and rng.random() < 0.4:
            self.taken_seq += rng.randint(1, self.stores - self.taken_seq)
        inputs["store_seq"] = self.store_seq & SEQ_MASK
        inputs["taken_seq"] = self.taken_seq & SEQ_MASK
        return inputs

    def records(self):
        """Zero to two leading-core records, some writing minstret or mcycle,
        some ending an instruction, some trapping."""
        rng = self.rng
        recs = [{}, {}]
        for lane in range(2):
            if rng.random() >= self.record_rate:
                break
            rec = {"valid": 1, "last": int(rng.random() < 0.7),
                   "trap": int(rng.random() < 0.05), "dest": rng.choice([0, 1, 2, 3]),
                   "dest_idx": rng.randrange(1, 32), "wdata": rng.getrandbits(64)}
            roll = rng.random()
            if roll < self.csr_rate:
                rec.update(dest=DEST_CSR, dest_idx=CSR_MINSTRET)
            elif roll < 2 * self.csr_rate:
                rec.update(dest=DEST_CSR, dest_idx=CSR_MCYCLE)
            recs[lane] = rec
        return recs

    def alive(self, epoch):
        slot = self.bench.model.slots[epoch[1]]
        return slot.state != FREE and slot.epoch == epoch

    def undo_word(self, epoch, idx):
        rng = self.rng
        data = rng.getrandbits(64)
        code = encode(data)
        sent = code
        roll = rng.random()
        if roll < self.double_errors:
            bits = rng.sample(range(72), 2)
            sent = code ^ (1 << bits[0]) ^ (1 << bits[1])
        elif roll < self.double_errors + self.single_errors:
            sent = code ^ (1 << rng.randrange(72))
        return {"epoch": epoch, "idx": idx, "sent": sent, "stored": sent}


async def run(bench, traffic, cycles):
    for _ in range(cycles):
        await bench.tick(traffic)


async def enter(bench, traffic):
    # The cores resume only after the entry state is written out, far more
    # cycles than a bank needs to wake from off.
    await bench.tick(lambda ready: {"entry": 1})
    await bench.idle(20)
    traffic.resync()


# -----------------------------------------------------------------------------
# Rollback
# -----------------------------------------------------------------------------

async def rollback(bench, traffic, wait=0, poke=None):
    """Freeze, wake, restore, and check the walk against the model."""
    dut = bench.dut
    traffic.stopped = True
    traffic.freeze = True
    await run(bench, traffic, 3)
    await bench.tick(lambda ready: dict(traffic(ready), wake_all=1))
    await run(bench, traffic, wait)
    await FallingEdge(dut.clk_i)
    if poke:
        poke(bench)

    model = bench.model
    sources = model.restore_sources()
    walk = CheckpointModel.walk_cycles(sources)
    expected = {}
    bad = set()
    for idx, source in enumerate(sources):
        code = source[2] if source else bench.shadow[idx]
        data, double = decode(code)
        expected[idx] = data
        if double:
            bad.add((ERR_UNDO_ECC if source else ERR_SHADOW_ECC, idx))
    target = model.target()

    # The counter mirrors replace the saved minstret and mcycle, whatever
    # their words hold
    expected[MINSTRET_ENTRY], at_start = bench.mirror.restore(model.head)
    offset = (at_start - bench.mirror.free) & MASK64
    bad = {(cause, idx) for cause, idx in bad if idx not in (MINSTRET_ENTRY, MCYCLE_ENTRY)}

    bench.rest_writes = []
    bench.errors = []
    bench.restore_done_at = None
    start = bench.n
    await bench.tick(lambda ready: dict(traffic(ready), restore_start=1), now=True)
    while bench.restore_done_at is None:
        await bench.tick(traffic)
        assert bench.n - start < 200, "restore did not finish"
    took = bench.restore_done_at - start

    # Every entry exactly once with its value at the target boundary, except
    # that an uncorrectable word is reported and never written to a core
    written = {}
    for _, idx, data in bench.rest_writes:
        assert idx not in written, f"entry {idx} written twice"
        written[idx] = data
    bad_idx = {idx for _, idx in bad}
    assert not bad_idx & set(written), \
        f"uncorrectable entries {sorted(bad_idx & set(written))} written"
    assert sorted(written) == sorted(set(range(NUM_SHADOW)) - bad_idx), \
        "entries missing from the walk"
    # mcycle is the target's offset plus the free-running count when it is
    # sent, taken up to MCYCLE_SEND_LAG cycles ahead of the write
    free_at_send, sent = bench.mcycle_sent
    current = (offset + free_at_send) & MASK64
    assert 0 <= (current - sent) & MASK64 <= MCYCLE_SEND_LAG, \
        f"mcycle restored {sent:#x}, current value at the write {current:#x}"
    expected[MCYCLE_ENTRY] = sent
    for idx in range(NUM_SHADOW):
        if idx not in bad_idx:
            assert written[idx] == expected[idx], \
                f"entry {idx}: restored {written[idx]:#x} expected {expected[idx]:#x}"
    reported = {(cause, addr) for _, cause, addr in bench.errors}
    assert reported <= bad, f"unexpected errors {reported - bad}"
    assert bool(reported) == bool(bad), f"errors {reported} expected from {bad}"

    # Walk cycles: two entries a cycle, a shared RAM costs one more
    dut._log.info("restore: %d cycles, walk %d, waited %d", took, walk, wait)
    if wait >= 16:
        assert took == walk + 5, f"restore took {took} for a walk of {walk}"
    assert took <= walk + 5 + 16

    # The shadow takes the restored values, the target reopens
    for idx, data in written.items():
        bench.shadow[idx] = encode(data)
    assert bench.model.target() == target
    await run(bench, traffic, 2)
    traffic.freeze = False
    traffic.stopped = False
    traffic.resync()
    traffic.stores = traffic.store_seq = traffic.taken_seq = target["store_seq"]
    await run(bench, traffic, 2)
    return took


# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------

@cocotb.test()
async def verify_in_order(dut):
    """Boundaries, verdicts in any order and store counts verify in order."""
    rng = random.Random(21)
    bench = Bench(dut, rng)
    await bench.start()
    traffic = Traffic(bench, rng)
    await bench.idle(3)
    await enter(bench, traffic)
    await run(bench, traffic, 4000)
    dut._log.info("verified %d epochs", len(bench.verified))
    assert len(bench.verified) > 100
    for older, newer in zip(bench.verified, bench.verified[1:]):
        assert newer == next_epoch(older)


@cocotb.test()
async def full_buffer_and_slow_stores(dut):
    """Slow verdicts fill all eight slots, slow store compares hold commits."""
    rng = random.Random(22)
    bench = Bench(dut, rng)
    await bench.start()
    traffic = Traffic(bench, rng, boundary_rate=0.5, sig_delay=(20, 120), warn=False)
    await enter(bench, traffic)
    full = 0
    for _ in range(3000):
        out = await bench.tick(traffic)
        full += out["used"] == NUM_SLOTS
    assert full > 50, full
    assert len(bench.verified) > 20


@cocotb.test()
@cocotb.parametrize(base=[0xFFC0, 0x7FFF_FFC0, 0xFFFF_FFC0])
async def store_counts_across_carries(dut, base):
    """Store counts that cross bit 16, bit 31 and the 32-bit wrap verify each
    epoch in the cycle the model allows, never earlier."""
    rng = random.Random(base)
    bench = Bench(dut, rng)
    await bench.start()
    traffic = Traffic(bench, rng, boundary_rate=0.3, store_rate=0.6, sig_delay=(2, 8),
                      store_base=base)
    await enter(bench, traffic)
    await run(bench, traffic, 600)
    assert traffic.stores - base > 0x60, traffic.stores - base
    assert len(bench.verified) > 40, len(bench.verified)


@cocotb.test()
async def stores_wait_for_the_buffer(dut):
    """An epoch whose stores have all been compared, with its signatures
    matched, does not verify while its last store has not been taken by
    the store buffer, and verifies once it has."""
    rng = random.Random(31)
    bench = Bench(dut, rng, mode=MODE_DETECT)
    await bench.start()
    traffic = Traffic(bench, rng, undo_rate=0.0)
    await enter(bench, traffic)
    model = bench.model
    closing = model.epoch_of(model.open)
    boundary = {"epoch": next_epoch(closing), "count": 40, "start_pc": ENTRY_PC + 0x100,
                "store_seq": 5}
    await bench.tick(lambda ready: {"boundary": boundary, "store_seq": 0, "taken_seq": 0})
    await bench.tick(lambda ready: {"sig": closing, "store_seq": 5, "taken_seq": 4})
    await bench.idle(40, store_seq=5, taken_seq=4)
    assert not bench.verified, f"epoch {closing} verified with its last store not taken"
    await bench.idle(VERIFY_LAG + 2, store_seq=5, taken_seq=5)
    assert bench.verified == [closing], f"verified {bench.verified}, expected {closing}"


@cocotb.test()
async def freeze_holds_commit(dut):
    """No verification while frozen, in-order resume after."""
    rng = random.Random(23)
    bench = Bench(dut, rng)
    await bench.start()
    traffic = Traffic(bench, rng, boundary_rate=0.2, sig_delay=(3, 10))
    await enter(bench, traffic)
    await run(bench, traffic, 300)
    for _ in range(5):
        traffic.freeze = True
        before = len(bench.verified)
        await run(bench, traffic, rng.randint(20, 80))
        assert len(bench.verified) == before
        traffic.freeze = False
        await run(bench, traffic, 150)
    assert len(bench.verified) > 30


@cocotb.test()
async def detect_mode_banks_off(dut):
    """In detection-only mode every bank stays off."""
    rng = random.Random(24)
    bench = Bench(dut, rng, mode=MODE_DETECT)
    await bench.start()
    traffic = Traffic(bench, rng, undo_rate=0.0)
    await enter(bench, traffic)
    await run(bench, traffic, 1500)
    assert bench.active_cycles == 0
    assert len(bench.verified) > 20


@cocotb.test()
async def power_over_a_run(dut):
    """Banks follow their slots, and few bank-cycles are active."""
    rng = random.Random(25)
    bench = Bench(dut, rng)
    await bench.start()
    await bench.idle(20)
    traffic = Traffic(bench, rng, boundary_rate=0.02, sig_delay=(4, 12), undo_rate=0.3)
    await enter(bench, traffic)
    bench.active_cycles = bench.cycles = 0
    await run(bench, traffic, 5000)
    share = bench.active_cycles / (bench.cycles * NUM_SLOTS)
    dut._log.info("active bank-cycles %d of %d (%.1f%%)", bench.active_cycles,
                  bench.cycles * NUM_SLOTS, 100 * share)
    assert share < 0.25, share


@cocotb.test()
async def switch_to_rollback(dut):
    """A requested switch raises every free bank and takes effect at the
    first boundary whose slot's bank is out of the off state. The target is
    logged once every older slot has committed, and a rollback restores it."""
    rng = random.Random(33)
    bench = Bench(dut, rng, mode=MODE_DETECT)
    await bench.start()
    traffic = Traffic(bench, rng, undo_rate=0.6, boundary_rate=0.05)
    await enter(bench, traffic)
    await run(bench, traffic, 300)
    assert bench.active_cycles == 0 and not bench.switches
    bench.mode_req = MODE_ROLLBACK
    requested = bench.n
    traffic.boundary_rate = 0.5
    while not bench.switches:
        await bench.tick(traffic)
        assert bench.n - requested < 100, "no switch to rollback mode"
    switched, mode = bench.switches[0]
    assert mode == MODE_ROLLBACK and switched - requested >= 8, (requested, switched)
    traffic.boundary_rate = 0.05
    logged_at = None
    for _ in range(600):
        out = await bench.tick(traffic)
        if logged_at is None and out["target"]["logged"]:
            logged_at = bench.n
    assert logged_at is not None, "target never logged after the switch"
    await rollback(bench, traffic, wait=20)
    assert len(bench.verified) > 10


@cocotb.test()
async def switch_to_detect(dut):
    """A switch back to detection only takes the next boundary. The target is
    no longer logged and the banks go off."""
    rng = random.Random(34)
    bench = Bench(dut, rng)
    await bench.start()
    traffic = Traffic(bench, rng, undo_rate=0.6, boundary_rate=0.1)
    await enter(bench, traffic)
    await run(bench, traffic, 300)
    await rollback(bench, traffic, wait=10)
    await run(bench, traffic, 100)
    bench.mode_req = MODE_DETECT
    boundaries = len(bench.verified)
    while not bench.switches:
        await bench.tick(traffic)
    assert bench.switches[0][1] == MODE_DETECT
    await run(bench, traffic, 40)
    out = await bench.tick(traffic)
    assert not out["target"]["logged"]
    assert all(pwr == PWR_OFF for pwr in out["pwr"]), out["pwr"]
    await run(bench, traffic, 300)
    assert len(bench.verified) > boundaries


@cocotb.test()
async def mirrors_across_rollbacks(dut):
    """minstret and mcycle come from the counter mirrors on every restore:
    CSR writes, traps, multi-record instructions, boundaries at every
    position of a cycle and cycles with the leading core halted."""
    rng = random.Random(35)
    bench = Bench(dut, rng)
    await bench.start()
    traffic = Traffic(bench, rng, boundary_rate=0.15, undo_rate=0.5, sig_delay=(20, 80),
                      csr_rate=0.08, halt_rate=0.2)
    await enter(bench, traffic)
    for _ in range(8):
        await run(bench, traffic, rng.randint(50, 250))
        await rollback(bench, traffic, wait=rng.choice([0, 5, 20]))
    await run(bench, traffic, 200)
    assert len(bench.verified) > 10


@cocotb.test()
@cocotb.parametrize(mode=[MODE_ROLLBACK, MODE_DETECT])
async def back_to_back_boundaries(dut, mode):
    """A boundary in every cycle the checkpoint allows. In rollback mode the
    bank of every free slot is in retention, so as in detection-only mode
    boundaries follow in consecutive cycles while slots are free and no
    boundary waits for a bank to leave the off state."""
    rng = random.Random(36)
    bench = Bench(dut, rng, mode=mode)
    await bench.start()
    traffic = Traffic(bench, rng, boundary_rate=0.0, undo_rate=0.8 * (mode == MODE_ROLLBACK),
                      sig_delay=(2, 6), warn=False)
    await enter(bench, traffic)
    await run(bench, traffic, 30)
    traffic.boundary_rate = 1.0
    await run(bench, traffic, 600)
    cycles = bench.boundary_cycles
    runs = []
    length = 1
    for before, after in zip(cycles, cycles[1:]):
        if after == before + 1:
            length += 1
        else:
            runs.append((length, after - before))
            length = 1
    longest = max(length for length, _ in runs)
    dut._log.info("mode %d: %d boundaries, runs %s", mode, len(cycles), runs[:12])
    assert longest > 3, runs
    out = await bench.tick(traffic)
    if mode == MODE_ROLLBACK:
        assert PWR_OFF not in out["pwr"], out["pwr"]
    assert len(bench.verified) > 50


@cocotb.test()
async def wake_queue_keeps_writes(dut):
    """Slots opened without a warning queue their writes while waking."""
    rng = random.Random(26)
    bench = Bench(dut, rng)
    await bench.start()
    traffic = Traffic(bench, rng, boundary_rate=0.3, undo_rate=1.0, warn=False,
                      sig_delay=(3, 30))
    await enter(bench, traffic)
    queued = 0
    for _ in range(600):
        await bench.tick(traffic)
        queued += bin(dut.u_banks.push.value.to_unsigned()).count("1")
    dut._log.info("undo writes queued while waking: %d", queued)
    assert queued > 20
    # Every saved word is read back intact by a restore
    await rollback(bench, traffic, wait=20)


@cocotb.test()
async def restore_against_model(dut):
    """Restores from random histories match the model, then traffic resumes."""
    rng = random.Random(27)
    bench = Bench(dut, rng)
    await bench.start()
    traffic = Traffic(bench, rng, boundary_rate=0.1, undo_rate=0.7, sig_delay=(10, 60))
    await enter(bench, traffic)
    for round_no in range(6):
        await run(bench, traffic, rng.randint(150, 500))
        await rollback(bench, traffic, wait=rng.choice([0, 3, 20]))
    await run(bench, traffic, 300)
    assert len(bench.verified) > 10


@cocotb.test()
async def restore_corrects_and_reports(dut):
    """Single errors in undo words are corrected, double errors reported."""
    rng = random.Random(28)
    bench = Bench(dut, rng)
    await bench.start()
    traffic = Traffic(bench, rng, boundary_rate=0.1, undo_rate=0.6, sig_delay=(30, 90),
                      single_errors=0.2)
    await enter(bench, traffic)
    await run(bench, traffic, 400)
    await rollback(bench, traffic, wait=20)
    traffic.single_errors = 0.0
    traffic.double_errors = 0.05
    await run(bench, traffic, 400)
    await rollback(bench, traffic, wait=20)
    # An uncorrectable shadow word
    traffic.double_errors = 0.0
    await run(bench, traffic, 100)
    bench.shadow[50] ^= 0b11 << 10
    await rollback(bench, traffic, wait=20)


@cocotb.test()
async def restore_with_ram_upset(dut):
    """Upsets written into the undo RAM array itself."""
    rng = random.Random(29)
    bench = Bench(dut, rng)
    await bench.start()
    traffic = Traffic(bench, rng, boundary_rate=0.1, undo_rate=0.6, sig_delay=(40, 90))
    await enter(bench, traffic)
    await run(bench, traffic, 300)

    def upset(flips):
        def poke(bench):
            model = bench.model
            for index in model.live():
                slot = model.slots[index]
                if slot.dirty:
                    idx = sorted(slot.dirty)[0]
                    lane, code = slot.dirty[idx]
                    ram = dut.u_banks.g_slot[index].g_lane[lane].u_ram
                    mask = 0
                    for bit in rng.sample(range(72), flips):
                        mask |= 1 << bit
                    if MACRO:
                        data = ram.g_macro.u_low.mem_q
                        data_mask = mask & ((1 << DATA_W) - 1)
                        data.value = data.value.to_unsigned() ^ (data_mask << (DATA_W * idx))
                        check = ram.g_macro.u_high.mem_q
                        check_mask = mask >> DATA_W
                        check.value = check.value.to_unsigned() ^ (check_mask << (CHECK_WORD_W * idx))
                    else:
                        flat = ram.g_flop.mem_q.value.to_unsigned()
                        ram.g_flop.mem_q.value = flat ^ (mask << (72 * idx))
                    slot.dirty[idx] = (lane, code ^ mask)
                    return
        return poke

    await rollback(bench, traffic, wait=20, poke=upset(1))
    await run(bench, traffic, 300)
    await rollback(bench, traffic, wait=20, poke=upset(2))


@cocotb.test()
async def restore_from_shadow_only(dut):
    """With nothing saved the walk reads the shadow two entries a cycle."""
    rng = random.Random(30)
    bench = Bench(dut, rng, mode=MODE_DETECT)
    await bench.start()
    traffic = Traffic(bench, rng, undo_rate=0.0)
    await enter(bench, traffic)
    await run(bench, traffic, 50)
    bench.check_power = False
    took = await rollback(bench, traffic, wait=20)
    assert took == 48 + 5


@cocotb.test()
async def restore_worst_case_walk(dut):
    """Every entry saved in one RAM gives the longest walk, within budget."""
    rng = random.Random(32)
    bench = Bench(dut, rng)
    await bench.start()
    traffic = Traffic(bench, rng, boundary_rate=0.0, undo_rate=1.0, lanes=(0,))
    await enter(bench, traffic)
    await run(bench, traffic, 120)
    took = await rollback(bench, traffic, wait=20)
    # Selection two cycles, walk with the decoder pipeline 99 at most
    assert took == NUM_SHADOW + 5
    assert took <= 2 + 99


@cocotb.test()
async def reset_mid_traffic(dut):
    """Reset under traffic, then entry in the first cycle after it."""
    rng = random.Random(31)
    bench = Bench(dut, rng)
    await bench.start()
    traffic = Traffic(bench, rng, boundary_rate=0.2, undo_rate=0.8, warn=False)
    await enter(bench, traffic)
    await run(bench, traffic, 400)

    await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 0
    for _ in range(3):
        await ReadOnly()
        assert dut.used_o.value.to_unsigned() == 0
        assert dut.verified_o.value.to_unsigned() == 0
        assert int(dut.slot_ready_o.value) == 0
        assert dut.bank_pwr_o.value.to_unsigned() == 0
        assert dut.rest_wr_o.value.to_unsigned() == 0
        assert int(dut.restore_done_o.value) == 0
        assert dut.err_o.value.to_unsigned() == 0
        assert TARGET.unpack(dut.target_o.value.to_unsigned())["valid"] == 0
        await FallingEdge(dut.clk_i)
    bench.zero_inputs()
    dut.rst_ni.value = 1
    bench.model.reset()
    bench.eligible_since = None
    bench.wake_all = False
    bench.desired = [(PWR_OFF, bench.n)] * NUM_SLOTS

    # Entry in the first cycle after reset, traffic from the next
    traffic = Traffic(bench, rng, boundary_rate=0.2, undo_rate=0.8, warn=False)
    await bench.tick(lambda ready: {"entry": 1}, now=True)
    await bench.idle(20)
    traffic.resync()
    traffic.resync()
    await run(bench, traffic, 400)
    await rollback(bench, traffic, wait=20)
    assert len(bench.verified) > 5
