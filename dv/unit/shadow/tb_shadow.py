# =============================================================================
# tb_shadow.py
# Shadow unit: records, undo writes, restore ports, scrub
# =============================================================================

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge

from shadow_model import (SECDED72, CODE_LANES, CSR_BASE, EPOCH_LANES, ERR, ERR_SHADOW_ECC, IDX_LANES,
                          MODE_DETECT, MODE_ROLLBACK, NUM_SHADOW, REC_LANES, REST_LANES,
                          UNDO_LANES, ShadowModel, encode)

ENTRY_PC = 0x8000_0000
A0 = 9  # x10

# The entry array is held in column slices of the (72,64) code word
SLICES = 3
SLICE_BITS = 72 // SLICES
SLICE_MASK = (1 << SLICE_BITS) - 1

# -----------------------------------------------------------------------------
# Bench
# -----------------------------------------------------------------------------


def idle_rec():
    return {"valid": 0}


def write_rec(idx, data, last=1, next_pc=0):
    return {"valid": 1, "last": last, "shadow_hit": 1, "shadow_idx": idx, "wdata": data,
            "next_pc": next_pc, "dest": 1}


class Bench:
    """Drives one cycle per step and checks every output against the model.

    Inputs are driven after a falling edge. Outputs sampled there come from
    the previous rising edge, so undo writes of step n are checked at step
    n + 2, and the PC and read ports at step n + 1.
    """

    def __init__(self, dut):
        self.dut = dut
        self.model = ShadowModel()
        self.mode = MODE_ROLLBACK
        self.step_no = 0
        self.expect_undo = {}
        self.expect_rd = {}
        self.expect_pc = None
        self.errors = []
        self.undo_seen = 0
        self.check_undo = True
        self.undo_by_data = False

    async def start(self, mode=MODE_ROLLBACK):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk_i, 2, unit="ns").start())
        self.mode = mode
        self.zero_inputs()
        dut.rst_ni.value = 0
        await ClockCycles(dut.clk_i, 3)
        await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 1

    def zero_inputs(self):
        dut = self.dut
        dut.mode_i.value = self.mode
        dut.rec_i.value = 0
        dut.rec_epoch_i.value = 0
        dut.rd_idx_i.value = 0
        dut.wr_i.value = 0
        dut.init_i.value = 0
        dut.entry_pc_i.value = 0
        dut.pc_load_i.value = 0
        dut.pc_i.value = 0

    def sample(self):
        dut = self.dut
        undo = UNDO_LANES.unpack(dut.undo_wr_o.value.to_unsigned())
        expected = self.expect_undo.pop(self.step_no, [None, None])
        if self.check_undo:
            for lane in range(2):
                got = undo[lane]
                want = expected[lane]
                if want is None:
                    assert not got["valid"], f"step {self.step_no} lane {lane}: unexpected undo {got}"
                else:
                    assert got["valid"], f"step {self.step_no} lane {lane}: missing undo {want}"
                    key = (got["epoch"]["wrap"], got["epoch"]["slot"])
                    code = got["code"]
                    if self.undo_by_data:
                        # An upset not yet scrubbed reaches the undo word as it is
                        code = SECDED72.decode(code)[1]
                    assert (key, got["idx"], code) == (want["epoch"], want["idx"],
                                                       want["code"]), \
                        f"step {self.step_no} lane {lane}: undo {got} expected {want}"
                    self.undo_seen += 1
        rd_want = self.expect_rd.pop(self.step_no, None)
        if rd_want is not None:
            codes = CODE_LANES.unpack(dut.rd_code_o.value.to_unsigned())
            assert codes == rd_want, f"step {self.step_no}: read {codes} expected {rd_want}"
        if self.expect_pc is not None:
            assert dut.pc_o.value.to_unsigned() == self.expect_pc, f"step {self.step_no}: pc"
        err = ERR.unpack(dut.err_o.value.to_unsigned())
        if err["valid"]:
            self.errors.append(err)

    async def step(self, recs=None, epochs=None, rd_idx=None, restore=None, init=False,
                   pc_load=None, now=False):
        """One clock cycle of inputs."""
        dut = self.dut
        if not now:
            await FallingEdge(dut.clk_i)
        self.sample()
        self.zero_inputs()
        n = self.step_no
        if init:
            dut.init_i.value = 1
            dut.entry_pc_i.value = ENTRY_PC
            self.model.init(ENTRY_PC)
            # Records in flight are dropped by init
            self.expect_undo.pop(n + 1, None)
        if recs is not None:
            epochs = epochs or [{"wrap": 0, "slot": 0}] * 2
            dut.rec_i.value = REC_LANES.pack(recs)
            dut.rec_epoch_i.value = EPOCH_LANES.pack(epochs)
            undo = self.model.cycle(recs, epochs, self.mode)
            if any(undo):
                self.expect_undo[n + 2] = undo
        if restore is not None:
            dut.wr_i.value = REST_LANES.pack(
                [{"valid": 1, "idx": idx, "data": data} if idx is not None else {}
                 for idx, data in restore])
            for idx, data in restore:
                if idx is not None:
                    self.model.restore(idx, data)
        if pc_load is not None:
            dut.pc_load_i.value = 1
            dut.pc_i.value = pc_load
            self.model.pc = pc_load
            self.model.reopen()
        if rd_idx is not None:
            dut.rd_idx_i.value = IDX_LANES.pack(rd_idx)
            self.expect_rd[n + 1] = [self.model.entries[i] for i in rd_idx]
        self.expect_pc = self.model.pc if (init or pc_load is not None or recs is not None) \
            else self.expect_pc
        self.step_no += 1

    async def settle(self, cycles=4):
        for _ in range(cycles):
            await self.step()

    async def read_all(self):
        """Read every entry through both ports and compare with the model."""
        await self.settle()
        for idx in range(0, NUM_SHADOW, 2):
            pair = [idx, min(idx + 1, NUM_SHADOW - 1)]
            await self.step(rd_idx=pair)
        await self.settle(2)

    def slices(self):
        """Entry arrays of the column slices, lowest code bits first."""
        return [self.dut.g_slice[k].u_array.entry_q for k in range(SLICES)]

    def entry(self, idx):
        code = 0
        for k, array in enumerate(self.slices()):
            flat = array.value.to_unsigned()
            code |= ((flat >> (SLICE_BITS * idx)) & SLICE_MASK) << (SLICE_BITS * k)
        return code

    def poke_entry(self, idx, code):
        mask = SLICE_MASK << (SLICE_BITS * idx)
        for k, array in enumerate(self.slices()):
            flat = array.value.to_unsigned()
            part = (code >> (SLICE_BITS * k)) & SLICE_MASK
            array.value = (flat & ~mask) | (part << (SLICE_BITS * idx))


# -----------------------------------------------------------------------------
# Stimulus
# -----------------------------------------------------------------------------

class Stream:
    """Random leading-core record stream with epochs and boundaries."""

    def __init__(self, rng, hot=None):
        self.rng = rng
        self.epoch = 0
        self.pc = 0x1000
        self.left = 0
        self.hot = hot

    def epoch_struct(self):
        return {"wrap": (self.epoch >> 3) & 1, "slot": self.epoch & 7}

    def record(self):
        rng = self.rng
        if self.left == 0:
            self.left = rng.choice([1, 1, 1, 1, 2, 3])
        self.left -= 1
        last = int(self.left == 0)
        rec = {"valid": 1, "last": last, "pc": self.pc, "insn": rng.getrandbits(32)}
        if rng.random() < 0.85:
            pool = self.hot if self.hot and rng.random() < 0.6 else range(NUM_SHADOW)
            rec.update(shadow_hit=1, shadow_idx=rng.choice(list(pool)),
                       wdata=rng.getrandbits(64), dest=rng.randrange(1, 4))
        if last:
            self.pc += 4
            rec["next_pc"] = self.pc
        epoch = self.epoch_struct()
        # Boundaries only after an instruction's last record
        if last and rng.random() < 0.12:
            self.epoch = (self.epoch + 1) & 15
        return rec, epoch

    def cycle(self):
        recs, epochs = [], []
        for lane in range(2):
            if self.rng.random() < 0.8 and (lane == 0 or recs[0]["valid"]):
                rec, epoch = self.record()
            else:
                rec, epoch = idle_rec(), self.epoch_struct()
            recs.append(rec)
            epochs.append(epoch)
        return recs, epochs


# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------

@cocotb.test()
async def random_stream_undo_writes(dut):
    """Random records with multi-record instructions match the model."""
    rng = random.Random(11)
    bench = Bench(dut)
    await bench.start()
    await bench.step(init=True)
    await bench.read_all()
    stream = Stream(rng, hot=[A0, 1, 2, CSR_BASE + 22, 40])
    for _ in range(3000):
        recs, epochs = stream.cycle()
        await bench.step(recs, epochs)
    await bench.read_all()
    assert bench.undo_seen > 500, bench.undo_seen
    assert bench.errors == [], bench.errors


@cocotb.test()
async def boundary_between_lanes(dut):
    """A boundary between dependent lanes saves the value after lane 0."""
    bench = Bench(dut)
    await bench.start()
    await bench.step(init=True)
    epoch_e = {"wrap": 0, "slot": 3}
    epoch_f = {"wrap": 0, "slot": 4}
    # lui a0 (last of E) and addi a0, a0 (first of E+1) in one cycle
    await bench.step([write_rec(A0, 0x12345000, next_pc=0x104),
                      write_rec(A0, 0x12345678, next_pc=0x108)], [epoch_e, epoch_f])
    await bench.step([write_rec(A0, 0x1, next_pc=0x10C), idle_rec()], [epoch_f, epoch_f])
    await bench.settle()
    assert bench.undo_seen == 2
    assert bench.model.entries[A0] == encode(1)
    await bench.read_all()
    assert bench.errors == []


@cocotb.test()
async def same_entry_same_cycle(dut):
    """Both lanes on one entry in one epoch give one first write."""
    rng = random.Random(13)
    bench = Bench(dut)
    await bench.start()
    await bench.step(init=True)
    epoch = {"wrap": 1, "slot": 6}
    for idx in (0, 30, 31, 62, 63, 94):
        first, second = rng.getrandbits(64), rng.getrandbits(64)
        await bench.step([write_rec(idx, first, last=0), write_rec(idx, second)], [epoch] * 2)
    # Back-to-back writes in the next cycles hit in the same epoch
    for idx in (0, 94):
        await bench.step([write_rec(idx, 5), write_rec(idx + 1 if idx < 94 else 93, 6)],
                         [epoch] * 2)
    await bench.settle()
    assert bench.undo_seen == 6 + 2
    await bench.read_all()


@cocotb.test()
async def back_to_back_forwarding(dut):
    """Writes to one entry in consecutive cycles across boundaries."""
    rng = random.Random(14)
    bench = Bench(dut)
    await bench.start()
    await bench.step(init=True)
    stream = Stream(rng, hot=[A0])
    for _ in range(600):
        recs, epochs = stream.cycle()
        await bench.step(recs, epochs)
    await bench.read_all()
    assert bench.undo_seen > 50


@cocotb.test()
async def detect_mode_no_undo(dut):
    """In detection-only mode the shadow updates and no undo write leaves."""
    rng = random.Random(15)
    bench = Bench(dut)
    await bench.start(mode=MODE_DETECT)
    await bench.step(init=True)
    stream = Stream(rng)
    for _ in range(500):
        recs, epochs = stream.cycle()
        await bench.step(recs, epochs)
    await bench.read_all()
    assert bench.undo_seen == 0


@cocotb.test()
async def restore_writes_and_pc_load(dut):
    """Restore writes reach the entries, PC load and init set the PC."""
    rng = random.Random(16)
    bench = Bench(dut)
    await bench.start()
    await bench.step(init=True)
    await bench.settle(2)
    values = {idx: rng.getrandbits(64) for idx in range(NUM_SHADOW)}
    for idx in range(0, NUM_SHADOW, 2):
        second = idx + 1 if idx + 1 < NUM_SHADOW else None
        await bench.step(restore=[(idx, values[idx]),
                                  (second, values.get(second, 0))])
    await bench.step(pc_load=0x4000_0000)
    await bench.read_all()
    # The reopened epoch sees every entry as unwritten again
    epoch = {"wrap": 0, "slot": 0}
    await bench.step([write_rec(5, 1), write_rec(6, 2)], [epoch] * 2)
    await bench.settle()
    assert bench.undo_seen == 2


@cocotb.test()
async def scrub_corrects_single_error(dut):
    """An injected single-bit error is corrected by the scrub."""
    rng = random.Random(17)
    bench = Bench(dut)
    await bench.start()
    await bench.step(init=True)
    await bench.settle(2)
    for idx in (3, 50, 90):
        bench.model.entries[idx] = encode(rng.getrandbits(64))
        await bench.step(restore=[(idx, bench.model.entries[idx] & ((1 << 64) - 1)),
                                  (None, 0)])
    await bench.settle(3)
    for idx, bit in ((3, 7), (50, 70), (90, 40)):
        await FallingEdge(dut.clk_i)
        bench.poke_entry(idx, bench.entry(idx) ^ (1 << bit))
    await bench.settle(2 * NUM_SHADOW + 4)
    for idx in (3, 50, 90):
        assert bench.entry(idx) == bench.model.entries[idx], f"entry {idx} not corrected"
    await bench.read_all()
    assert bench.errors == []


@cocotb.test()
async def scrub_under_traffic(dut):
    """Upsets during random traffic: scrub and record writes never collide."""
    rng = random.Random(19)
    bench = Bench(dut)
    await bench.start()
    await bench.step(init=True)
    bench.undo_by_data = True
    stream = Stream(rng, hot=[A0, 1, 2, 3, 4, 5])
    upsets = 0
    for cycle in range(3000):
        if cycle % 7 == 0:
            await FallingEdge(dut.clk_i)
            idx = rng.choice([A0, 1, 2, 3, 4, 5, rng.randrange(NUM_SHADOW)])
            # One upset per word at a time, and the model keeps the clean word
            if bench.entry(idx) == bench.model.entries[idx]:
                bench.poke_entry(idx, bench.entry(idx) ^ (1 << rng.randrange(72)))
                upsets += 1
            recs, epochs = stream.cycle()
            await bench.step(recs, epochs, now=True)
        else:
            recs, epochs = stream.cycle()
            await bench.step(recs, epochs)
    await bench.settle(2 * NUM_SHADOW + 4)
    for idx in range(NUM_SHADOW):
        assert bench.entry(idx) == bench.model.entries[idx], f"entry {idx}"
    assert upsets > 200, upsets
    assert bench.errors == [], bench.errors


@cocotb.test()
async def scrub_poisons_double_error(dut):
    """A double error is reported once, and a record write clears it."""
    bench = Bench(dut)
    await bench.start()
    await bench.step(init=True)
    await bench.settle(3)
    idx = 20
    await FallingEdge(dut.clk_i)
    bench.poke_entry(idx, bench.entry(idx) ^ 0b101)
    await bench.settle(3 * NUM_SHADOW)
    assert len(bench.errors) == 1, bench.errors
    assert bench.errors[0]["cause"] == ERR_SHADOW_ECC
    assert bench.errors[0]["addr"] == idx
    # A full write replaces the word
    bench.check_undo = False
    await bench.step([write_rec(idx, 77), idle_rec()])
    await bench.settle(2 * NUM_SHADOW)
    assert len(bench.errors) == 1, bench.errors
    assert bench.entry(idx) == encode(77)


@cocotb.test()
async def reset_mid_traffic(dut):
    """Reset under traffic, then init and records from the first cycle."""
    rng = random.Random(18)
    bench = Bench(dut)
    await bench.start()
    await bench.step(init=True)
    stream = Stream(rng)
    for _ in range(200):
        recs, epochs = stream.cycle()
        await bench.step(recs, epochs)
    # Reset with records still in flight
    recs, epochs = stream.cycle()
    await FallingEdge(dut.clk_i)
    dut.rec_i.value = REC_LANES.pack(recs)
    dut.rst_ni.value = 0
    await FallingEdge(dut.clk_i)
    assert dut.undo_wr_o.value.to_unsigned() == 0
    assert dut.err_o.value.to_unsigned() == 0
    assert dut.pc_o.value.to_unsigned() == 0
    await ClockCycles(dut.clk_i, 2)
    await FallingEdge(dut.clk_i)
    bench.zero_inputs()
    dut.rst_ni.value = 1
    bench.model = ShadowModel()
    bench.expect_undo.clear()
    bench.expect_rd.clear()
    bench.expect_pc = None
    # init in the first cycle after reset, records right behind it
    bench.step_no += 1
    dut.init_i.value = 1
    dut.entry_pc_i.value = ENTRY_PC
    bench.model.init(ENTRY_PC)
    bench.expect_pc = ENTRY_PC
    stream = Stream(rng)
    for _ in range(300):
        recs, epochs = stream.cycle()
        await bench.step(recs, epochs)
    await bench.read_all()
    assert bench.errors == []


@cocotb.test()
async def rollback_saves_first_writes_again(dut):
    """After a rollback the reopened target epoch saves its first writes
    again, both with the restore walk and with the PC load alone."""
    rng = random.Random(20)
    bench = Bench(dut)
    await bench.start()
    await bench.step(init=True)
    await bench.settle(2)
    target = {"wrap": 0, "slot": 3}
    younger = {"wrap": 0, "slot": 4}
    for walk in (True, False):
        start = [bench.model.entries[idx] & ((1 << 64) - 1) for idx in range(NUM_SHADOW)]
        await bench.step([write_rec(5, rng.getrandbits(64)), write_rec(6, rng.getrandbits(64))],
                         [target] * 2)
        await bench.step([write_rec(40, rng.getrandbits(64)), write_rec(5, rng.getrandbits(64))],
                         [target] * 2)
        await bench.step([write_rec(5, rng.getrandbits(64)), write_rec(70, rng.getrandbits(64))],
                         [younger] * 2)
        await bench.settle(3)
        seen = bench.undo_seen
        await bench.step(pc_load=0x8000_1000)
        if walk:
            for idx in range(0, NUM_SHADOW, 2):
                second = idx + 1 if idx + 1 < NUM_SHADOW else None
                await bench.step(restore=[(idx, start[idx]),
                                          (second, start[second] if second else 0)])
        await bench.settle(2)
        # Re-execution in the target epoch: every entry is unwritten again
        await bench.step([write_rec(5, rng.getrandbits(64)), write_rec(6, rng.getrandbits(64))],
                         [target] * 2)
        await bench.step([write_rec(40, rng.getrandbits(64)), idle_rec()], [target] * 2)
        await bench.settle(3)
        assert bench.undo_seen - seen == 3, (walk, bench.undo_seen - seen)
    if walk:
        await bench.read_all()
    assert bench.errors == []


@cocotb.test()
async def poisoned_entry_read_in_restore(dut):
    """A poisoned entry and an uncorrectable word the scrub has not reached
    are read out unchanged, so the restore walk's decoder finds them (cause
    9 there). The scrub reports the poison once, and the restore write of the
    entry clears it."""
    rng = random.Random(21)
    bench = Bench(dut)
    await bench.start()
    await bench.step(init=True)
    await bench.settle(3)
    poisoned = 20
    await FallingEdge(dut.clk_i)
    bench.poke_entry(poisoned, bench.entry(poisoned) ^ 0b11 << 9)
    await bench.settle(3 * NUM_SHADOW)
    assert [(err["cause"], err["addr"]) for err in bench.errors] == [(ERR_SHADOW_ECC, poisoned)]
    assert int(dut.poison_q.value) >> poisoned & 1

    # Restore reads. The fresh upset is placed just behind the scrub
    # pointer, so the walk writes it before the scrub comes round.
    await FallingEdge(dut.clk_i)
    fresh = (int(dut.scrub_ptr_q.value) - 8) % NUM_SHADOW
    assert fresh != poisoned
    bench.model.entries[poisoned] = bench.entry(poisoned)
    bench.model.entries[fresh] = bench.entry(fresh) ^ 0b101 << 30
    bench.poke_entry(fresh, bench.model.entries[fresh])
    for idx in (poisoned, fresh):
        assert SECDED72.decode(bench.model.entries[idx])[3], f"entry {idx} is not uncorrectable"
    await bench.step(rd_idx=[poisoned, fresh], now=True)
    await bench.settle(1)

    # The walk writes both entries, which clears the poison for good
    values = [rng.getrandbits(64), rng.getrandbits(64)]
    await bench.step(pc_load=0x8000_2000)
    await bench.step(restore=[(poisoned, values[0]), (fresh, values[1])])
    await bench.settle(3 * NUM_SHADOW)
    assert int(dut.poison_q.value) == 0
    assert len(bench.errors) == 1, bench.errors
    assert bench.entry(poisoned) == encode(values[0]) and bench.entry(fresh) == encode(values[1])
