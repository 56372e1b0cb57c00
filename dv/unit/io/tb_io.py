# =============================================================================
# tb_io.py
# IO unit drain points, replay and interrupt tests
# =============================================================================

import random
import sys
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly

sys.path.insert(0, str(Path(__file__).resolve().parents[2]))
sys.path.insert(0, str(Path(__file__).resolve().parent))
from tb.kun_types import (  # noqa: E402
    DOP_AMO,
    DOP_FENCE,
    DOP_FENCE_I,
    DOP_LOAD,
    DOP_LR,
    DOP_SC,
    DREQ,
    DRSP,
)
from io_model import (  # noqa: E402
    CHK_REQ,
    CHK_RSP,
    ERR,
    ERR_REPLAY,
    MODE_DETECT,
    MODE_ROLLBACK,
    REC_LANES,
    SB_WAIT,
    VERIFIED,
    ReplayEntry,
    checked_access,
    epoch_fields,
    in_device,
    keeps_result,
    make_cfg,
    next_epoch,
    store_wait,
)

SEED = 7321
CLOCK_NS = 2
MAX_REPORT = 12
POINT_WATCHDOG = 300

# kun_io drain-point states, read from state_q to place a rollback
IO_IDLE, IO_CLOSE, IO_SETTLE, IO_WAIT, IO_ISSUE, IO_ACCESS, IO_RESPOND = range(7)
STATE_NAMES = ["idle", "close", "settle", "wait", "issue", "access", "respond"]

OUTPUTS = ["req_ready_o", "rsp_o", "close_req_o", "close_after_o", "sb_wait_o", "chk_valid_o",
           "chk_req_o", "idle_o", "replay_hit_o", "replay_pending_o", "lead_irq_o", "err_o"]
INPUTS = ["cfg_i", "mode_i", "req_valid_i", "req_i", "req_device_i", "rsp_ready_i", "rec_i",
          "close_ack_i", "all_verified_i", "verified_i", "sb_wait_clear_i", "drain_ok_i",
          "chk_ready_i", "chk_rsp_i", "chk_drop_i", "quiesce_i", "squash_i", "resumed_i",
          "escalate_i", "irq_sync_i", "bus_err_irq_i", "read_stop_i"]

# -----------------------------------------------------------------------------
# Requests
# -----------------------------------------------------------------------------


def make_req(rng, op=None):
    op = op if op is not None else rng.choice(
        [DOP_LOAD, DOP_AMO, DOP_LR, DOP_SC, DOP_FENCE, DOP_FENCE_I])
    req = {"op": op, "id": rng.randrange(8), "pc": 0x8000_0000 + 4 * rng.randrange(1 << 16)}
    if op == DOP_LOAD:
        req["addr"] = rng.choice([0x00_1000_0000, 0x00_2000_0000]) + 8 * rng.randrange(16)
        req["size"] = rng.randrange(4)
        req["addr"] &= ~((1 << req["size"]) - 1)
    elif op in (DOP_AMO, DOP_LR, DOP_SC):
        base = 0x00_1000_0000 if rng.random() < 0.3 else 0x8000_0000
        req["addr"] = base + 8 * rng.randrange(64)
        req["size"] = rng.choice([2, 3])
        req["aq"] = rng.randrange(2)
        req["rl"] = rng.randrange(2)
        if op != DOP_LR:
            req["data"] = rng.getrandbits(32 if req["size"] == 2 else 64)
        if op == DOP_AMO:
            req["amo"] = rng.randrange(9)
    elif op == DOP_FENCE:
        req["pred"] = rng.randrange(16)
        req["succ"] = rng.randrange(16)
    return DREQ.unpack(DREQ.pack(req))


class Point:
    """One drain point and what the testbench expects of it. wrote forces the
    write outcome of an AMO or SC (None: random)."""

    def __init__(self, req, replay=None, wrote=None):
        self.req = req
        self.device = int(in_device(req["addr"]))
        self.wait = store_wait(req, self.device)
        self.access = checked_access(req, self.device)
        self.replay = replay
        self.wrote = wrote
        self.accept = None
        self.close_seen = None
        self.ack = None
        self.verified_at = None
        self.clear_from = None
        self.clear_at = None
        self.drain_ok_at = None
        self.chk_done = None
        self.chk_rsp_at = None
        self.chk_rsp = None
        self.rsp_first = None
        self.rsp_word = None
        self.rsp_taken = None
        self.rec_at = None
        self.close_after = None
        self.err_seen = None
        self.hit_seen = None

    def result_wrote(self, rng):
        if self.req["op"] not in (DOP_AMO, DOP_SC):
            return 0
        return self.wrote if self.wrote is not None else int(rng.random() < 0.7)

# -----------------------------------------------------------------------------
# Bench
# -----------------------------------------------------------------------------


class Bench:
    def __init__(self, dut, seed, mode=MODE_DETECT):
        self.dut = dut
        self.rng = random.Random(seed)
        self.mode = mode
        self.inputs = {name: 0 for name in INPUTS}
        self.inputs.update(cfg_i=make_cfg(mode), mode_i=mode)
        self.history = []
        self.errors = []
        self.replay = ReplayEntry()
        self.next_verify = 0
        self.irq_ones = False
        self.irq_value = 0
        self.hold_from = None
        self.hold_until = None
        self.irq_skip = set()
        self.completed = []
        self.accesses = []
        self.hit_pulses = 0
        self.stopped = False
        self.scheduled = {}
        self.rsp_ready_p = 0.5

    def error(self, text):
        self.errors.append(f"cycle {len(self.history) - 1}: {text}")

    def finish(self):
        if self.errors:
            shown = "\n".join(self.errors[:MAX_REPORT])
            raise AssertionError(f"{len(self.errors)} errors, first ones:\n{shown}")

    async def start(self):
        cocotb.start_soon(Clock(self.dut.clk_i, CLOCK_NS, unit="ns").start())
        cocotb.start_soon(Clock(self.dut.clk_check_i, CLOCK_NS, unit="ns").start())
        await self.reset()

    async def reset(self, cycles=3, check=False):
        saved = dict(self.inputs)
        for _ in range(cycles):
            s = await self.step(reset=True)
            if check:
                for name in ("req_ready_o", "close_req_o", "close_after_o", "chk_valid_o",
                             "lead_irq_o", "replay_hit_o", "replay_pending_o"):
                    if s[name]:
                        self.error(f"{name} is {s[name]:#x} during reset")
                if DRSP.unpack(s["rsp_o"])["valid"] or ERR.unpack(s["err_o"])["valid"]:
                    self.error("rsp_o or err_o valid during reset")
        self.inputs = saved
        self.replay.reset()
        self.next_verify = 0
        self.hold_from = self.hold_until = None
        self.stopped = False
        self.irq_skip.add(len(self.history))

    def drive_irq(self):
        if self.irq_ones:
            self.irq_value = 0xF
        elif self.rng.random() < 0.15:
            self.irq_value = self.rng.randrange(16)
        self.inputs["irq_sync_i"] = self.irq_value & 7
        self.inputs["bus_err_irq_i"] = self.irq_value >> 3

    def schedule(self, t, name, value, action=None):
        """Drive an input in cycle t only, whatever else drives the bench."""
        self.scheduled.setdefault(t, []).append((name, value, action))

    async def step(self, reset=False):
        for name, value, action in self.scheduled.pop(len(self.history), []):
            self.inputs[name] = value
            if action is not None:
                action()
        await FallingEdge(self.dut.clk_i)
        self.dut.rst_ni.value = 0 if reset else 1
        for name, value in self.inputs.items():
            getattr(self.dut, name).value = value
        await ReadOnly()
        sample = dict(self.inputs)
        for name in OUTPUTS:
            sample[name] = int(getattr(self.dut, name).value)
        sample["state"] = int(self.dut.state_q.value)
        sample["reset"] = reset
        self.history.append(sample)
        if not reset:
            t = len(self.history) - 1
            self.check_irq(t)
            self.hit_pulses += sample["replay_hit_o"]
            if sample["chk_valid_o"] and sample["chk_ready_i"]:
                self.accesses.append((t, CHK_REQ.unpack(sample["chk_req_o"])))
            if self.stopped:
                self.check_stopped(sample)
        return sample

    def check_irq(self, t):
        if t == 0 or t in self.irq_skip or self.history[t - 1]["reset"]:
            return
        s = self.history[t]
        prev = self.history[t - 1]
        held = self.hold_from is not None and t >= self.hold_from and (
            self.hold_until is None or t <= self.hold_until)
        if held and s["lead_irq_o"] != 0:
            self.error(f"lead_irq_o is {s['lead_irq_o']:#x} while a replayed access is pending")
        elif not held:
            expected = (prev["bus_err_irq_i"] << 3) | prev["irq_sync_i"]
            if s["lead_irq_o"] != expected:
                self.error(f"lead_irq_o is {s['lead_irq_o']:#x}, expected {expected:#x} from the "
                           "previous cycle's inputs")

    def check_stopped(self, s):
        """From the quiesce to the resume nothing reaches a core or the bus."""
        for name in ("req_ready_o", "chk_valid_o", "close_after_o"):
            if s[name]:
                self.error(f"{name} high between the quiesce and the resume")
        if DRSP.unpack(s["rsp_o"])["valid"]:
            self.error("rsp_o valid between the quiesce and the resume")

    def verify_input(self):
        """verified_i for the oldest unverified epoch, applied to the model."""
        epoch = self.next_verify
        self.next_verify = next_epoch(epoch)
        self.replay.verified(epoch)
        if self.hold_from is not None and self.hold_until is None and not self.replay.valid:
            self.hold_until = len(self.history) + 2
        return VERIFIED.pack({"valid": 1, "epoch": epoch_fields(epoch)})

    async def verify(self):
        await self.idle(1, verified_i=self.verify_input())

    async def idle(self, cycles, **pulse):
        """Idle cycles; keyword inputs are driven in the first cycle only."""
        for k in range(cycles):
            self.drive_irq()
            self.inputs.update(req_valid_i=0, close_ack_i=0, drain_ok_i=0, chk_rsp_i=0,
                               chk_drop_i=0, rec_i=0, rsp_ready_i=self.rng.randrange(2),
                               all_verified_i=self.rng.randrange(2),
                               sb_wait_clear_i=self.rng.randrange(2),
                               chk_ready_i=self.rng.randrange(2), verified_i=0, resumed_i=0,
                               quiesce_i=0, squash_i=0)
            if k == 0:
                self.inputs.update(pulse)
            s = await self.step()
            self.check_idle(s)

    def check_idle(self, s):
        if s["chk_valid_o"]:
            self.error("chk_valid_o with no drain point")
        if s["close_after_o"]:
            self.error("close_after_o with no drain point")
        if s["replay_hit_o"]:
            self.error("replay_hit_o with no drain point")
        if DRSP.unpack(s["rsp_o"])["valid"]:
            self.error("rsp_o valid with no drain point")
        if ERR.unpack(s["err_o"])["valid"]:
            self.error(f"unexpected err_o {ERR.unpack(s['err_o'])}")

    # -------------------------------------------------------------------------
    # Rollback
    # -------------------------------------------------------------------------

    async def rollback(self, active=None, quiesce=3, gap=3, squash=True, noise=True):
        """Quiesce until io is idle, then the squash and the resume. An access
        on the bus is answered during the quiesce and its result goes to no
        core. Returns the squash cycle."""
        rng = self.rng
        a = active
        start = len(self.history)
        self.stopped = True
        while True:
            t = len(self.history)
            self.drive_irq()
            self.inputs.update(req_valid_i=0, quiesce_i=1, squash_i=0, resumed_i=0, verified_i=0,
                               close_ack_i=0, rec_i=0, rsp_ready_i=rng.randrange(2),
                               chk_ready_i=rng.randrange(2), all_verified_i=rng.randrange(2),
                               sb_wait_clear_i=rng.randrange(2))
            # A stale compare verdict during the quiesce must not be kept
            self.inputs["drain_ok_i"] = int(noise and t == start + 1)
            answered = a is not None and a.chk_rsp_at == t
            self.inputs["chk_rsp_i"] = CHK_RSP.pack(a.chk_rsp) if answered else 0
            s = await self.step()
            if ERR.unpack(s["err_o"])["valid"] and t > start + 1:
                self.error(f"err_o during the quiesce: {ERR.unpack(s['err_o'])}")
            outstanding = a is not None and a.chk_done is not None and a.chk_done < t <= \
                a.chk_rsp_at
            if outstanding and s["idle_o"]:
                self.error("idle_o high while an access is on the bus")
            if answered:
                self.replay.access_done(a.req, (a.chk_rsp["data"], a.chk_rsp["err"]),
                                        a.chk_rsp["wrote"], self.next_verify)
            if t >= start + quiesce and not outstanding and t > start:
                if not s["idle_o"]:
                    self.error("idle_o low with no access on the bus")
                break
            if t - start > POINT_WATCHDOG:
                self.error("watchdog: quiesce never ended")
                break
        squash_cycle = len(self.history)
        if squash:
            await self.quiet(squash_i=1)
        self.replay.squash()
        holding = self.hold_from is not None and self.hold_until is None
        if self.replay.valid and not holding:
            self.hold_from = squash_cycle + 2
            self.hold_until = None
        for _ in range(gap):
            await self.quiet()
        s = self.history[-1]
        if s["replay_pending_o"] != int(self.replay.pending):
            self.error(f"replay_pending_o {s['replay_pending_o']} after the squash, expected "
                       f"{int(self.replay.pending)}")
        await self.quiet(resumed_i=1)
        self.stopped = False
        return squash_cycle

    async def quiet(self, **pulse):
        """One cycle of a halted block: only the given rollback pulses."""
        self.drive_irq()
        self.inputs.update(req_valid_i=0, quiesce_i=0, squash_i=0, resumed_i=0, verified_i=0,
                           close_ack_i=0, drain_ok_i=0, chk_rsp_i=0, chk_drop_i=0, rec_i=0,
                           rsp_ready_i=self.rng.randrange(2), chk_ready_i=self.rng.randrange(2))
        self.inputs.update(pulse)
        s = await self.step()
        if ERR.unpack(s["err_o"])["valid"]:
            self.error(f"unexpected err_o {ERR.unpack(s['err_o'])}")
        return s

    # -------------------------------------------------------------------------
    # Drain points
    # -------------------------------------------------------------------------

    async def run(self, points, overlap=0.0, stop_on_err=False, rollback_when=None,
                  on_rollback=None):
        """Run drain points one after another; next requests may wait on the port.
        rollback_when(point, sample) starts a rollback and returns the point it
        caught, which does not complete."""
        rng = self.rng
        queue = list(points)
        active = None
        start = len(self.history)
        while queue or active is not None:
            t = len(self.history)
            if t - start > POINT_WATCHDOG * (len(points) + 1):
                self.error("watchdog: drain points did not finish")
                return None
            if active is not None and t - active.accept > POINT_WATCHDOG:
                self.error(f"watchdog: drain point {active.req} stuck")
                return None
            pending = queue[0] if queue and (active is None or rng.random() < overlap) else None

            self.drive_irq()
            inputs = self.inputs
            inputs["req_valid_i"] = int(pending is not None)
            inputs["req_i"] = DREQ.pack(pending.req) if pending else 0
            inputs["req_device_i"] = pending.device if pending else 0
            inputs["resumed_i"] = 0
            inputs["quiesce_i"] = 0
            inputs["squash_i"] = 0
            inputs["verified_i"] = 0
            inputs["chk_ready_i"] = int(rng.random() < 0.6)
            inputs["rsp_ready_i"] = int(rng.random() < self.rsp_ready_p)
            if active is None:
                inputs.update(close_ack_i=0, drain_ok_i=0, chk_rsp_i=0, rec_i=0,
                              all_verified_i=rng.randrange(2), sb_wait_clear_i=0)
            else:
                a = active
                inputs["close_ack_i"] = int(a.ack == t)
                inputs["all_verified_i"] = int(a.verified_at is not None and t >= a.verified_at)
                # The epoch this drain point closed verifies, unless the point
                # re-executes a pending access in its reopened epoch
                if a.verified_at == t and a.replay is None:
                    inputs["verified_i"] = self.verify_input()
                inputs["drain_ok_i"] = int(a.drain_ok_at == t)
                if a.clear_at is None and a.clear_from is not None and t >= a.clear_from:
                    shown = SB_WAIT.unpack(self.history[-1]["sb_wait_o"])
                    kind, addr = a.wait
                    if shown["kind"] == kind and (addr is None or shown["addr"] == addr):
                        a.clear_at = t
                inputs["sb_wait_clear_i"] = int(a.clear_at is not None)
                if a.chk_rsp_at == t:
                    inputs["chk_rsp_i"] = CHK_RSP.pack(a.chk_rsp)
                    self.replay.access_done(a.req, (a.chk_rsp["data"], a.chk_rsp["err"]),
                                            a.chk_rsp["wrote"], self.next_verify)
                else:
                    inputs["chk_rsp_i"] = 0
                inputs["rec_i"] = 0

            s = await self.step()
            err = ERR.unpack(s["err_o"])

            if active is not None:
                self.watch(active, s, t, err)
                if active.err_seen is not None and stop_on_err:
                    return active
                if rollback_when is not None and rollback_when(active, s):
                    caught = active
                    await (on_rollback or self.rollback)(caught)
                    return caught
                if active.close_after is not None:
                    self.completed.append(active)
                    active = None
            else:
                self.check_idle(s)

            if pending is not None and s["req_ready_o"]:
                if active is not None:
                    self.error(f"request {pending.req} accepted while a drain point is in "
                               "progress")
                    return None
                active = queue.pop(0)
                active.accept = t
                active.drain_ok_at = t + rng.randint(1, 12)
                if active.replay is None:
                    active.replay = self.replay.lookup(active.req)
        return None

    def watch(self, a, s, t, err):
        rng = self.rng
        kind, addr = a.wait
        miss = a.replay is not None and a.replay[0] == "miss"
        hit = a.replay is not None and a.replay[0] == "hit"

        if err["valid"]:
            if miss and err["cause"] == ERR_REPLAY:
                if a.err_seen is None:
                    a.err_seen = t
                    if err["epoch"] != epoch_fields(self.replay.epoch):
                        self.error(f"ERR_REPLAY epoch {err['epoch']}, expected the entry's "
                                   f"{epoch_fields(self.replay.epoch)}")
                    if err["addr"] != a.req["addr"]:
                        self.error(f"ERR_REPLAY address {err['addr']:#x}, expected "
                                   f"{a.req['addr']:#x}")
            else:
                self.error(f"unexpected err_o {err} for {a.req}")
        if t > a.accept and s["req_ready_o"] and not s["close_after_o"] and a.err_seen is None:
            self.error("req_ready_o high while a drain point is in progress")
        if a.err_seen is not None and t > a.err_seen and s["req_ready_o"]:
            self.error("req_ready_o high after ERR_REPLAY, before the rollback")

        # Epoch close handshake
        if s["close_req_o"]:
            if a.close_seen is None:
                a.close_seen = t
                a.ack = t + rng.randint(1, 4)
            elif a.ack is not None and t > a.ack:
                self.error("close_req_o still high after close_ack_i")
        elif a.close_seen is not None and t <= a.ack:
            self.error("close_req_o fell before close_ack_i")
        if a.ack == t:
            a.verified_at = t + rng.randint(1, 6)
            a.clear_from = t + 1 + rng.randint(0, 6)

        # Checked access
        if s["chk_valid_o"]:
            ready_all = (a.drain_ok_at is not None and a.drain_ok_at <= t
                         and a.verified_at is not None and a.verified_at <= t
                         and a.clear_at is not None and a.clear_at <= t)
            if not ready_all:
                self.error(f"access issued before drain_ok, all_verified and the store wait "
                           f"(drain_ok {a.drain_ok_at}, all_verified {a.verified_at}, clear "
                           f"{a.clear_at})")
            if a.access is None or hit or miss:
                self.error(f"chk access {CHK_REQ.unpack(s['chk_req_o'])} for {a.req} where none "
                           "is expected")
            elif a.chk_done is not None:
                self.error("second chk access for one drain point")
            elif s["chk_ready_i"]:
                seen = CHK_REQ.unpack(s["chk_req_o"])
                if seen != a.access:
                    self.error(f"chk_req_o {seen}, expected {a.access}")
                a.chk_done = t
                a.chk_rsp_at = t + rng.randint(1, 5)
                err_bit = int(rng.random() < 0.15)
                a.chk_rsp = {"valid": 1, "data": 0 if err_bit else rng.getrandbits(64),
                             "err": err_bit, "wrote": a.result_wrote(rng)}

        if s["replay_hit_o"]:
            if not hit:
                self.error(f"replay_hit_o for {a.req}, which has no pending entry")
            elif a.hit_seen is not None:
                self.error("second replay_hit_o for one drain point")
            else:
                a.hit_seen = t

        # Response to the core
        rsp = DRSP.unpack(s["rsp_o"])
        if rsp["valid"]:
            if a.rsp_taken is not None:
                self.error("rsp_o valid again after it was taken")
            if a.rsp_first is None:
                a.rsp_first = t
                a.rsp_word = s["rsp_o"]
                expected = self.expected_rsp(a)
                if expected is not None and rsp != expected:
                    self.error(f"rsp_o {rsp}, expected {expected} for {a.req}")
                if a.access is not None and a.replay is None and a.chk_rsp_at is None:
                    self.error("rsp_o before any access")
                if hit and (a.hit_seen != t or s["replay_pending_o"]):
                    self.error("a replayed answer without its replay_hit_o pulse, or with "
                               "replay_pending_o still high")
            elif s["rsp_o"] != a.rsp_word:
                self.error("rsp_o changed before rsp_ready_i")
            if s["rsp_ready_i"] and a.rsp_taken is None:
                a.rsp_taken = t
                a.rec_at = t + rng.randint(1, 3)
                self.schedule(a.rec_at, "rec_i",
                              REC_LANES.pack([{"valid": 1, "last": 1, "pc": a.req["pc"]}, {}]),
                              lambda: self.record_done(a))

        if s["close_after_o"]:
            if a.rsp_taken is None or a.rsp_taken >= t:
                self.error("close_after_o before the response was taken")
            a.close_after = t

    def record_done(self, a):
        """The replayed access's instruction completes: the hold ends next cycle."""
        if a.hit_seen is not None and self.hold_from is not None and self.hold_until is None:
            self.hold_until = a.rec_at + 1

    def expected_rsp(self, a):
        base = {"valid": 1, "id": a.req["id"]}
        if a.replay is not None and a.replay[0] == "hit":
            return dict(base, data=a.replay[1][0], err=a.replay[1][1])
        if a.replay is not None:
            return None
        if a.access is None:
            return dict(base, data=0, err=0)
        if a.chk_rsp is None:
            return dict(base, data=-1, err=0)
        return dict(base, data=a.chk_rsp["data"], err=a.chk_rsp["err"])

    def accesses_to(self, req):
        want = checked_access(req, int(in_device(req["addr"])))
        return sum(1 for _, seen in self.accesses if seen == want)

# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------


def every_kind(rng):
    reqs = [make_req(rng, DOP_LOAD), make_req(rng, DOP_FENCE_I)]
    for rl in (0, 1):
        for op in (DOP_AMO, DOP_LR, DOP_SC):
            req = make_req(rng, op)
            req["rl"] = rl
            reqs.append(req)
    for pred in (0b0000, 0b0001, 0b0100, 0b0010, 0b1000, 0b1111):
        req = make_req(rng, DOP_FENCE)
        req["pred"] = {"i": pred >> 3, "o": (pred >> 2) & 1, "r": (pred >> 1) & 1,
                       "w": pred & 1}
        reqs.append(req)
    return reqs


@cocotb.test(timeout_time=200, timeout_unit="us")
async def drain_point_kinds(dut):
    """Each drain-point kind: store wait, access, response and epoch handshakes."""
    bench = Bench(dut, SEED)
    await bench.start()
    await bench.idle(4)
    points = [Point(req) for req in every_kind(bench.rng)]
    await bench.run(points)
    await bench.verify()
    if len(bench.completed) != len(points):
        bench.error(f"{len(bench.completed)} of {len(points)} drain points completed")
    bench.finish()


@cocotb.test(timeout_time=400, timeout_unit="us")
async def drain_point_random_order(dut):
    """Random arrival order of the gate conditions, with the next request waiting."""
    for mode in (MODE_DETECT, MODE_ROLLBACK):
        bench = Bench(dut, SEED + mode, mode)
        if mode == MODE_DETECT:
            await bench.start()
        else:
            await bench.reset()
        points = []
        for _ in range(120):
            points.append(Point(make_req(bench.rng)))
        await bench.run(points, overlap=0.6)
        if len(bench.completed) != len(points):
            bench.error(f"{len(bench.completed)} of {len(points)} drain points completed")
        bench.finish()


async def replay_setup(bench, op, wrote=1):
    req = make_req(bench.rng, op)
    first = Point(req, wrote=wrote)
    await bench.run([first])
    await bench.idle(3)
    return req, first


async def replay_again(bench, req, new_id=False):
    again = dict(req)
    if new_id:
        again["id"] = (req["id"] + 3) % 8
    point = Point(again)
    await bench.run([point])
    return point


@cocotb.test(timeout_time=200, timeout_unit="us")
async def replay_hit_after_resume(dut):
    """An identical drain point after a rollback is answered from the kept
    result, with one replay_hit_o pulse, no second access and interrupts held
    until its instruction completes. The identifier may differ."""
    bench = Bench(dut, SEED + 10, MODE_ROLLBACK)
    await bench.start()
    bench.irq_ones = True
    for op, new_id in ((DOP_LOAD, False), (DOP_AMO, True), (DOP_SC, False), (DOP_LR, True)):
        req, first = await replay_setup(bench, op)
        if first.chk_done is None:
            bench.error(f"first {req} issued no access")
        await bench.rollback()
        await bench.idle(5)
        hits = bench.hit_pulses
        again = await replay_again(bench, req, new_id)
        if again.replay is None or again.replay[0] != "hit":
            bench.error("the model did not keep the replay entry")
        if bench.hit_pulses != hits + 1:
            bench.error(f"{bench.hit_pulses - hits} replay_hit_o pulses for one reuse")
        if bench.accesses_to(req) != 1:
            bench.error(f"{bench.accesses_to(req)} bus accesses for {req}, expected 1")
        if bench.history[-1]["replay_pending_o"]:
            bench.error("replay_pending_o still high after the reuse")
        await bench.idle(10)
        await bench.verify()
        await bench.idle(3)
        bench.hold_from = bench.hold_until = None
    bench.finish()


@cocotb.test(timeout_time=200, timeout_unit="us")
async def replay_mismatch_reports(dut):
    """A different drain point after a rollback reports ERR_REPLAY with the
    entry's epoch, takes nothing until the next resume, and the entry stays
    pending for the next re-execution."""
    bench = Bench(dut, SEED + 11, MODE_ROLLBACK)
    await bench.start()
    for op, field in ((DOP_AMO, "data"), (DOP_LOAD, "addr"), (DOP_SC, "data"), (DOP_LOAD, "pc")):
        req, _ = await replay_setup(bench, op)
        await bench.rollback()
        other = dict(req)
        other[field] = req[field] ^ 0x8
        point = Point(other)
        await bench.run([point], stop_on_err=True)
        if point.err_seen is None:
            bench.error(f"no ERR_REPLAY for {other} after {req} was kept")
        accesses = len(bench.accesses)
        for _ in range(8):
            s = await bench.quiet()
            if s["req_ready_o"] or not s["replay_pending_o"]:
                bench.error("after ERR_REPLAY: request taken or replay entry no longer pending")
        await bench.rollback()
        again = await replay_again(bench, req)
        if again.hit_seen is None or len(bench.accesses) != accesses:
            bench.error(f"{req} not answered from the buffer after the mismatch's rollback")
        await bench.idle(4)
        await bench.verify()
        bench.hold_from = bench.hold_until = None
        await bench.idle(2)
    bench.finish()


@cocotb.test(timeout_time=200, timeout_unit="us")
async def replay_released_by_verified(dut):
    """After its epoch verifies the kept result is gone and the access is
    issued again after a later rollback."""
    bench = Bench(dut, SEED + 12, MODE_ROLLBACK)
    await bench.start()
    for op in (DOP_LOAD, DOP_AMO):
        req, _ = await replay_setup(bench, op)
        await bench.verify()
        await bench.idle(2)
        await bench.rollback()
        if bench.history[-1]["replay_pending_o"]:
            bench.error("replay_pending_o after a rollback with no entry")
        again = await replay_again(bench, req)
        if again.chk_done is None:
            bench.error(f"{req} after a verified epoch was not issued again")
        await bench.idle(2)
        await bench.verify()
    bench.finish()


@cocotb.test(timeout_time=400, timeout_unit="us")
async def rollback_at_every_state(dut):
    """A rollback in each drain-point state. Nothing reaches the core, an
    access on the bus runs to its end, and the re-executed point is answered
    from the buffer exactly when its result was kept."""
    bench = Bench(dut, SEED + 15, MODE_ROLLBACK)
    await bench.start()
    cases = []
    for state in (IO_CLOSE, IO_SETTLE, IO_WAIT, IO_ISSUE, IO_ACCESS, IO_RESPOND):
        for op, wrote in ((DOP_LOAD, None), (DOP_AMO, 1), (DOP_AMO, 0), (DOP_SC, 1), (DOP_SC, 0),
                          (DOP_LR, None), (DOP_FENCE_I, None)):
            if op == DOP_FENCE_I and state in (IO_ISSUE, IO_ACCESS):
                continue
            cases.append((state, op, wrote))
    for state, op, wrote in cases:
        req = make_req(bench.rng, op)
        point = Point(req, wrote=wrote)
        bench.rsp_ready_p = 0.0 if state == IO_RESPOND else 0.5
        caught = await bench.run([point], rollback_when=lambda a, s: s["state"] == state and not (
            state == IO_RESPOND and s["rsp_ready_i"]))
        name = f"{STATE_NAMES[state]} {req}"
        if caught is None:
            bench.error(f"{name}: state never reached")
            continue
        if point.rsp_taken is not None and state != IO_RESPOND:
            bench.error(f"{name}: response taken before the rollback")
        issued = point.chk_done is not None
        kept = issued and keeps_result(req, point.chk_rsp["wrote"])
        if kept != bench.replay.valid:
            bench.error(f"{name}: model entry {bench.replay.valid}, expected {kept}")
        bench.rsp_ready_p = 0.5
        again = await replay_again(bench, req)
        if kept and again.hit_seen is None:
            bench.error(f"{name}: kept result not reused")
        if not kept and checked_access(req, point.device) is not None and again.chk_done is None:
            bench.error(f"{name}: abandoned access not issued again")
        expected = 1 if kept or not issued else 2
        if checked_access(req, point.device) is not None and bench.accesses_to(req) != expected:
            bench.error(f"{name}: {bench.accesses_to(req)} bus accesses, expected {expected}")
        bench.accesses.clear()
        await bench.idle(2)
        await bench.verify()
        bench.hold_from = bench.hold_until = None
        await bench.idle(2)
    bench.finish()


@cocotb.test(timeout_time=200, timeout_unit="us")
async def no_issue_from_detection(dut):
    """An access waiting for the bus in the detection cycle, the cycle
    before the quiesce, is not issued even with the bus ready, so no
    device or atomic read starts after detection. It is dropped by the
    quiesce and issued once when it is re-executed."""
    bench = Bench(dut, SEED + 19, MODE_ROLLBACK)
    await bench.start()
    await bench.idle(4)

    async def settle():
        bench.accesses.clear()
        await bench.idle(2)
        await bench.verify()
        bench.hold_from = bench.hold_until = None
        await bench.idle(2)

    async def detect_then_rollback(point):
        detect = len(bench.history)
        s = await bench.quiet(read_stop_i=1, chk_ready_i=1)
        if s["chk_valid_o"] or any(t == detect for t, _ in bench.accesses):
            bench.error(f"{point.req}: access issued in the detection cycle")
        await bench.rollback(point)
        bench.inputs["read_stop_i"] = 0

    for op in (DOP_LOAD, DOP_AMO, DOP_LR, DOP_SC):
        # The bus ready is random, so a point is tried until it waits in the
        # issue state with the ready low
        for _ in range(20):
            req = make_req(bench.rng, op)
            point = Point(req, wrote=1)
            caught = await bench.run([point], on_rollback=detect_then_rollback,
                                     rollback_when=lambda a, s: s["state"] == IO_ISSUE
                                     and not s["chk_ready_i"])
            if caught is not None:
                break
            await settle()
        name = f"{req}"
        if caught is None:
            bench.error(f"{name}: issue state never reached with the bus ready low")
            continue
        if point.chk_done is not None or bench.accesses_to(req):
            bench.error(f"{name}: access reached the bus before the rollback")
        again = await replay_again(bench, req)
        if again.chk_done is None or bench.accesses_to(req) != 1:
            bench.error(f"{name}: {bench.accesses_to(req)} bus accesses after re-execution, "
                        f"expected 1")
        await settle()
    bench.finish()


@cocotb.test(timeout_time=300, timeout_unit="us")
async def dropped_access_unanswered(dut):
    """The bus drops a device load, AMO, LR or SC handed over in the cycles
    just before detection, because its read, or the SC's write, had not
    started. chk_drop_i comes in the first stopped cycle, as the bus
    registers it. io goes idle at once, answers no core and keeps no result.
    In mode 2 the re-executed access is issued again after the resume. In
    mode 1 nothing is issued until reset."""
    for mode in (MODE_ROLLBACK, MODE_DETECT):
        bench = Bench(dut, SEED + 30 + mode, mode)
        if mode == MODE_ROLLBACK:
            await bench.start()
        else:
            await bench.reset()
        await bench.idle(4)
        for op in (DOP_LOAD, DOP_AMO, DOP_LR, DOP_SC):
            req = make_req(bench.rng, op)
            if op == DOP_LOAD:
                req["addr"] = 0x00_1000_0040
            point = Point(req, wrote=1)
            name = f"mode {mode} {req}"

            def on_bus(a, s):
                # The bus never answers the access
                if a.chk_done == len(bench.history) - 1:
                    a.chk_rsp_at = a.chk_done + POINT_WATCHDOG
                return s["state"] == IO_ACCESS

            async def drop(a):
                s = await bench.quiet(read_stop_i=1)
                if s["chk_valid_o"] or s["state"] != IO_ACCESS:
                    bench.error(f"{name}: state {STATE_NAMES[s['state']]} in the detection "
                                "cycle, expected the access on the bus")
                bench.stopped = True
                stop = {"quiesce_i": 1} if mode == MODE_ROLLBACK else {"escalate_i": 1}
                bench.inputs.update(stop)
                await bench.quiet(chk_drop_i=1, **stop)
                for _ in range(4):
                    s = await bench.quiet(**stop)
                    if not s["idle_o"] or s["state"] != IO_IDLE:
                        bench.error(f"{name}: io not idle after the drop")
                        break
                bench.inputs["read_stop_i"] = 0

            caught = await bench.run([point], on_rollback=drop, rollback_when=on_bus)
            if caught is None or point.chk_done is None:
                bench.error(f"{name}: never reached the bus")
                continue
            if point.rsp_first is not None:
                bench.error(f"{name}: answered to the core")
            if mode == MODE_DETECT:
                await bench.quiet(squash_i=1, escalate_i=1)
                await escalated_quiet(bench, 20, other=make_req(bench.rng, DOP_LOAD))
                if len(bench.accesses) != 1:
                    bench.error(f"{name}: {len(bench.accesses)} bus accesses, expected the "
                                "dropped one")
                await end_escalation(bench)
                continue
            await bench.quiet(squash_i=1, quiesce_i=0)
            bench.replay.squash()
            if bench.history[-1]["replay_pending_o"]:
                bench.error(f"{name}: a replay entry is pending for the dropped access")
            await bench.quiet()
            await bench.quiet(resumed_i=1)
            bench.stopped = False
            again = await replay_again(bench, req)
            if again.chk_done is None or again.hit_seen is not None:
                bench.error(f"{name}: not issued again after the resume")
            if bench.accesses_to(req) != 2:
                bench.error(f"{name}: {bench.accesses_to(req)} bus accesses, expected 2")
            bench.accesses.clear()
            await bench.idle(2)
            await bench.verify()
            bench.hold_from = bench.hold_until = None
            await bench.idle(2)
        bench.finish()


@cocotb.test(timeout_time=200, timeout_unit="us")
async def repeated_rollbacks(dut):
    """A second rollback before the reused access's epoch verifies reuses
    the entry again, and one before the re-execution keeps it pending."""
    bench = Bench(dut, SEED + 16, MODE_ROLLBACK)
    await bench.start()
    bench.irq_ones = True
    req, _ = await replay_setup(bench, DOP_LOAD)
    await bench.rollback()
    await bench.idle(3)
    await bench.rollback()
    await replay_again(bench, req)
    await bench.idle(4)
    await bench.rollback()
    await replay_again(bench, req, new_id=True)
    if bench.hit_pulses != 2 or bench.accesses_to(req) != 1:
        bench.error(f"{bench.hit_pulses} reuses and {bench.accesses_to(req)} accesses, expected "
                    "2 and 1")
    await bench.idle(3)
    await bench.verify()
    await bench.idle(4)
    bench.finish()


@cocotb.test(timeout_time=200, timeout_unit="us")
async def slow_response_across_quiesce(dut):
    """A mismatch while a device load or AMO waits many cycles for its
    response: the quiesce waits, the result is kept and reaches no core."""
    bench = Bench(dut, SEED + 17, MODE_ROLLBACK)
    await bench.start()
    for op in (DOP_LOAD, DOP_AMO):
        req = make_req(bench.rng, op)
        point = Point(req, wrote=1)

        def slow(a, s):
            if a.chk_done is not None and a.chk_rsp_at is not None and a.chk_done + 60 > \
                    a.chk_rsp_at:
                a.chk_rsp_at = a.chk_done + 60
            return s["state"] == IO_ACCESS and a.chk_done is not None and \
                len(bench.history) > a.chk_done + 5
        await bench.run([point], rollback_when=slow)
        again = await replay_again(bench, req)
        if again.hit_seen is None or bench.accesses_to(req) != 1:
            bench.error(f"{req}: result of the slow access not reused")
        bench.accesses.clear()
        await bench.idle(2)
        await bench.verify()
        bench.hold_from = bench.hold_until = None
        await bench.idle(2)
    bench.finish()


@cocotb.test(timeout_time=100, timeout_unit="us")
async def escalation_squash_on_access(dut):
    """A squash with no quiesce, as on an escalation, while an access is on
    the bus: the access ends and its result reaches no core."""
    bench = Bench(dut, SEED + 18)
    await bench.start()

    async def escalate(a):
        bench.stopped = True
        a.chk_rsp_at = len(bench.history) + 4
        await bench.quiet(squash_i=1)
        for _ in range(8):
            t = len(bench.history)
            s = await bench.quiet(chk_rsp_i=CHK_RSP.pack(a.chk_rsp) if t == a.chk_rsp_at else 0)
            if t <= a.chk_rsp_at and s["idle_o"]:
                bench.error("idle_o high while the access is on the bus")
            if t > a.chk_rsp_at and not s["idle_o"]:
                bench.error("idle_o low after the access's response")

    for op in (DOP_LOAD, DOP_AMO):
        point = Point(make_req(bench.rng, op), wrote=1)
        caught = await bench.run([point], on_rollback=escalate,
                                 rollback_when=lambda a, s: s["state"] == IO_ACCESS)
        if caught is None:
            bench.error(f"{point.req} never reached the bus")
        await bench.reset()
    bench.finish()


async def escalated_quiet(bench, cycles, other=None):
    """Cycles of an escalated block, with the bus ready, every condition of
    a drain point met and, when given, another request on the port."""
    for _ in range(cycles):
        s = await bench.quiet(req_valid_i=int(other is not None),
                              req_i=DREQ.pack(other) if other is not None else 0,
                              req_device_i=int(other is not None and in_device(other["addr"])),
                              all_verified_i=1, sb_wait_clear_i=1, chk_ready_i=1, rsp_ready_i=1)
        if s["replay_hit_o"]:
            bench.error("replay_hit_o after the escalation")


async def end_escalation(bench):
    """Reset ends the escalation, and a drain point then runs as usual."""
    bench.inputs.update(escalate_i=0, req_valid_i=0, all_verified_i=0, sb_wait_clear_i=0)
    await bench.reset()
    point = Point(make_req(bench.rng, DOP_LOAD))
    await bench.run([point])
    if point.rsp_taken is None or point.chk_done is None:
        bench.error(f"{point.req} after the reset: not issued or not answered")
    await bench.idle(2)
    await bench.verify()
    await bench.idle(2)
    bench.accesses.clear()


@cocotb.test(timeout_time=200, timeout_unit="us")
async def escalation_while_load_waits(dut):
    """An escalation while a device load waits, in each state before the
    access is taken by the bus. Its squash follows a cycle later, as at the
    top level. The load is never issued or answered, though every condition
    it waits for is then met and the bus is ready, and no request is taken
    until reset. The race case lets the store wait clear in the last cycle
    before the escalation, so the load enters the issue state in the
    escalation cycle, as behind a store the drain drops for an ECC error."""
    # case name: (state at the escalation, condition held back before it)
    cases = {
        "close": (IO_CLOSE, "close_ack_i"),
        "settle": (IO_SETTLE, None),
        "wait for verify": (IO_WAIT, "all_verified_i"),
        "wait for the stores": (IO_WAIT, "sb_wait_clear_i"),
        "store wait cleared a cycle ahead": (IO_ISSUE, "sb_wait_clear_i"),
        "issue with the bus busy": (IO_ISSUE, "chk_ready_i"),
    }
    for mode in (MODE_DETECT, MODE_ROLLBACK):
        bench = Bench(dut, SEED + 22 + mode, mode)
        if mode == MODE_DETECT:
            await bench.start()
        else:
            await bench.reset()
        await bench.idle(4)
        for name, (state, held) in cases.items():
            req = make_req(bench.rng, DOP_LOAD)
            req["addr"] = 0x00_1000_0040
            race = name.startswith("store wait cleared")
            bench.inputs.update(req_valid_i=1, req_i=DREQ.pack(req), req_device_i=1,
                                all_verified_i=1, sb_wait_clear_i=1, drain_ok_i=1,
                                chk_ready_i=1, rsp_ready_i=1, close_ack_i=0, chk_rsp_i=0,
                                quiesce_i=0, squash_i=0, resumed_i=0, verified_i=0, rec_i=0)
            if held is not None:
                bench.inputs[held] = 0
            escalated = None
            for _ in range(60):
                t = len(bench.history)
                s = await bench.step()
                bench.inputs["drain_ok_i"] = 0
                if s["req_ready_o"]:
                    bench.inputs["req_valid_i"] = 0
                if escalated is not None:
                    if t == escalated and s["state"] != state:
                        bench.error(f"{name}: state {STATE_NAMES[s['state']]} at the escalation, "
                                    f"expected {STATE_NAMES[state]}")
                    break
                if bench.accesses or DRSP.unpack(s["rsp_o"])["valid"]:
                    bench.error(f"{name}: access or response before the escalation")
                bench.inputs["close_ack_i"] = int(s["close_req_o"] and held != "close_ack_i"
                                                  and not bench.inputs["close_ack_i"])
                # The escalation is driven into the cycle after the trigger,
                # and the race case opens the store wait one cycle earlier
                if race and s["state"] == IO_WAIT and not bench.inputs["sb_wait_clear_i"]:
                    bench.inputs["sb_wait_clear_i"] = 1
                    continue
                trigger = IO_WAIT if race else state
                if s["state"] == trigger and (not race or s["sb_wait_clear_i"]):
                    escalated = t + 1
                    bench.inputs["escalate_i"] = 1
                    bench.stopped = True
                    bench.inputs[held or "chk_ready_i"] = 1
            if escalated is None:
                bench.error(f"{name}: state {STATE_NAMES[state]} never reached")
            await bench.quiet(squash_i=1, chk_ready_i=1)
            await escalated_quiet(bench, 40, other=make_req(bench.rng, DOP_AMO))
            if bench.accesses:
                bench.error(f"{name}: {len(bench.accesses)} bus accesses after the escalation")
            await end_escalation(bench)
        bench.finish()


@cocotb.test(timeout_time=200, timeout_unit="us")
async def escalation_after_issue(dut):
    """An escalation in a cycle after the bus took a device load or AMO: the
    access runs to its end, its result reaches no core, io is idle after the
    response, and nothing else is issued or taken until reset. The
    response comes in the escalation cycle, soon after it, or much later."""
    for mode in (MODE_DETECT, MODE_ROLLBACK):
        bench = Bench(dut, SEED + 25 + mode, mode)
        if mode == MODE_DETECT:
            await bench.start()
        else:
            await bench.reset()
        for op in (DOP_LOAD, DOP_AMO):
            for delay in (0, 3, 40):
                req = make_req(bench.rng, op)
                point = Point(req, wrote=1)

                async def escalate(a):
                    bench.stopped = True
                    bench.inputs["escalate_i"] = 1
                    a.chk_rsp_at = len(bench.history) + delay
                    for k in range(delay + 4):
                        t = len(bench.history)
                        # A result kept ahead of the squash holds the interrupts
                        if k == 1 and a.chk_rsp_at < t:
                            bench.hold_from = t + 2
                            bench.hold_until = None
                        s = await bench.quiet(squash_i=int(k == 1),
                                              chk_rsp_i=CHK_RSP.pack(a.chk_rsp)
                                              if t == a.chk_rsp_at else 0)
                        if t <= a.chk_rsp_at and s["idle_o"]:
                            bench.error(f"{req}: idle_o high while the access is on the bus")
                        if t > a.chk_rsp_at and (not s["idle_o"] or s["state"] != IO_IDLE):
                            bench.error(f"{req}: not idle after the access's response")

                def on_bus(a, s):
                    # The response is left to the escalation
                    if a.chk_done == len(bench.history) - 1:
                        a.chk_rsp_at = a.chk_done + POINT_WATCHDOG
                    return s["state"] == IO_ACCESS

                caught = await bench.run([point], on_rollback=escalate, rollback_when=on_bus)
                if caught is None:
                    bench.error(f"{req} never reached the bus")
                elif point.rsp_first is not None:
                    bench.error(f"{req}: answered to the core")
                await escalated_quiet(bench, 20, other=make_req(bench.rng, DOP_LOAD))
                if len(bench.accesses) != 1:
                    bench.error(f"{req}: {len(bench.accesses)} bus accesses, expected the one "
                                f"taken before the escalation")
                await end_escalation(bench)
        bench.finish()


@cocotb.test(timeout_time=100, timeout_unit="us")
async def interrupt_register(dut):
    """lead_irq_o follows the interrupt inputs one cycle later."""
    bench = Bench(dut, SEED + 13)
    await bench.start()
    await bench.idle(300)
    bench.finish()


@cocotb.test(timeout_time=200, timeout_unit="us")
async def reset_mid_drain_point(dut):
    """A reset while a drain point waits, then a drain point in the first cycle after it."""
    bench = Bench(dut, SEED + 14, MODE_ROLLBACK)
    await bench.start()
    req, _ = await replay_setup(bench, DOP_AMO)

    # Stop a second drain point while it waits for drain_ok
    waiting = Point(make_req(bench.rng, DOP_LOAD))
    bench.inputs.update(req_valid_i=1, req_i=DREQ.pack(waiting.req), req_device_i=1,
                        close_ack_i=0, drain_ok_i=0, all_verified_i=0, sb_wait_clear_i=0)
    for _ in range(6):
        s = await bench.step()
        bench.inputs["req_valid_i"] = 0
        bench.inputs["close_ack_i"] = int(s["close_req_o"])
    await bench.reset(cycles=3, check=True)

    # Request presented in the first cycle after reset: ready is low in that
    # cycle, so it is taken in the second
    first = Point(dict(req))
    first_cycle = len(bench.history)
    await bench.run([first])
    if first.accept != first_cycle + 1:
        bench.error(f"request presented in the first cycle after reset taken at cycle "
                    f"{first.accept}, expected {first_cycle + 1}")
    await bench.idle(2)
    await bench.reset()

    # The kept result did not survive the reset
    await bench.rollback()
    again = Point(dict(req))
    await bench.run([again])
    if again.chk_done is None:
        bench.error("drain point after reset and resume answered without an access")
    bench.finish()


@cocotb.test(timeout_time=100, timeout_unit="us")
async def stale_verified_after_close(dut):
    """The verified state is not trusted until the closed epoch can show in it."""
    bench = Bench(dut, SEED + 20)
    await bench.start()
    req = make_req(bench.rng, DOP_LOAD)
    bench.inputs.update(req_valid_i=1, req_i=DREQ.pack(req), req_device_i=1, all_verified_i=1,
                        sb_wait_clear_i=1, drain_ok_i=0, chk_ready_i=1, rsp_ready_i=1)
    # The checkpoint unit still shows every epoch verified in the three cycles
    # after the close acknowledge, then sees the closed epoch
    acked = None
    for t in range(40):
        s = await bench.step()
        if s["req_ready_o"]:
            bench.inputs["req_valid_i"] = 0
        bench.inputs["drain_ok_i"] = int(t == 3)
        if s["close_req_o"] and acked is None:
            bench.inputs["close_ack_i"] = 1
            acked = t
        else:
            bench.inputs["close_ack_i"] = 0
        if acked is not None:
            bench.inputs["all_verified_i"] = int(t - acked < 3 or t - acked > 20)
        if s["chk_valid_o"] and acked is not None and t - acked <= 20:
            bench.error(f"access issued {t - acked} cycles after the close, before the closed "
                        "epoch verified")
    if acked is None:
        bench.error("no close request")
    bench.finish()


@cocotb.test(timeout_time=100, timeout_unit="us")
async def compare_before_request(dut):
    """The trailing copy of a drain point can compare equal while the
    request still waits behind a store in the ingress queue. The verdict
    is kept until the request arrives and the access is then issued."""
    bench = Bench(dut, SEED + 21)
    await bench.start()
    for op, early in ((DOP_AMO, 2), (DOP_LOAD, 6), (DOP_FENCE_I, 3)):
        req = make_req(bench.rng, op)
        expects_access = checked_access(req, int(in_device(req["addr"]))) is not None
        bench.inputs.update(req_valid_i=0, all_verified_i=1, sb_wait_clear_i=1, chk_ready_i=1,
                            rsp_ready_i=1, close_ack_i=0, chk_rsp_i=0)
        for t in range(early):
            bench.inputs["drain_ok_i"] = int(t == 0)
            await bench.step()
        bench.inputs.update(drain_ok_i=0, req_valid_i=1, req_i=DREQ.pack(req),
                            req_device_i=int(in_device(req["addr"])))
        issued = answered = False
        for _ in range(60):
            s = await bench.step()
            if s["req_ready_o"]:
                bench.inputs["req_valid_i"] = 0
            bench.inputs["close_ack_i"] = int(s["close_req_o"] and not bench.inputs["close_ack_i"])
            bench.inputs["chk_rsp_i"] = 0
            if s["chk_valid_o"]:
                issued = True
                bench.inputs["chk_rsp_i"] = CHK_RSP.pack({"valid": 1, "data": 5})
            if DRSP.unpack(s["rsp_o"])["valid"]:
                answered = True
                break
        if expects_access and not issued:
            bench.error(f"op {op}: no access issued after a compare verdict {early} cycles ahead "
                        "of the request")
        if not answered:
            bench.error(f"op {op}: no response after a compare verdict {early} cycles ahead of the "
                        "request")
        await bench.reset()
    bench.finish()
