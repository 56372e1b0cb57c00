# =============================================================================
# tb_undo_pair.py
# Shadow and checkpoint together: rollback restores the boundary state
# =============================================================================

import random
import sys
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "shadow"))

from ckpt_model import BOUNDARY, ERR, SIG_RESULT, TARGET, VERIFIED, encode, next_epoch  # noqa: E402
from shadow_model import CSR_RESET, CSR_BASE, EPOCH_LANES, NUM_SHADOW, REC_LANES  # noqa: E402
from tb.shadow_words import ShadowWords  # noqa: E402

ENTRY_PC = 0x8000_0000
MODE_ROLLBACK = 2
A0 = 9
MINSTRET, MCYCLE = CSR_BASE + 1, CSR_BASE + 2


def epoch_dict(epoch):
    return {"wrap": epoch[0], "slot": epoch[1]}


class Program:
    """Leading-core records with the architectural state in program order."""

    def __init__(self, rng, hot):
        self.rng = rng
        self.hot = hot
        self.regs = [CSR_RESET[i - CSR_BASE] if i >= CSR_BASE else 0 for i in range(NUM_SHADOW)]
        self.pc = ENTRY_PC
        self.count = 0
        self.pending = []

    def next_record(self):
        rng = self.rng
        if not self.pending:
            length = rng.choice([1, 1, 1, 2, 3])
            for k in range(length):
                idx = rng.choice(self.hot) if rng.random() < 0.5 else rng.randrange(NUM_SHADOW)
                self.pending.append({"idx": idx, "data": rng.getrandbits(64),
                                     "last": k == length - 1})
        return self.pending.pop(0)

    def apply(self, record):
        self.regs[record["idx"]] = record["data"]
        if record["last"]:
            self.pc += 4
            self.count += 1

    def rec_struct(self, record):
        return {"valid": 1, "last": int(record["last"]), "shadow_hit": 1,
                "shadow_idx": record["idx"], "wdata": record["data"],
                "next_pc": self.pc + 4 if record["last"] else 0, "dest": 1}


class Pair:
    def __init__(self, dut, rng):
        self.dut = dut
        self.rng = rng
        self.n = 0
        self.errors = []
        self.verified = []
        self.mcycle = 0
        self.free = 0
        self.free_run = False
        self.ready = 0

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk_i, 2, unit="ns").start())
        self.zero()
        dut.rst_ni.value = 0
        await ClockCycles(dut.clk_i, 3)
        await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 1

    def zero(self):
        dut = self.dut
        dut.mode_i.value = MODE_ROLLBACK
        dut.entry_pc_i.value = ENTRY_PC
        for name in ("entry_i", "rec_i", "rec_epoch_i", "boundary_i", "sig_result_i",
                     "freeze_i", "wake_warn_i", "wake_all_i", "restore_start_i", "pc_load_i",
                     "lead_run_i"):
            getattr(dut, name).value = 0
        dut.store_seq_i.value = 0

    async def tick(self, **inputs):
        """One cycle. Returns the outputs once the cycle has settled."""
        dut = self.dut
        await FallingEdge(dut.clk_i)
        # A boundary follows the slot_ready of the previous cycle
        if callable(inputs.get("make")):
            inputs = inputs["make"](self.ready)
        self.zero()
        for name, value in inputs.items():
            getattr(dut, name).value = value
        await ReadOnly()
        out = {
            "verified": VERIFIED.unpack(dut.verified_o.value.to_unsigned()),
            "target": TARGET.unpack(dut.target_o.value.to_unsigned()),
            "done": int(dut.restore_done_o.value),
            "pc": dut.pc_o.value.to_unsigned(),
        }
        self.ready = int(dut.slot_ready_o.value)
        for name in ("shadow_err_o", "ckpt_err_o"):
            err = ERR.unpack(getattr(dut, name).value.to_unsigned())
            if err["valid"]:
                self.errors.append((self.n, name, err))
        if out["verified"]["valid"]:
            self.verified.append((out["verified"]["epoch"]["wrap"],
                                  out["verified"]["epoch"]["slot"]))
        # The mcycle mirror counts the cycles the leading core runs, and the
        # free-running count every cycle from the first of them
        if inputs.get("entry_i"):
            self.mcycle = 0
            self.free = 0
            self.free_run = False
        else:
            if inputs.get("lead_run_i"):
                self.mcycle += 1
            if self.free_run or inputs.get("lead_run_i"):
                self.free += 1
                self.free_run = True
        self.n += 1
        return out

    def entry(self, idx):
        return ShadowWords(self.dut.u_shadow).read(idx)


class Run:
    """Records, boundaries and verdicts, with a state snapshot per boundary."""

    def __init__(self, pair, rng, hot):
        self.pair = pair
        self.rng = rng
        self.program = Program(rng, hot)
        self.epoch = (0, 0)
        self.snapshots = {(0, 0): (list(self.program.regs), ENTRY_PC, 0, 0, pair.entered)}
        self.pending_sig = []
        self.boundary_rate = 0.15
        self.cooldown = 0

    def __call__(self, ready):
        rng = self.rng
        program = self.program
        recs, epochs = [{}, {}], [epoch_dict(self.epoch)] * 2
        inputs = {"lead_run_i": 1}
        place = None
        if self.cooldown:
            self.cooldown -= 1
        elif ready and rng.random() < self.boundary_rate:
            # Before lane 0, or between the lanes when lane 0 ends an instruction
            place = 0 if rng.random() < 0.5 else 1

        for lane in range(2):
            if rng.random() < 0.2 and lane == 0:
                break
            if place == lane and program.pending:
                place = None
            if place == lane:
                new = next_epoch(self.epoch)
                self.snapshots[new] = (list(program.regs), program.pc, program.count,
                                       self.pair.mcycle, self.pair.free)
                inputs["boundary_i"] = BOUNDARY.pack(
                    valid=1, epoch=epoch_dict(new), count=program.count,
                    start_pc=program.pc, store_seq=0)
                self.pending_sig.append((self.pair.n + rng.randint(4, 25), self.epoch))
                self.epoch = new
                self.cooldown = 2
            record = program.next_record()
            recs[lane] = program.rec_struct(record)
            epochs = list(epochs)
            epochs[lane] = epoch_dict(self.epoch)
            program.apply(record)

        inputs["rec_i"] = REC_LANES.pack(recs)
        inputs["rec_epoch_i"] = EPOCH_LANES.pack(epochs)
        due = [item for item in self.pending_sig if item[0] <= self.pair.n]
        if due:
            item = min(due)
            self.pending_sig.remove(item)
            inputs["sig_result_i"] = SIG_RESULT.pack(valid=1, epoch=epoch_dict(item[1]),
                                                     match=1)
        return inputs


async def rollback(pair, run):
    """Freeze, restore, and compare the shadow with the target's snapshot."""
    dut = pair.dut
    for _ in range(4):
        await pair.tick(freeze_i=1)
    out = await pair.tick(freeze_i=1, wake_all_i=1)
    target = (out["target"]["epoch"]["wrap"], out["target"]["epoch"]["slot"])
    regs, start_pc, count, mcycle, cycle = run.snapshots[target]
    assert out["target"]["start_pc"] == start_pc
    assert out["target"]["count"] == count
    for _ in range(rng_wait(run)):
        await pair.tick(freeze_i=1)
    # minstret is the count at the boundary. mcycle is its value there plus
    # every cycle since, up to the cycle the walk writes it, so time moves on
    # across the rollback.
    regs = list(regs)
    regs[MINSTRET] = count
    earliest = (mcycle + pair.free - cycle) & ((1 << 64) - 1)
    await pair.tick(freeze_i=1, restore_start_i=1)
    cycles = 0
    while not (await pair.tick(freeze_i=1))["done"]:
        cycles += 1
        assert cycles < 200, "restore did not finish"
    # Restore writes land in the shadow two cycles later
    await pair.tick(freeze_i=1)
    await pair.tick(freeze_i=1, pc_load_i=1)
    out = await pair.tick()
    assert out["pc"] == start_pc
    restored = pair.entry(MCYCLE) & ((1 << 64) - 1)
    latest = (mcycle + pair.free - cycle) & ((1 << 64) - 1)
    assert earliest <= restored <= latest, \
        f"mcycle restored {restored:#x}, expected {earliest:#x} to {latest:#x}"
    regs[MCYCLE] = restored
    pair.mcycle = restored
    for idx in range(NUM_SHADOW):
        assert pair.entry(idx) == encode(regs[idx]), \
            f"entry {idx} after rollback to {target}: {pair.entry(idx):#x} " \
            f"expected {encode(regs[idx]):#x}"
    dut._log.info("rollback to %s after %d verified epochs", target, len(pair.verified))

    # Execution resumes from the target boundary
    program = run.program
    program.regs = list(regs)
    program.pc = start_pc
    program.count = count
    program.pending = []
    run.epoch = target
    run.pending_sig = []
    run.snapshots = {target: run.snapshots[target]}
    return target


def rng_wait(run):
    return run.rng.choice([0, 2, 10, 20])


async def enter(pair):
    await pair.tick(entry_i=1)
    pair.entered = pair.n
    for _ in range(20):
        await pair.tick()


@cocotb.test()
async def rollback_restores_boundary_state(dut):
    """Random streams with split boundaries roll back to the target state."""
    rng = random.Random(41)
    pair = Pair(dut, rng)
    await pair.start()
    await enter(pair)
    run = Run(pair, rng, hot=[A0, 1, 2, 3, 40, CSR_BASE + 13])
    for _ in range(8):
        for _ in range(rng.randint(60, 300)):
            await pair.tick(make=run)
        await rollback(pair, run)
    for _ in range(100):
        await pair.tick(make=run)
    assert pair.errors == [], pair.errors
    assert len(pair.verified) > 20


@cocotb.test()
async def dependent_pair_across_boundary(dut):
    """lui ends epoch E in lane 0 and addi starts E+1 in lane 1 on one register."""
    rng = random.Random(42)
    pair = Pair(dut, rng)
    await pair.start()
    await enter(pair)
    e0, e1 = (0, 0), (0, 1)
    recs = [{"valid": 1, "last": 1, "shadow_hit": 1, "shadow_idx": A0,
             "wdata": 0x12345000, "next_pc": ENTRY_PC + 4, "dest": 1},
            {"valid": 1, "last": 1, "shadow_hit": 1, "shadow_idx": A0,
             "wdata": 0x12345678, "next_pc": ENTRY_PC + 8, "dest": 1}]
    await pair.tick(rec_i=REC_LANES.pack(recs),
                    rec_epoch_i=EPOCH_LANES.pack([epoch_dict(e0), epoch_dict(e1)]),
                    boundary_i=BOUNDARY.pack(valid=1, epoch=epoch_dict(e1), count=1,
                                             start_pc=ENTRY_PC + 4, store_seq=0))
    await pair.tick(sig_result_i=SIG_RESULT.pack(valid=1, epoch=epoch_dict(e0), match=1))
    for _ in range(6):
        out = await pair.tick()
    # E verified, so E+1 is the target
    assert pair.verified == [e0]
    assert (out["target"]["epoch"]["wrap"], out["target"]["epoch"]["slot"]) == e1
    run = Run(pair, rng, hot=[A0])
    regs = run.program.regs
    regs[A0] = 0x12345000
    run.snapshots = {e1: (list(regs), ENTRY_PC + 4, 1, 0, 0)}
    run.epoch = e1
    await rollback(pair, run)
    assert pair.entry(A0) == encode(0x12345000)
