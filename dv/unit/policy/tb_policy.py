# =============================================================================
# tb_policy.py
# Policy unit tests against the cycle model
# =============================================================================

import random
import sys
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

sys.path.insert(0, str(Path(__file__).resolve().parents[2]))
sys.path.insert(0, str(Path(__file__).resolve().parent))
from tb.kun_types import Array, Struct  # noqa: E402
from policy_model import (  # noqa: E402
    MODE_DETECT,
    MODE_ROLLBACK,
    MODE_SPLIT,
    TRIG_CLOSE,
    TRIG_DEVICE,
    TRIG_INSN,
    TRIG_IRQ,
    TRIG_ROLLBACK,
    TRIG_STORE,
    Inputs,
    PolicyModel,
    default_cfg,
    empty_rec,
)

# -----------------------------------------------------------------------------
# Layouts
# -----------------------------------------------------------------------------

CAUSE = Struct("kun_cause_t", [("intr", 1), ("code", 5)])
REC = Struct("kun_rec_t", [("valid", 1), ("last", 1), ("store", 1), ("device", 1), ("pc", 64),
                           ("next_pc", 64), ("insn", 32), ("dest", 2), ("dest_idx", 12),
                           ("shadow_hit", 1), ("shadow_idx", 7), ("wdata", 64), ("trap", 1),
                           ("cause", CAUSE)])
LANES = Array("kun_rec_lanes_t", REC, 2)
EPOCH = Struct("kun_epoch_t", [("wrap", 1), ("slot", 3)])
EPOCHS = Array("rec_epoch", 4, 2)
BOUNDARY = Struct("kun_boundary_t", [("valid", 1), ("trigger", 3), ("epoch", 4), ("count", 64),
                                     ("start_pc", 64), ("store_seq", 32)])
TARGET = Struct("kun_target_t", [("valid", 1), ("logged", 1), ("epoch", 4), ("count", 64),
                                 ("start_pc", 64), ("store_seq", 32)])
CFG = Struct("kun_cfg_t", [("mode_req", 2), ("skew", 3), ("lock_entry_pc", 64),
                           ("split_entry_pc", 128), ("dist_min", 32), ("dist_max", 32),
                           ("mark1", 32), ("mark2", 32), ("cb_util_mark", 4),
                           ("sb_util_mark", 7), ("store_thresh", 6), ("store_age_limit", 16),
                           ("retry_limit", 8), ("crc_watchdog", 16), ("ack_timeout", 16),
                           ("dev_enable", 8), ("dev_base", 320), ("dev_limit", 320),
                           ("irq_bus_err_en", 1)])

MAX_ERRORS = 10

# -----------------------------------------------------------------------------
# Record streams
# -----------------------------------------------------------------------------


class Program:
    """Builds records of consecutive instructions at 4-byte steps."""

    def __init__(self, pc=0x8000_0000):
        self.pc = pc

    def insn(self, records=1, store=False, device=False, trap=False, intr=False, target=None):
        pc = self.pc
        next_pc = target if target is not None else pc + 4
        out = []
        for index in range(records):
            rec = empty_rec()
            rec.update(valid=1, last=int(index == records - 1), pc=pc, next_pc=next_pc,
                       insn=0x13 + index, trap=int(trap))
            rec["cause"] = {"intr": int(intr), "code": 7 if trap else 0}
            if store and index == records - 1:
                rec.update(store=1, device=int(device), wdata=0x1000_0000 if device else 0x8000_4000)
            out.append(rec)
        self.pc = next_pc
        return out


def pack(records, rng, two=0.5, gap=0.1):
    """Spread records over cycles, zero to two per cycle, lane 0 first."""
    cycles = []
    index = 0
    while index < len(records):
        if rng.random() < gap:
            cycles.append([])
            continue
        take = 2 if (rng.random() < two and index + 1 < len(records)) else 1
        cycles.append(records[index:index + take])
        index += take
    return cycles


def stores_in(group):
    return sum(1 for r in group if r["valid"] and r["last"] and r["store"])


def lanes_of(group):
    rec = [empty_rec(), empty_rec()]
    for lane, r in enumerate(group):
        rec[lane] = r
    return rec


# -----------------------------------------------------------------------------
# Checkpoint readiness
# -----------------------------------------------------------------------------

WAKE_OFF = 8


class SlotReady:
    """slot_ready as the checkpoint unit drives it: a boundary on boundary_o
    takes the next slot, so readiness is that of the slot after it. With
    banks, the bank of every free slot is woken from off when the bench
    starts, which takes WAKE_OFF cycles, and a slot opens only with its bank
    awake. Slots are freed at once, so only cb_used limits the count."""

    def __init__(self, banks):
        self.banks = banks
        self.next = 0
        self.wake_start = {}

    def __call__(self, cycle, on_output, used):
        awake = {slot: cycle - start >= WAKE_OFF for slot, start in self.wake_start.items()}
        slot = (self.next + 1) % 8 if on_output else self.next
        ready = used + int(on_output) < 8 and (not self.banks or awake.get(slot, False))
        if on_output:
            self.next = (self.next + 1) % 8
        self.wake_start = {slot: self.wake_start.get(slot, cycle + 1) for slot in range(8)}
        return int(ready)


# -----------------------------------------------------------------------------
# Bench
# -----------------------------------------------------------------------------


class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.model = PolicyModel()
        self.expected = self.model.out
        self.errors = []
        self.boundaries = []
        self.places = {}
        self.acks = 0
        self.warn_cycles = 0
        self.hold_cycles = 0
        self.takes = []
        self.cycle = 0
        self.in_reset = True
        self.cfg = default_cfg()
        self.slot_ready = None

    async def start(self):
        cocotb.start_soon(Clock(self.dut.clk_i, 2, unit="ns").start())
        self._apply(Inputs(cfg=self.cfg))
        await self.reset()

    async def reset(self, cycles=3, first=None):
        """Hold reset, then release it with the first cycle's inputs applied."""
        self.dut.rst_ni.value = 0
        self.in_reset = True
        self.model.reset()
        for _ in range(cycles):
            await FallingEdge(self.dut.clk_i)
            self.cycle += 1
            self._check_idle()
        self.dut.rst_ni.value = 1
        self.in_reset = False
        first = first or self.inputs()
        self._apply(first)
        self.expected = self.model.step(first)

    def _apply(self, inp):
        dut = self.dut
        dut.rec_i.value = LANES.pack(inp.rec)
        dut.count_load_i.value = inp.count_load
        dut.target_i.value = TARGET.pack(dict(inp.target, valid=inp.count_load))
        dut.resumed_i.value = inp.resumed
        dut.close_after_i.value = inp.close_after
        dut.slot_ready_i.value = inp.slot_ready
        dut.stop_i.value = inp.stop
        dut.close_req_i.value = inp.close_req
        dut.cb_used_i.value = inp.cb_used
        dut.sb_used_i.value = inp.sb_used
        dut.mode_i.value = inp.mode
        dut.store_take_i.value = inp.store_take
        cfg = dict(inp.cfg)
        dut.cfg_i.value = CFG.pack(cfg)

    def _error(self, text):
        if len(self.errors) < MAX_ERRORS:
            self.dut._log.error(text)
        self.errors.append(text)

    def _check_idle(self):
        dut = self.dut
        if (int(dut.boundary_o.value) != 0 or int(dut.close_ack_o.value)
                or int(dut.wake_warn_o.value) or int(dut.store_hold_o.value)):
            self._error(f"cycle {self.cycle}: outputs not idle in reset")

    def _compare(self):
        dut = self.dut
        exp = self.expected
        rec = LANES.unpack(dut.rec_o.value)
        epochs = EPOCHS.unpack(dut.rec_epoch_o.value)
        bnd = BOUNDARY.unpack(dut.boundary_o.value)
        ack = int(dut.close_ack_o.value)
        warn = int(dut.wake_warn_o.value)
        hold = int(dut.store_hold_o.value)
        if LANES.pack(rec) != LANES.pack(exp.rec):
            self._error(f"cycle {self.cycle}: rec_o differs")
        for lane in range(2):
            if exp.rec[lane]["valid"] and epochs[lane] != exp.rec_epoch[lane]:
                self._error(f"cycle {self.cycle}: lane {lane} epoch {epochs[lane]}, "
                            f"model {exp.rec_epoch[lane]}")
        if bnd["valid"] != exp.boundary["valid"] or (bnd["valid"] and bnd != exp.boundary):
            self._error(f"cycle {self.cycle}: boundary {bnd}, model {exp.boundary}")
        if ack != exp.close_ack:
            self._error(f"cycle {self.cycle}: close_ack {ack}, model {exp.close_ack}")
        if warn != exp.wake_warn:
            self._error(f"cycle {self.cycle}: wake_warn {warn}, model {exp.wake_warn}")
        if hold != exp.store_hold:
            self._error(f"cycle {self.cycle}: store_hold {hold}, model {exp.store_hold}")
        if bnd["valid"]:
            if not rec[0]["valid"]:
                place = "idle"
            elif rec[1]["valid"] and epochs[0] != epochs[1]:
                place = "split"
            elif epochs[0] == bnd["epoch"]:
                place = "ahead"
            else:
                place = "behind"
            self.places[place] = self.places.get(place, 0) + 1
            self.boundaries.append(dict(bnd, cycle=self.cycle))
        self.acks += ack
        self.warn_cycles += warn
        self.hold_cycles += hold

    async def cycle_in(self, inp):
        """Applies one cycle's inputs. inp can be a function of the store hold
        the block shows in this cycle, for a core that waits on it."""
        await FallingEdge(self.dut.clk_i)
        self.cycle += 1
        if self.in_reset:
            self._check_idle()
        else:
            self._compare()
        held = int(self.dut.store_hold_o.value)
        if callable(inp):
            inp = inp(held)
        if inp.slot_ready is None:
            inp.slot_ready = self.slot_ready(self.cycle, BOUNDARY.unpack(
                self.dut.boundary_o.value)["valid"], inp.cb_used)
        # A store is taken only while the hold shown in this cycle is low
        inp.store_take = int(bool(inp.store_take) and not self.in_reset and not held)
        if inp.store_take:
            self.takes.append(self.cycle)
        self._apply(inp)
        if not self.in_reset:
            self.expected = self.model.step(inp)

    async def idle(self, cycles, **kwargs):
        for _ in range(cycles):
            await self.cycle_in(self.inputs(**kwargs))

    def inputs(self, rec=None, **kwargs):
        inp = Inputs(cfg=dict(self.cfg), **kwargs)
        if rec is not None:
            inp.rec = rec
        return inp

    async def run_records(self, records, rng, two=0.5, gap=0.1, **kwargs):
        for group in pack(records, rng, two, gap):
            await self.cycle_in(self.inputs(rec=lanes_of(group), **kwargs))

    async def finish(self, drain=4):
        await self.idle(drain)
        assert not self.errors, f"{len(self.errors)} mismatches, first: {self.errors[0]}"


async def make_bench(dut, **cfg):
    bench = Bench(dut)
    bench.cfg.update(cfg)
    await bench.start()
    return bench


def counts_of(bench, trigger=None):
    return [b["count"] for b in bench.boundaries if trigger is None or b["trigger"] == trigger]


def after_rollback(bench, first):
    """Epoch lengths after the post-rollback boundary among boundaries[first:]."""
    found = bench.boundaries[first:]
    index = next(i for i, b in enumerate(found) if b["trigger"] == TRIG_ROLLBACK)
    counts = [b["count"] for b in found[index:]]
    return [b - a for a, b in zip(counts, counts[1:])]


QUIET = {"dist_min": 1000, "dist_max": 2000, "mark1": 1000, "mark2": 1000, "store_thresh": 48,
         "store_age_limit": 60000}

# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------


@cocotb.test()
async def instruction_trigger(dut):
    """Boundaries every D instructions, multi-record instructions, lane splits."""
    rng = random.Random(11)
    bench = await make_bench(dut, **dict(QUIET, dist_min=5))
    prog = Program()
    records = []
    for index in range(60):
        records += prog.insn(records=1 + (index % 7 == 3) + (index % 11 == 5))
    await bench.run_records(records, rng)
    await bench.finish()
    assert counts_of(bench) == list(range(5, 61, 5)), counts_of(bench)
    assert all(b["trigger"] == TRIG_INSN for b in bench.boundaries)
    splits = [b for b in bench.boundaries if b["count"] % 2]
    assert bench.boundaries[0]["start_pc"] == 0x8000_0000 + 5 * 4
    dut._log.info("%d boundaries, %d at odd counts", len(bench.boundaries), len(splits))


@cocotb.test()
async def lane_split_boundary(dut):
    """A boundary between lane 0 and lane 1 gives lane 1 the new epoch."""
    bench = await make_bench(dut, **dict(QUIET, dist_min=3))
    prog = Program()
    await bench.idle(3)
    for _ in range(3):
        await bench.cycle_in(bench.inputs(rec=lanes_of(prog.insn() + prog.insn())))
    await bench.idle(3)
    # With a slot ready the second boundary follows in the next cycle
    assert counts_of(bench) == [3, 6]
    assert bench.boundaries[1]["cycle"] - bench.boundaries[0]["cycle"] == 1
    assert bench.boundaries[0]["start_pc"] == 0x8000_0000 + 12
    # Odd distance at two instructions a cycle: every other boundary splits
    # a cycle, and the warning counts the instruction behind it
    bench.cfg.update(dist_min=17)
    await bench.idle(2)
    for _ in range(40):
        await bench.cycle_in(bench.inputs(rec=lanes_of(prog.insn() + prog.insn())))
    await bench.idle(3)
    assert counts_of(bench)[2:6] == [9, 26, 43, 60], counts_of(bench)
    # Boundaries follow in consecutive cycles while the checkpoint shows a
    # further slot ready, and are spaced once only one slot is left
    bench.cfg.update(dist_min=2, mode_req=MODE_DETECT)
    bench.slot_ready = SlotReady(banks=False)
    await bench.idle(2, mode=MODE_DETECT)
    first = len(bench.boundaries)
    for used in [2] * 14 + [7] * 6:
        await bench.cycle_in(bench.inputs(rec=lanes_of(prog.insn() + prog.insn()),
                                          mode=MODE_DETECT, cb_used=used, slot_ready=None))
    await bench.idle(2, mode=MODE_DETECT, cb_used=7, slot_ready=None)
    cycles = [b["cycle"] for b in bench.boundaries[first:]]
    steps = [b - a for a, b in zip(cycles, cycles[1:])]
    assert steps.count(1) >= 3 and steps[-2:] == [2, 2], cycles
    # In rollback mode every free bank is awake once it has left the off
    # state, so boundaries follow in consecutive cycles as in detection only
    bench.cfg.update(mode_req=MODE_ROLLBACK)
    bench.slot_ready = SlotReady(banks=True)
    await bench.idle(WAKE_OFF + 2, slot_ready=None)
    first = len(bench.boundaries)
    for _ in range(30):
        await bench.cycle_in(bench.inputs(rec=lanes_of(prog.insn() + prog.insn()), cb_used=2,
                                          slot_ready=None))
    await bench.finish()
    cycles = [b["cycle"] for b in bench.boundaries[first:]]
    steps = [b - a for a, b in zip(cycles, cycles[1:])]
    assert steps[:5] == [1] * 5, cycles


@cocotb.test()
async def store_count_and_age(dut):
    """Store threshold counts store records, and the oldest store ages out."""
    rng = random.Random(12)
    bench = await make_bench(dut, **dict(QUIET, store_thresh=3, store_age_limit=20))
    prog = Program()
    records = []
    for index in range(40):
        records += prog.insn(store=(index % 3 == 0))
    await bench.run_records(records, rng, gap=0.0)
    await bench.run_records(prog.insn(store=True) + prog.insn(), rng, gap=0.0)
    await bench.idle(4)
    # One store, then nothing: the age limit closes the epoch
    await bench.run_records(prog.insn(store=True), rng, gap=0.0)
    await bench.idle(30)
    stores = [b for b in bench.boundaries if b["trigger"] == TRIG_STORE]
    assert [b["store_seq"] for b in stores] == [3, 6, 9, 12, 15, 16], stores
    assert stores[-1]["cycle"] - stores[-2]["cycle"] > 20
    # Limits of 0 are read as 1
    bench.cfg.update(store_thresh=0, store_age_limit=0)
    await bench.idle(2)
    await bench.run_records(prog.insn() + prog.insn() + prog.insn(store=True) + prog.insn(),
                            rng, gap=0.0)
    await bench.idle(4)
    await bench.finish()
    stores = [b for b in bench.boundaries if b["trigger"] == TRIG_STORE]
    assert stores[-1]["store_seq"] == 17 and stores[-1]["count"] == 46, stores[-1]


@cocotb.test()
async def store_hold_keeps_epoch_at_threshold(dut):
    """A core that retires a store only in the cycle its request is taken.
    With the hold, no epoch holds more than STORE_THRESH stores, in both
    lockstep modes and while boundaries wait for a slot."""
    rng = random.Random(24)
    bench = await make_bench(dut, **QUIET)
    for mode, thresh in ((MODE_DETECT, 1), (MODE_ROLLBACK, 1), (MODE_DETECT, 3),
                         (MODE_ROLLBACK, 3)):
        bench.cfg.update(store_thresh=thresh, mode_req=mode)
        await bench.reset()
        first = len(bench.boundaries)
        prog = Program()
        kinds = [rng.random() < 0.6 for _ in range(400)]
        state = {"index": 0, "slot_low": 0}

        def retire(held, kinds=kinds, prog=prog, mode=mode, state=state):
            if state["slot_low"] == 0 and rng.random() < 0.05:
                state["slot_low"] = rng.randint(3, 12)
            state["slot_low"] = max(0, state["slot_low"] - 1)
            group = []
            took = 0
            while len(group) < 2 and state["index"] < len(kinds) and rng.random() > 0.1:
                store = kinds[state["index"]]
                if store:
                    if took or held:
                        break
                    took = 1
                group += prog.insn(store=store)
                state["index"] += 1
            inp = bench.inputs(rec=lanes_of(group), mode=mode,
                               slot_ready=int(state["slot_low"] == 0))
            inp.store_take = took
            return inp

        while state["index"] < len(kinds):
            await bench.cycle_in(retire)
        await bench.idle(6, mode=mode)
        seqs = [0] + [b["store_seq"] for b in bench.boundaries[first:]]
        sizes = [b - a for a, b in zip(seqs, seqs[1:])]
        dut._log.info("mode %d, threshold %d: %d epochs, largest %d stores, %d held cycles",
                      mode, thresh, len(sizes), max(sizes), bench.hold_cycles)
        assert max(sizes) == thresh, (mode, thresh, sizes)
    assert bench.hold_cycles > 0
    await bench.finish()


@cocotb.test()
async def store_hold_with_late_presentation(dut):
    """Stores retire freely and are presented later. A store is taken into
    the open epoch only while fewer than STORE_THRESH of its stores have
    been taken, and the hold ends once the boundary opens a new epoch."""
    rng = random.Random(25)
    bench = await make_bench(dut, **dict(QUIET, store_thresh=2))
    prog = Program()
    backlog = 0
    slot_low = 0
    for cycle in range(1500):
        if slot_low == 0 and rng.random() < 0.04:
            slot_low = rng.randint(3, 20)
        slot_low = max(0, slot_low - 1)
        group = []
        if rng.random() < 0.8:
            for _ in range(2 if rng.random() < 0.5 else 1):
                group += prog.insn(store=rng.random() < 0.5)
        backlog += stores_in(group)
        inp = bench.inputs(rec=lanes_of(group), slot_ready=int(slot_low == 0),
                           mode=MODE_DETECT if cycle < 750 else MODE_ROLLBACK)
        inp.store_take = int(backlog > 0 and rng.random() < 0.7)
        await bench.cycle_in(inp)
        backlog -= inp.store_take
    await bench.idle(6)
    await bench.finish()
    starts = [(b["cycle"], b["store_seq"]) for b in bench.boundaries]
    open_start = 0
    taken = 0
    over = []
    for cycle in bench.takes:
        for seen, seq in starts:
            if seen <= cycle:
                open_start = seq
        if taken >= open_start and taken - open_start >= 2:
            over.append((cycle, taken, open_start))
        taken += 1
    assert not over, over[:4]
    assert bench.hold_cycles > 50 and len(bench.takes) > 300, (bench.hold_cycles,
                                                                len(bench.takes))


@cocotb.test()
async def device_store_bracketing(dut):
    """Boundaries before and after every device store."""
    rng = random.Random(13)
    bench = await make_bench(dut, **QUIET)
    prog = Program()
    records = []
    device_counts = []
    for index in range(50):
        records += prog.insn(store=index % 5 == 2, device=index % 10 == 2)
        if index % 10 == 2:
            device_counts.append(len(records))
        if index == 30:
            records += prog.insn(store=True, device=True)
            device_counts.append(len(records))
            records += prog.insn(store=True, device=True)
            device_counts.append(len(records))
    await bench.run_records(records, rng, two=0.7)
    await bench.finish()
    # The boundary after a store moves on when the one before it took the
    # same cycle, and no boundary follows another in the next cycle, so it
    # can land up to two cycles of records later. A store close behind
    # another one can lose its boundary ahead for the same reason.
    counts = counts_of(bench, TRIG_DEVICE)
    for count in device_counts:
        if all(count - other > 4 for other in device_counts if other < count):
            assert count - 1 in counts, (count, counts)
        assert any(count <= c <= count + 4 for c in counts), (count, counts)


async def device_pairs(dut, mode, banks=False):
    """Device stores in a row, in consecutive cycles and in one cycle, and a
    run of four. Returns the boundary counts that the interface rules call
    for and the policy did not place: right before and right after each
    store, except that the boundary between two stores of one cycle is
    deferred to the end of the second one."""
    bench = await make_bench(dut, **dict(QUIET, mode_req=mode))
    ready = {}
    if banks:
        bench.slot_ready = SlotReady(banks=True)
        ready = {"slot_ready": None}
    prog = Program()
    needed = []
    count = 0
    # Records per cycle: D a device store, I any other instruction
    for layout in (["ID", "D"], ["I", "D", "D"], ["I", "D", "D", "I"], ["I", "DD", "I"],
                   ["I", "D", "D", "D", "D", "I"]):
        await bench.idle(4 + WAKE_OFF, mode=mode, **ready)
        for cycle in layout:
            group = []
            stores = []
            for kind in cycle:
                group += prog.insn(store=kind == "D", device=kind == "D")
                count += 1
                if kind == "D":
                    stores.append(count)
            if stores:
                needed += [stores[0] - 1, stores[-1]]
            await bench.cycle_in(bench.inputs(rec=lanes_of(group), mode=mode, **ready))
        await bench.idle(4, mode=mode, **ready)
    await bench.finish()
    counts = counts_of(bench)
    missing = sorted(set(needed) - set(counts))
    dut._log.info("mode %d: boundaries at %s, missing %s", mode, counts, missing)
    return missing


@cocotb.test()
async def adjacent_device_stores_detect(dut):
    """Detection-only mode: two device stores in a row are each bracketed."""
    missing = await device_pairs(dut, MODE_DETECT)
    assert not missing, missing


@cocotb.test()
async def adjacent_device_stores_rollback(dut):
    """Rollback mode with a slot ready whenever one is asked for: two device
    stores in a row are each bracketed."""
    missing = await device_pairs(dut, MODE_ROLLBACK)
    assert not missing, missing


@cocotb.test()
async def adjacent_device_stores_rollback_banks(dut):
    """Rollback mode with the checkpoint's readiness, every free bank awake:
    two device stores in a row are each bracketed, which needs boundaries in
    three consecutive cycles for I, D, D."""
    missing = await device_pairs(dut, MODE_ROLLBACK, banks=True)
    assert not missing, missing


@cocotb.test()
async def close_now(dut):
    """Close requests with records pending, on an empty epoch, and with no slot."""
    rng = random.Random(14)
    bench = await make_bench(dut, **QUIET)
    prog = Program()
    # Records still arriving when the request rises
    await bench.run_records(prog.insn() + prog.insn() + prog.insn(), rng, gap=0.0)
    for cycle in range(8):
        rec = lanes_of(prog.insn()) if cycle < 2 else None
        await bench.cycle_in(bench.inputs(rec=rec, close_req=1))
        if bench.acks:
            break
    await bench.idle(3)
    assert bench.acks == 1
    assert bench.boundaries[-1]["trigger"] == TRIG_CLOSE
    assert bench.boundaries[-1]["count"] == 5
    # Empty epoch: acknowledged without a boundary
    placed = len(bench.boundaries)
    for _ in range(7):
        await bench.cycle_in(bench.inputs(close_req=1 if bench.acks == 1 else 0))
    await bench.idle(3)
    assert bench.acks == 2 and len(bench.boundaries) == placed
    # Empty epoch when the request rises, with an older record arriving in the
    # last cycle of the hold: the record gets a boundary behind it once a slot
    # is ready
    for cycle in range(10):
        rec = lanes_of(prog.insn()) if cycle == 3 else None
        await bench.cycle_in(bench.inputs(rec=rec, close_req=int(bench.acks == 2),
                                          slot_ready=int(cycle not in (4, 5))))
    await bench.idle(3)
    assert bench.acks == 3 and bench.boundaries[-1]["count"] == 6
    # No slot for a while
    await bench.run_records(prog.insn() + prog.insn(), rng, gap=0.0)
    for cycle in range(30):
        held = bench.acks == 3
        await bench.cycle_in(bench.inputs(close_req=int(held), slot_ready=int(cycle >= 15)))
    await bench.finish()
    assert bench.acks == 4
    assert bench.boundaries[-1]["count"] == 8
    assert bench.warn_cycles > 10


@cocotb.test()
async def close_after(dut):
    """A close-after pulse places a boundary after the next instruction."""
    rng = random.Random(15)
    bench = await make_bench(dut, **QUIET)
    prog = Program()
    await bench.run_records(prog.insn() + prog.insn(), rng)
    await bench.cycle_in(bench.inputs(close_after=1))
    await bench.idle(3)
    await bench.run_records(prog.insn(records=2) + prog.insn() + prog.insn(), rng, gap=0.0)
    await bench.cycle_in(bench.inputs(close_after=1, rec=lanes_of(prog.insn() + prog.insn())))
    await bench.run_records(prog.insn() * 1, rng)
    await bench.finish()
    assert counts_of(bench, TRIG_CLOSE) == [3, 6], bench.boundaries


@cocotb.test()
async def interrupt_before_trap(dut):
    """An interrupt trap record gets a boundary ahead of it when a slot is free."""
    rng = random.Random(16)
    bench = await make_bench(dut, **QUIET)
    prog = Program()
    await bench.run_records(prog.insn() + prog.insn() + prog.insn(), rng)
    await bench.run_records(prog.insn(records=3, trap=True, intr=True, target=0x8000_0100) +
                            prog.insn(), rng)
    await bench.run_records(prog.insn() + prog.insn(), rng)
    # Skipped while no slot is ready
    group = prog.insn() + prog.insn(records=2, trap=True, intr=True, target=0x8000_0200)
    await bench.cycle_in(bench.inputs(rec=lanes_of(group[:2]), slot_ready=0))
    await bench.cycle_in(bench.inputs(rec=lanes_of(group[2:]), slot_ready=0))
    await bench.idle(2, slot_ready=0)
    await bench.finish()
    irq = [b for b in bench.boundaries if b["trigger"] == TRIG_IRQ]
    assert [b["count"] for b in irq] == [3], bench.boundaries


@cocotb.test()
async def post_rollback(dut):
    """After a resume the first completed instruction closes the epoch."""
    rng = random.Random(17)
    bench = await make_bench(dut, **QUIET)
    prog = Program()
    await bench.run_records(prog.insn() + prog.insn(), rng)
    await bench.idle(2, stop=1)
    target = {"epoch": 5, "count": 100, "start_pc": 0x8000_0040, "store_seq": 9}
    await bench.cycle_in(bench.inputs(stop=1, count_load=1, target=target))
    await bench.idle(3, stop=1)
    await bench.cycle_in(bench.inputs(resumed=1))
    await bench.idle(4)
    prog.pc = 0x8000_0040
    await bench.run_records(prog.insn(records=2) + prog.insn() + prog.insn(), rng)
    await bench.finish()
    rb = [b for b in bench.boundaries if b["trigger"] == TRIG_ROLLBACK]
    assert len(rb) == 1 and rb[0]["count"] == 101 and rb[0]["epoch"] == 6, bench.boundaries
    assert rb[0]["store_seq"] == 9 and rb[0]["start_pc"] == 0x8000_0044


@cocotb.test()
async def rollback_sequence(dut):
    """The policy through a rollback as the sequencer drives it: records still
    in flight after detection, stop from the cycle after it until the resume,
    a count load from the target while stopped, then the forced boundary
    after the first completed instruction and the distance from Dmin again."""
    rng = random.Random(26)
    bench = await make_bench(dut, **dict(QUIET, dist_min=6, dist_max=40, mark1=2, mark2=4))
    prog = Program()
    records = [r for _ in range(150) for r in prog.insn()]
    await bench.run_records(records, rng, gap=0.0)
    grown = [b - a for a, b in zip(counts_of(bench), counts_of(bench)[1:])]
    assert grown[-1] == 40, grown
    # Detection: two more cycles of records reach the policy, stopped from the
    # first of them
    placed = len(bench.boundaries)
    for _ in range(2):
        await bench.cycle_in(bench.inputs(rec=lanes_of(prog.insn() + prog.insn()), stop=1))
    await bench.idle(12, stop=1)
    target = {"epoch": 3, "count": 1000, "start_pc": 0x8000_2000, "store_seq": 40}
    await bench.cycle_in(bench.inputs(count_load=1, target=target, stop=1))
    await bench.idle(20, stop=1)
    assert len(bench.boundaries) == placed, bench.boundaries[placed:]
    await bench.cycle_in(bench.inputs(resumed=1))
    await bench.idle(3)
    prog.pc = target["start_pc"]
    records = [r for _ in range(100) for r in prog.insn(records=1 + (_ % 5 == 0))]
    await bench.run_records(records, rng)
    await bench.finish()
    forced = bench.boundaries[placed]
    assert forced["trigger"] == TRIG_ROLLBACK and forced["count"] == 1001, forced
    assert forced["epoch"] == 4 and forced["start_pc"] == target["start_pc"] + 4, forced
    assert forced["store_seq"] == 40, forced
    assert after_rollback(bench, placed)[:4] == [6, 20, 20, 40], after_rollback(bench, placed)


@cocotb.test()
async def adaptive_distance(dut):
    """D follows the marks, resets on resume, and rises when both buffers are busy."""
    rng = random.Random(18)
    cfg = {"dist_min": 4, "dist_max": 20, "mark1": 3, "mark2": 5, "store_thresh": 48,
           "store_age_limit": 60000, "cb_util_mark": 6, "sb_util_mark": 40}
    bench = await make_bench(dut, **cfg)
    prog = Program()
    records = [r for _ in range(130) for r in prog.insn()]
    await bench.run_records(records, rng)
    lengths = [b - a for a, b in zip([0] + counts_of(bench), counts_of(bench))]
    # Epochs opened by checkpoints 1 and 2 are short, 3 and 4 half, then the top
    assert lengths[:7] == [4, 4, 4, 10, 10, 20, 20], lengths
    # Resume clears the history
    before = len(bench.boundaries)
    await bench.cycle_in(bench.inputs(resumed=1))
    await bench.idle(3)
    records = [r for _ in range(40) for r in prog.insn()]
    await bench.run_records(records, rng, gap=0.0)
    assert after_rollback(bench, before)[:4] == [4, 4, 10, 10]
    # Busy buffers: the low distance is at least half the top
    before = len(bench.boundaries)
    await bench.cycle_in(bench.inputs(resumed=1))
    records = [r for _ in range(60) for r in prog.insn()]
    for group in pack(records, rng):
        await bench.cycle_in(bench.inputs(rec=lanes_of(group), cb_used=7, sb_used=45))
    assert after_rollback(bench, before)[:3] == [10, 10, 10]
    # A low distance above half the top stays in force
    bench.cfg.update(dist_min=13)
    await bench.idle(2)
    before = len(bench.boundaries)
    await bench.cycle_in(bench.inputs(resumed=1))
    records = [r for _ in range(50) for r in prog.insn()]
    for group in pack(records, rng):
        await bench.cycle_in(bench.inputs(rec=lanes_of(group), cb_used=8, sb_used=64))
    assert after_rollback(bench, before)[:2] == [13, 13]
    # Swapped limits are read sanely
    bench.cfg.update(dist_min=6, dist_max=2, mark1=9, mark2=1)
    await bench.idle(2)
    before = len(bench.boundaries)
    await bench.cycle_in(bench.inputs(resumed=1))
    records = [r for _ in range(80) for r in prog.insn()]
    await bench.run_records(records, rng)
    assert set(after_rollback(bench, before)) == {6}
    # Mark 1 of 1 gives half the top from the first checkpoint after a resume
    bench.cfg.update(dist_min=3, dist_max=16, mark1=1, mark2=3)
    await bench.idle(2)
    before = len(bench.boundaries)
    await bench.cycle_in(bench.inputs(resumed=1))
    records = [r for _ in range(40) for r in prog.insn()]
    await bench.run_records(records, rng)
    await bench.finish()
    assert after_rollback(bench, before)[:3] == [8, 8, 16]


async def lockstep_entry(bench, count, pc):
    """START or a switch from split mode as the sequencer drives it: a count
    load while halted and stopped, the entry writes, then the release."""
    await bench.idle(4, stop=1, mode=MODE_SPLIT)
    target = {"epoch": 0, "count": count, "start_pc": pc, "store_seq": 0}
    await bench.cycle_in(bench.inputs(stop=1, count_load=1, target=target))
    await bench.idle(8, stop=1)


def lengths_from(bench, first, start):
    counts = [start] + counts_of(bench)[first:]
    return [b - a for a, b in zip(counts, counts[1:])]


@cocotb.test()
async def entry_counts_as_first_checkpoint(dut):
    """The lockstep entry is the first checkpoint and every boundary adds
    one. With DIST_MIN 26, DIST_MAX 62, MARK1 1 and MARK2 3 the epochs after
    a START take D from counts 1, 2 and 3, so a fault at step 100 restores
    step 62. The forced boundary after that rollback is again the first
    checkpoint, and a later entry starts the count over."""
    rng = random.Random(27)
    bench = await make_bench(dut, **dict(QUIET, dist_min=26, dist_max=62, mark1=1, mark2=3))
    prog = Program()
    await lockstep_entry(bench, 0, prog.pc)
    records = [r for _ in range(200) for r in prog.insn()]
    await bench.run_records(records, rng)
    first = lengths_from(bench, 0, 0)
    assert first[:4] == [31, 31, 62, 62], first
    restored = [b for b in bench.boundaries if b["count"] <= 100][-1]
    assert restored["count"] == 62, bench.boundaries

    # Rollback to the epoch that holds step 100
    placed = len(bench.boundaries)
    await bench.idle(14, stop=1)
    target = {"epoch": restored["epoch"], "count": 62, "start_pc": restored["start_pc"],
              "store_seq": 0}
    await bench.cycle_in(bench.inputs(count_load=1, target=target, stop=1))
    await bench.idle(20, stop=1)
    await bench.cycle_in(bench.inputs(resumed=1))
    await bench.idle(3)
    prog.pc = restored["start_pc"]
    records = [r for _ in range(200) for r in prog.insn()]
    await bench.run_records(records, rng)
    assert after_rollback(bench, placed)[:3] == [31, 31, 62], after_rollback(bench, placed)

    # Exit to split mode and enter again
    await bench.idle(4, stop=1)
    entry = 262
    placed = len(bench.boundaries)
    await lockstep_entry(bench, entry, prog.pc)
    records = [r for _ in range(200) for r in prog.insn()]
    await bench.run_records(records, rng)
    await bench.finish()
    again = lengths_from(bench, placed, entry)
    assert again[:3] == [31, 31, 62], again


@cocotb.test()
async def count_load_and_stop(dut):
    """Count loads set the frame, and stop holds every boundary back."""
    rng = random.Random(19)
    bench = await make_bench(dut, **dict(QUIET, dist_min=4))
    prog = Program()
    target = {"epoch": 7, "count": (1 << 40) + 3, "start_pc": 0x9000_0000, "store_seq": 77}
    await bench.cycle_in(bench.inputs(count_load=1, target=target, stop=1))
    await bench.idle(2)
    records = [r for i in range(12) for r in prog.insn(store=i == 1)]
    await bench.run_records(records, rng)
    # Stop holds the due boundary until it falls
    records = [r for _ in range(9) for r in prog.insn()]
    await bench.run_records(records, rng, stop=1)
    await bench.idle(3, stop=1)
    await bench.idle(2)
    await bench.finish()
    assert bench.boundaries[0]["count"] == (1 << 40) + 7
    assert bench.boundaries[0]["epoch"] == 8
    assert bench.boundaries[0]["store_seq"] == 78


@cocotb.test()
async def reset_mid_stream(dut):
    """Reset in mid-stream, then a record in the first cycle after reset."""
    rng = random.Random(20)
    bench = await make_bench(dut, **dict(QUIET, dist_min=2, store_thresh=2))
    prog = Program()
    records = [r for i in range(20) for r in prog.insn(store=i % 2 == 0)]
    await bench.run_records(records, rng)
    await bench.cycle_in(bench.inputs(close_req=1))
    await bench.reset(2, bench.inputs(rec=lanes_of(prog.insn() + prog.insn(store=True))))
    records = [r for i in range(10) for r in prog.insn(store=i % 3 == 0)]
    await bench.run_records(records, rng)
    await bench.finish()


@cocotb.test()
async def split_mode_places_nothing(dut):
    """Split mode places no boundary."""
    rng = random.Random(21)
    bench = await make_bench(dut, **dict(QUIET, dist_min=2))
    prog = Program()
    records = [r for _ in range(10) for r in prog.insn()]
    await bench.run_records(records, rng, mode=MODE_SPLIT)
    await bench.idle(4, mode=MODE_SPLIT)
    assert not bench.boundaries
    # The owed boundary is placed once a lockstep mode returns
    await bench.finish()
    assert counts_of(bench) == [10]


async def random_run(dut, seed, steps, two_lane, slot_flip, mode):
    rng = random.Random(seed)
    bench = await make_bench(dut, dist_min=6, dist_max=40, mark1=4, mark2=9, store_thresh=5,
                             store_age_limit=30, cb_util_mark=5, sb_util_mark=20, mode_req=mode)
    prog = Program()
    close_state = 0
    slot_ready = 1
    stop = 0
    backlog = 0
    for step in range(steps):
        if step % 500 == 499:
            bench.cfg.update(dist_min=rng.randint(0, 24), dist_max=rng.randint(0, 60),
                             mark1=rng.randint(0, 8), mark2=rng.randint(0, 8),
                             store_thresh=rng.randint(0, 8), store_age_limit=rng.randint(0, 40))
            await bench.idle(3)
        if rng.random() < slot_flip:
            slot_ready = 1 - slot_ready if slot_ready else int(rng.random() < 0.3)
        if rng.random() < 0.01:
            stop = 1 - stop
        group = []
        if close_state == 0 and rng.random() < 0.8:
            for _ in range(2 if rng.random() < two_lane else 1):
                kind = rng.random()
                group += prog.insn(records=rng.choice([1, 1, 1, 2, 3]) if kind > 0.3 else 1,
                                   store=kind < 0.2, device=kind < 0.05,
                                   trap=0.3 < kind < 0.33, intr=0.3 < kind < 0.32)
        pending = group[2:]
        inp = bench.inputs(rec=lanes_of(group[:2]), slot_ready=slot_ready, stop=stop,
                           cb_used=rng.randint(0, 8), sb_used=rng.randint(0, 64), mode=mode)
        if close_state == 0 and rng.random() < 0.01:
            close_state = 1
        if close_state:
            inp.close_req = 1
            close_state += 1
        inp.close_after = int(rng.random() < 0.01)
        inp.resumed = int(rng.random() < 0.003)
        if rng.random() < 0.002:
            inp.count_load = 1
            inp.target = {"epoch": rng.randint(0, 15), "count": rng.getrandbits(64),
                          "start_pc": rng.getrandbits(64), "store_seq": rng.getrandbits(32)}
            backlog = 0
        backlog += stores_in(group[:2])
        inp.store_take = int(backlog > 0 and rng.random() < 0.6)
        await bench.cycle_in(inp)
        backlog -= inp.store_take
        if bench.expected.close_ack or close_state > 200:
            close_state = 0
        while pending:
            inp = bench.inputs(rec=lanes_of(pending[:2]), slot_ready=slot_ready, stop=stop,
                               close_req=int(close_state > 0), mode=mode)
            backlog += stores_in(pending[:2])
            inp.store_take = int(backlog > 0 and rng.random() < 0.6)
            await bench.cycle_in(inp)
            backlog -= inp.store_take
            pending = pending[2:]
    await bench.finish()
    kinds = {b["trigger"] for b in bench.boundaries}
    dut._log.info("%d boundaries, triggers %s, places %s, %d acks, %d stores taken, %d held "
                  "cycles", len(bench.boundaries), sorted(kinds), bench.places, bench.acks,
                  len(bench.takes), bench.hold_cycles)
    assert bench.hold_cycles > 0
    return bench, kinds


@cocotb.test()
async def random_traffic(dut):
    """Random records, pulses, slot stalls, stops and configuration."""
    bench, kinds = await random_run(dut, seed=22, steps=6000, two_lane=0.33, slot_flip=0.05,
                                    mode=MODE_ROLLBACK)
    assert {TRIG_INSN, TRIG_STORE, TRIG_DEVICE, TRIG_CLOSE, TRIG_ROLLBACK} <= kinds
    assert set(bench.places) == {"idle", "split", "ahead", "behind"}


@cocotb.test()
async def random_dense_traffic(dut):
    """Random traffic at two instructions a cycle with frequent slot stalls, in
    detection-only mode."""
    bench, kinds = await random_run(dut, seed=23, steps=6000, two_lane=0.8, slot_flip=0.15,
                                    mode=MODE_DETECT)
    assert {TRIG_INSN, TRIG_STORE, TRIG_DEVICE, TRIG_IRQ, TRIG_CLOSE} <= kinds
    assert set(bench.places) == {"idle", "split", "ahead", "behind"}
