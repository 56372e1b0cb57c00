# =============================================================================
# tb_rollback_seq.py
# Sequencer start, entry, exit, escalation and timeout tests
# =============================================================================

import random
import sys
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly

sys.path.insert(0, str(Path(__file__).resolve().parents[2]))
sys.path.insert(0, str(Path(__file__).resolve().parent))
from seq_model import (  # noqa: E402
    CAUSE_SOURCE,
    ERR,
    ERR_ACK_TIMEOUT,
    ERR_BUS_WRITE,
    ERR_FETCH_DEVICE,
    ERR_IN,
    ERR_SELFTEST,
    FATAL_CAUSES,
    LOCK_PC,
    MISMATCH_CAUSES,
    MODE_DETECT,
    MODE_ROLLBACK,
    MODE_SPLIT,
    RESTORE_CORES,
    SHADOW_PC,
    SPLIT_PC,
    CoreModel,
    WalkModel,
    entry_writes,
    make_cfg,
)

SEED = 9191
CLOCK_NS = 2
MAX_REPORT = 12
SEQ_WATCHDOG = 600
CFG_TIMEOUT = 400

OUTPUTS = ["mode_o", "skew_o", "mode_busy_o", "core_restore_o", "restore_start_o",
           "shadow_init_o", "freeze_o", "squash_o", "flush_o", "quiesce_o", "policy_stop_o",
           "resumed_o", "wake_all_o", "count_load_o", "epoch_entry_o", "close_req_o",
           "escalate_o", "err_o"]
RESET_LOW = ["restore_start_o", "shadow_init_o", "squash_o", "resumed_o", "count_load_o",
          "epoch_entry_o", "close_req_o", "escalate_o", "freeze_o", "flush_o", "quiesce_o"]

# -----------------------------------------------------------------------------
# Bench
# -----------------------------------------------------------------------------


class Bench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.cores = [CoreModel(self.rng), CoreModel(self.rng)]
        self.walk = WalkModel()
        self.history = []
        self.errors = []
        self.cfg = make_cfg()
        self.start = 0
        self.err = [{} for _ in range(7)]
        self.rd_idle = [1, 1]
        self.wr_idle = [1, 1]
        self.sb_empty = 1
        self.all_verified = 1
        self.io_idle = 1
        self.held = [0, 0]
        self.close_ack_at = None
        self.close_ack_delay = (1, 4)

    def error(self, text):
        self.errors.append(text)

    def finish(self):
        if self.errors:
            shown = "\n".join(self.errors[:MAX_REPORT])
            raise AssertionError(f"{len(self.errors)} errors, first ones:\n{shown}")

    async def start_clock(self):
        cocotb.start_soon(Clock(self.dut.clk_i, CLOCK_NS, unit="ns").start())

    @property
    def now(self):
        return len(self.history)

    async def step(self, reset=False):
        t = self.now
        dut = self.dut
        acks = [core.drive(t) for core in self.cores]
        rest_wr, done = self.walk.drive(t)
        await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 0 if reset else 1
        dut.cfg_i.value = self.cfg
        dut.start_i.value = self.start
        dut.err_i.value = ERR_IN.pack(self.err)
        dut.core_halt_ack_i.value = acks[0][0] | (acks[1][0] << 1)
        dut.core_inv_ack_i.value = acks[0][1] | (acks[1][1] << 1)
        dut.bus_rd_idle_i.value = self.rd_idle[0] | (self.rd_idle[1] << 1)
        dut.bus_wr_idle_i.value = self.wr_idle[0] | (self.wr_idle[1] << 1)
        dut.core_held_i.value = self.held[0] | (self.held[1] << 1)
        dut.sb_empty_i.value = self.sb_empty
        dut.all_verified_i.value = self.all_verified
        dut.io_idle_i.value = self.io_idle
        dut.target_i.value = 0
        dut.shadow_pc_i.value = SHADOW_PC
        dut.rest_wr_i.value = rest_wr
        dut.restore_done_i.value = done
        dut.close_ack_i.value = int(self.close_ack_at == t)
        await ReadOnly()

        s = {name: int(getattr(dut, name).value) for name in OUTPUTS}
        s["restore"] = RESTORE_CORES.unpack(s["core_restore_o"])
        s["err"] = ERR.unpack(s["err_o"])
        s.update(reset=reset, start=self.start, halt_ack=[a[0] for a in acks],
                 inv_ack=[a[1] for a in acks], idle=all(self.rd_idle + self.wr_idle),
                 quiet=all(self.rd_idle + self.wr_idle) and self.sb_empty
                 and self.all_verified and self.io_idle,
                 cfg_mode=self.cfg, close_ack=int(self.close_ack_at == t))
        self.history.append(s)

        if not reset:
            for n, core in enumerate(self.cores):
                core.update(t, s["restore"][n])
            if s["shadow_init_o"]:
                self.walk.init()
            if s["restore_start_o"]:
                self.walk.start(t)
            if s["close_req_o"] and (self.close_ack_at is None or self.close_ack_at < t):
                self.close_ack_at = t + self.rng.randint(*self.close_ack_delay)
        else:
            for core in self.cores:
                core.update(t, {"halt_req": 1, "inv_req": 0})
        return s

    async def run(self, cycles):
        for _ in range(cycles):
            await self.step()

    async def wait_for(self, what, condition, limit=SEQ_WATCHDOG):
        for _ in range(limit):
            s = await self.step()
            if condition(s):
                return self.now - 1
        self.error(f"watchdog: {what} not seen within {limit} cycles")
        return None

    async def reset(self, cycles=3):
        for _ in range(cycles):
            await self.step(reset=True)

    async def pulse_start(self):
        self.start = 1
        await self.step()
        self.start = 0
        return self.now - 1

# -----------------------------------------------------------------------------
# History views
# -----------------------------------------------------------------------------


def halt(s, n):
    return s["restore"][n]["halt_req"]


def first(history, begin, end, condition):
    for t in range(begin, min(end, len(history))):
        if condition(history[t]):
            return t
    return None


def cycles_where(history, begin, end, condition):
    return [t for t in range(begin, min(end, len(history))) if condition(history[t])]


def writes_in(history, begin, end):
    """Per core: list of (cycle, dest, idx, data) restore-port writes."""
    out = [[], []]
    for t in range(begin, min(end, len(history))):
        for n in range(2):
            for lane in history[t]["restore"][n]["wr"]:
                if lane["valid"]:
                    out[n].append((t, lane["dest"], lane["idx"], lane["data"]))
    return out

# -----------------------------------------------------------------------------
# Sequence checks
# -----------------------------------------------------------------------------


def check_quiet_restore_port(bench, history, begin, end, what):
    for t in range(begin, min(end, len(history))):
        for n in range(2):
            r = history[t]["restore"][n]
            if r["inv_req"] or any(lane["valid"] for lane in r["wr"]):
                bench.error(f"{what}: core {n} gets a register write or invalidate at cycle {t}")
                return


def check_split_release(bench, history, begin, end, pcs, what):
    """pc_load of each core's PC, then both halts fall together."""
    loads = [cycles_where(history, begin, end, lambda s, n=n: s["restore"][n]["pc_load"])
             for n in range(2)]
    for n in range(2):
        if len(loads[n]) != 1:
            bench.error(f"{what}: core {n} gets {len(loads[n])} pc_load pulses, expected one")
            return None
        pc = history[loads[n][0]]["restore"][n]["pc"]
        if pc != pcs[n]:
            bench.error(f"{what}: core {n} pc_load {pc:#x}, expected {pcs[n]:#x}")
    falls = [first(history, max(loads[n][0], begin), end, lambda s, n=n: not halt(s, n))
             for n in range(2)]
    if None in falls:
        bench.error(f"{what}: halt_req did not fall ({falls})")
        return None
    if falls[0] != falls[1]:
        bench.error(f"{what}: halt_req falls at {falls[0]} and {falls[1]}, expected one cycle")
    for n in range(2):
        if falls[n] <= loads[n][0]:
            bench.error(f"{what}: core {n} resumes in the pc_load cycle")
        acked = first(history, begin, falls[n], lambda s, n=n: s["halt_ack"][n])
        if acked is None:
            bench.error(f"{what}: core {n} resumed without a halt acknowledge")
    check_quiet_restore_port(bench, history, begin, end, what)
    return max(falls)


def check_entry(bench, history, begin, end, skew, mode, what, draining=True):
    """Lockstep entry from cycle begin: order, entry writes, PC, invalidate,
    resume. A START entry finds the cores halted since reset, so their halt
    stays without drain, and halt_drain never changes while halt_req is high."""
    inits = cycles_where(history, begin, end, lambda s: s["shadow_init_o"])
    entries = cycles_where(history, begin, end, lambda s: s["epoch_entry_o"])
    counts = cycles_where(history, begin, end, lambda s: s["count_load_o"])
    if len(inits) != 1 or len(entries) != 1 or len(counts) != 1:
        bench.error(f"{what}: shadow_init {inits}, epoch_entry {entries}, count_load {counts}, "
                    "expected one pulse each")
        return None
    init = inits[0]
    if entries[0] != init:
        bench.error(f"{what}: epoch_entry_o at {entries[0]}, shadow_init_o at {init}")
    if counts[0] != init + 1:
        bench.error(f"{what}: count_load_o at {counts[0]}, expected {init + 1}")

    # Halted, acknowledged and idle before the shadow is loaded
    for n in range(2):
        if not history[init]["halt_ack"][n] or not halt(history[init], n):
            bench.error(f"{what}: shadow_init_o at {init} before core {n} is halted")
        if history[init]["restore"][n]["halt_drain"] != int(draining):
            kind = "a draining halt" if draining else "the halt from reset"
            bench.error(f"{what}: core {n} halt at shadow_init_o is not {kind}")
        for t in range(max(begin, 1), end):
            now, before = history[t]["restore"][n], history[t - 1]["restore"][n]
            if now["halt_req"] and before["halt_req"] and now["halt_drain"] != before["halt_drain"]:
                bench.error(f"{what}: core {n} halt_drain changes at {t} while halt_req is high")
                break
    if not history[init]["idle"]:
        bench.error(f"{what}: shadow_init_o at {init} before the bus was idle")
    for t in range(begin, init + 1):
        for n in range(2):
            r = history[t]["restore"][n]
            if r["halt_req"] and not r["halt_drain"] and t > begin and \
                    not history[t - 1]["restore"][n]["halt_req"]:
                bench.error(f"{what}: core {n} halted at {t} without drain")

    # Entry writes: same to both cores, two per cycle, each entry once
    writes = writes_in(history, begin, end)
    if [(t, d, i, v) for t, d, i, v in writes[0]] != writes[1]:
        bench.error(f"{what}: the two cores get different register writes")
    expected = entry_writes()
    seen = {}
    for t, dest, idx, data in writes[0]:
        key = (dest, idx)
        if key in seen:
            bench.error(f"{what}: {key} written twice")
        seen[key] = data
        if t < init:
            bench.error(f"{what}: register write at {t} before shadow_init_o")
        s = history[t]
        if not (halt(s, 0) and halt(s, 1) and all(s["halt_ack"])):
            bench.error(f"{what}: register write at {t} while a core is not halted")
    missing = sorted(set(expected) - set(seen))
    extra = sorted(set(seen) - set(expected))
    wrong = sorted(key for key in set(seen) & set(expected) if seen[key] != expected[key])
    if missing or extra or wrong:
        bench.error(f"{what}: entry writes missing {missing[:6]}, extra {extra[:6]}, wrong "
                    f"{[(k, hex(seen[k]), hex(expected[k])) for k in wrong[:4]]}")
    write_cycles = sorted({t for t, _, _, _ in writes[0]})
    if len(write_cycles) != (len(expected) + 1) // 2:
        bench.error(f"{what}: entry writes take {len(write_cycles)} cycles, expected "
                    f"{(len(expected) + 1) // 2} at two per cycle")

    # PC load and invalidate, both cores in the same cycle
    marks = {}
    for field in ("pc_load", "inv_req"):
        per_core = [cycles_where(history, begin, end, lambda s, n=n, f=field: s["restore"][n][f])
                    for n in range(2)]
        if len(per_core[0]) != 1 or per_core[0] != per_core[1]:
            bench.error(f"{what}: {field} at {per_core}, expected one shared cycle")
            return None
        marks[field] = per_core[0][0]
    for n in range(2):
        pc = history[marks["pc_load"]]["restore"][n]["pc"]
        if pc != LOCK_PC:
            bench.error(f"{what}: core {n} pc_load {pc:#x}, expected {LOCK_PC:#x}")

    # Resume: leading core after everything, trailing core skew cycles later
    inv_acks = [first(history, marks["inv_req"] + 1, end, lambda s, n=n: s["inv_ack"][n])
                for n in range(2)]
    last = max([marks["pc_load"], init + 1] + write_cycles[-1:] +
               [a for a in inv_acks if a is not None])
    lead = first(history, init, end, lambda s: not halt(s, 0))
    if lead is None or None in inv_acks:
        bench.error(f"{what}: leading core not resumed (inv_ack {inv_acks})")
        return None
    if lead <= last:
        bench.error(f"{what}: leading core resumes at {lead}, not after cycle {last}")
    trail = first(history, init, end, lambda s: not halt(s, 1))
    if trail != lead + skew:
        bench.error(f"{what}: trailing core resumes at {trail}, expected {lead + skew} "
                    f"(skew {skew})")
    bench.dut._log.info(f"{what}: shadow_init {init}, writes {write_cycles[0] if write_cycles else None}"
                        f"..{write_cycles[-1] if write_cycles else None} ({len(writes[0])}), "
                        f"pc_load {marks['pc_load']}, inv_req {marks['inv_req']}, inv_ack "
                        f"{inv_acks}, resume {lead} and {trail}")
    settle = (trail or lead) + 3
    if settle < len(history):
        s = history[settle]
        if s["mode_o"] != mode:
            bench.error(f"{what}: mode_o {s['mode_o']} after entry, expected {mode}")
        if s["skew_o"] != skew:
            bench.error(f"{what}: skew_o {s['skew_o']}, expected {skew}")
        if s["escalate_o"]:
            bench.error(f"{what}: escalate_o during entry")
    return lead


def check_busy(bench, history, begin, busy_end, settle_end, what):
    for t in range(begin + 2, busy_end):
        if not history[t]["mode_busy_o"]:
            bench.error(f"{what}: mode_busy_o low at {t} during the sequence")
            break
    for t in range(busy_end + 6, settle_end):
        if history[t]["mode_busy_o"]:
            bench.error(f"{what}: mode_busy_o still high at {t} after the sequence")
            break

# -----------------------------------------------------------------------------
# Scenarios
# -----------------------------------------------------------------------------


async def open_bench(dut, seed, skew=2, ack_timeout=400):
    bench = Bench(dut, seed)
    await bench.start_clock()
    bench.cfg = make_cfg(MODE_SPLIT, skew, ack_timeout)
    await bench.reset()
    await bench.run(8)
    return bench


async def start_split(bench, what="split start"):
    begin = await bench.pulse_start()
    await bench.wait_for(f"{what} release",
                         lambda s: not halt(s, 0) and not halt(s, 1) and not s["mode_busy_o"])
    await bench.run(8)
    end = bench.now
    released = check_split_release(bench, bench.history, begin, end, SPLIT_PC, what)
    if released is not None:
        check_busy(bench, bench.history, begin, released, end, what)
        if bench.history[-1]["mode_o"] != MODE_SPLIT:
            bench.error(f"{what}: mode_o {bench.history[-1]['mode_o']}, expected split")
    for t in range(begin, end):
        if bench.history[t]["shadow_init_o"] or bench.history[t]["restore_start_o"]:
            bench.error(f"{what}: shadow or restore started at {t}")
            break
    return released


async def start_lockstep(bench, mode, skew, idle_delay=10, what="lockstep start"):
    """START with a lockstep mode, the bus busy for idle_delay cycles."""
    bench.cfg = make_cfg(mode, skew, CFG_TIMEOUT)
    bench.rd_idle = [0, 1]
    begin = await bench.pulse_start()
    await bench.run(idle_delay)
    bench.rd_idle = [1, 1]
    await entry_tail(bench, begin, mode, skew, what, draining=False)
    return begin


async def entry_tail(bench, begin, mode, skew, what, skew_write=True, draining=True):
    # SKEW changes after START must not move the trailing core
    if skew_write:
        bench.cfg = make_cfg(mode, (skew % 4) + 1, CFG_TIMEOUT)
    await bench.wait_for(f"{what} release", lambda s: not halt(s, 0) and not halt(s, 1))
    bench.cfg = make_cfg(mode, skew, CFG_TIMEOUT)
    await bench.run(10)
    lead = check_entry(bench, bench.history, begin, bench.now, skew, mode, what, draining)
    if lead is not None:
        check_busy(bench, bench.history, begin, lead, bench.now, what)

# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------


@cocotb.test(timeout_time=100, timeout_unit="us")
async def start_in_split(dut):
    """START with MODE split: pc_load per core, both resume together."""
    bench = await open_bench(dut, SEED)
    for t, s in enumerate(bench.history[3:], start=3):
        if not halt(s, 0) or not halt(s, 1):
            bench.error(f"halt_req low at {t} before START")
    await start_split(bench)
    bench.finish()


@cocotb.test(timeout_time=200, timeout_unit="us")
async def start_in_lockstep(dut):
    """START with a lockstep mode: the entry sequence for every skew."""
    for skew in (1, 2, 3, 4):
        mode = MODE_DETECT if skew % 2 else MODE_ROLLBACK
        bench = Bench(dut, SEED + skew)
        if skew == 1:
            await bench.start_clock()
        bench.cfg = make_cfg(MODE_SPLIT, skew, CFG_TIMEOUT)
        await bench.reset()
        await bench.run(8)
        await start_lockstep(bench, mode, skew, idle_delay=5 + 5 * skew,
                             what=f"lockstep start skew {skew}")
        bench.finish()


async def enter_from_split(bench, mode, skew):
    await start_split(bench)
    await bench.run(10)
    begin = bench.now
    bench.cfg = make_cfg(mode, skew, CFG_TIMEOUT)
    await bench.run(2)
    bench.wr_idle = [1, 0]
    await bench.run(12)
    bench.wr_idle = [1, 1]
    await entry_tail(bench, begin, mode, skew, f"split to mode {mode}", skew_write=False)
    halts = [first(bench.history, begin, bench.now, lambda s, n=n: halt(s, n)) for n in range(2)]
    for n in range(2):
        if halts[n] is None:
            bench.error(f"split to mode {mode}: core {n} never halted")
        elif not bench.history[halts[n]]["restore"][n]["halt_drain"]:
            bench.error(f"split to mode {mode}: core {n} halted without drain")
    return begin


@cocotb.test(timeout_time=200, timeout_unit="us")
async def start_at_once_after_reset(dut):
    """START in the first cycle after reset, with both cores acknowledging
    and the bus idle, switches the mode before the halt delay line has
    shifted SKEW times. halt_drain stays clear on both cores."""
    for skew in (1, 4):
        bench = Bench(dut, SEED + 120 + skew)
        if skew == 1:
            await bench.start_clock()
        for core in bench.cores:
            core.halt_delay = (1, 1)
        bench.cfg = make_cfg(MODE_DETECT, skew, CFG_TIMEOUT)
        await bench.reset()
        what = f"START after reset skew {skew}"
        begin = await bench.pulse_start()
        await entry_tail(bench, begin, MODE_DETECT, skew, what, draining=False)
        bench.finish()


@cocotb.test(timeout_time=200, timeout_unit="us")
async def split_to_lockstep(dut):
    """A MODE change from split runs the entry sequence with a draining halt."""
    bench = await open_bench(dut, SEED + 20, skew=3)
    await enter_from_split(bench, MODE_DETECT, 3)
    bench.finish()


@cocotb.test(timeout_time=300, timeout_unit="us")
async def lockstep_exit(dut):
    """Lockstep to split: close, draining halts with skew, drain waits, release."""
    for skew in (2, 4):
        bench = Bench(dut, SEED + 30 + skew)
        if skew == 2:
            await bench.start_clock()
        bench.cfg = make_cfg(MODE_SPLIT, skew, CFG_TIMEOUT)
        await bench.reset()
        await bench.run(8)
        await start_lockstep(bench, MODE_ROLLBACK, skew, what=f"entry before exit skew {skew}")
        await bench.run(10)

        what = f"exit skew {skew}"
        begin = bench.now
        bench.close_ack_delay = (3, 6)
        bench.cfg = make_cfg(MODE_SPLIT, skew, CFG_TIMEOUT)
        bench.all_verified = bench.sb_empty = bench.io_idle = 0
        bench.rd_idle = [0, 0]
        # The cores halt first, then the last epoch is closed where they stopped
        lead = await bench.wait_for(f"{what} leading halt", lambda s: halt(s, 0), 20)
        close = await bench.wait_for(f"{what} close_req_o", lambda s: s["close_req_o"], 80)
        if lead is None or close is None:
            bench.finish()
        await bench.run(skew + 10)

        # Release the drain conditions one at a time
        releases = {}
        order = ["all_verified", "sb_empty", "rd_idle", "io_idle"]
        bench.rng.shuffle(order)
        for name in order:
            await bench.run(bench.rng.randint(3, 8))
            releases[name] = bench.now
            if name == "rd_idle":
                bench.rd_idle = [1, 1]
            else:
                setattr(bench, name, 1)
        await bench.wait_for(f"{what} release",
                             lambda s: not halt(s, 0) and not halt(s, 1) and not s["mode_busy_o"],
                             100)
        await bench.run(8)
        end = bench.now
        history = bench.history

        ack = first(history, close, end, lambda s: s["close_ack"])
        if ack is None:
            bench.error(f"{what}: no close_ack_i given")
        else:
            if any(not history[t]["close_req_o"] for t in range(close, ack)):
                bench.error(f"{what}: close_req_o fell before close_ack_i")
        trail = first(history, lead, end, lambda s: halt(s, 1))
        if trail is not None and close <= trail:
            bench.error(f"{what}: close_req_o at {close} before the trailing halt at {trail}")
        if trail != lead + skew:
            bench.error(f"{what}: trailing halt at {trail}, expected {lead + skew}")
        for n, t in ((0, lead), (1, trail)):
            if t is not None and not history[t]["restore"][n]["halt_drain"]:
                bench.error(f"{what}: core {n} halt without drain")
        released = check_split_release(bench, history, lead, end, (SHADOW_PC, SPLIT_PC[1]), what)
        bench.dut._log.info(f"{what}: close {close}, ack {ack}, halts {lead} and {trail}, drain "
                            f"conditions {releases}, release {released}")
        if released is not None:
            loads = [first(history, lead, end, lambda s, n=n: s["restore"][n]["pc_load"])
                     for n in range(2)]
            gate = max(releases.values())
            if min(loads) <= gate:
                bench.error(f"{what}: pc_load at {loads} before the last drain condition at "
                            f"{gate} ({releases})")
            check_busy(bench, history, begin, released, end, what)
            if history[-1]["mode_o"] != MODE_SPLIT:
                bench.error(f"{what}: mode_o {history[-1]['mode_o']}, expected split")
        bench.finish()


async def escalation_case(bench, start_mode, cause, escalates, skew=2):
    what = f"cause {cause} in mode {start_mode}"
    bench.cfg = make_cfg(MODE_SPLIT, skew, CFG_TIMEOUT)
    bench.walk = WalkModel()
    await bench.reset()
    await bench.run(6)
    known = len(bench.errors)
    if start_mode == MODE_SPLIT:
        await start_split(bench, what)
    else:
        await start_lockstep(bench, start_mode, skew, idle_delay=2, what=what)
    await bench.run(5)
    if len(bench.errors) > known:
        return

    source = CAUSE_SOURCE[cause]
    bench.err[source] = {"valid": 1, "cause": cause, "addr": 0x1234}
    detect = bench.now
    await bench.step()
    bench.err[source] = {}
    await bench.run(40)
    history = bench.history
    window = range(detect, len(history))

    if not escalates:
        for t in window:
            s = history[t]
            if s["escalate_o"] or halt(s, 0) or halt(s, 1):
                bench.error(f"{what}: escalates or halts at {t}, expected no escalation")
                return
        return

    begin = first(history, detect, len(history), lambda s: s["escalate_o"])
    if begin is None or begin > detect + 3:
        bench.error(f"{what}: escalate_o at {begin}, expected within 3 cycles of {detect}")
        return
    for t in range(begin, len(history)):
        s = history[t]
        if not s["escalate_o"] or not s["flush_o"]:
            bench.error(f"{what}: escalate {s['escalate_o']} flush {s['flush_o']} at {t}, "
                        f"expected both held high")
            break

    # Verification runs for one more cycle, so an epoch whose last compare
    # result was registered with the error still commits. The squash comes
    # in the first frozen cycle.
    frozen = cycles_where(history, detect, len(history), lambda s: s["freeze_o"])
    if not frozen or frozen[0] != begin + 1 or frozen != list(range(begin + 1, len(history))):
        bench.error(f"{what}: freeze_o from {frozen[:1]}, expected held from {begin + 1}, one "
                    f"cycle after escalate_o")
    for t in range(begin + skew + 2, len(history)):
        s = history[t]
        for n in range(2):
            r = s["restore"][n]
            if not r["halt_req"] or r["halt_drain"]:
                bench.error(f"{what}: core {n} halt_req {r['halt_req']} drain {r['halt_drain']} "
                            f"at {t}, expected held halt without drain")
                return
    squash = cycles_where(history, detect, len(history), lambda s: s["squash_o"])
    if squash != [begin + 1]:
        bench.error(f"{what}: squash_o at {squash}, expected one pulse at {begin + 1}")
    check_quiet_restore_port(bench, history, begin, len(history), what)


@cocotb.test(timeout_time=900, timeout_unit="us")
async def escalation_causes(dut):
    """Mismatch and fatal causes in lockstep, self-test in any mode, and the exceptions."""
    bench = Bench(dut, SEED + 40)
    await bench.start_clock()
    cases = [(MODE_DETECT, cause, True) for cause in MISMATCH_CAUSES + FATAL_CAUSES]
    cases += [(MODE_ROLLBACK, cause, True) for cause in FATAL_CAUSES]
    cases += [(MODE_SPLIT, ERR_SELFTEST, True), (MODE_DETECT, ERR_SELFTEST, True),
              (MODE_SPLIT, ERR_BUS_WRITE, False), (MODE_SPLIT, ERR_FETCH_DEVICE, False),
              (MODE_DETECT, ERR_FETCH_DEVICE, False), (MODE_ROLLBACK, ERR_FETCH_DEVICE, False)]
    for mode, cause, escalates in cases:
        bench.cores = [CoreModel(bench.rng), CoreModel(bench.rng)]
        await escalation_case(bench, mode, cause, escalates)
    bench.finish()


@cocotb.test(timeout_time=300, timeout_unit="us")
async def escalation_cleared_by_reset(dut):
    """Escalation is sticky until reset, and START works in the first cycle after it."""
    bench = await open_bench(dut, SEED + 50)
    await start_lockstep(bench, MODE_DETECT, 2)
    bench.err[0] = {"valid": 1, "cause": MISMATCH_CAUSES[1]}
    await bench.step()
    bench.err[0] = {}
    await bench.run(60)
    if not bench.history[-1]["escalate_o"]:
        bench.error("escalate_o not held 60 cycles after a mismatch")
    bench.cfg = make_cfg(MODE_SPLIT, 2, CFG_TIMEOUT)
    await bench.reset()
    if bench.history[-1]["escalate_o"]:
        bench.error("escalate_o high during reset")
    await start_split(bench, "START in the first cycle after reset")
    if any(s["escalate_o"] for s in bench.history[-10:]):
        bench.error("escalate_o high after reset")
    bench.finish()


@cocotb.test(timeout_time=300, timeout_unit="us")
async def reset_mid_entry(dut):
    """A reset during the entry writes returns the restore ports to their reset values."""
    bench = await open_bench(dut, SEED + 60)
    bench.cfg = make_cfg(MODE_ROLLBACK, 3, CFG_TIMEOUT)
    await bench.pulse_start()
    writing = await bench.wait_for("entry writes",
                                   lambda s: any(lane["valid"] for lane in s["restore"][0]["wr"]))
    await bench.run(6)
    for _ in range(3):
        s = await bench.step(reset=True)
        for n in range(2):
            r = dict(s["restore"][n])
            if r.pop("halt_req") != 1 or any(v != 0 for v in
                                            (r["halt_drain"], r["pc_load"], r["pc"], r["inv_req"])) \
                    or any(lane["valid"] or lane["data"] for lane in r["wr"]):
                bench.error(f"core {n} restore port {s['restore'][n]} during reset")
        for name in RESET_LOW:
            if s[name]:
                bench.error(f"{name} high during reset")
    if writing is None:
        bench.finish()
    bench.cfg = make_cfg(MODE_SPLIT, 3, CFG_TIMEOUT)
    bench.walk.begin = None
    await start_split(bench, "START in the first cycle after a reset during entry")
    bench.finish()


async def timeout_case(bench, what, kind, idle_low, timeout):
    history = bench.history
    if kind == "halt":
        await start_split(bench, what)
        await bench.run(5)
        bench.cores[1].never_ack_halt = True
        bench.cfg = make_cfg(MODE_DETECT, 2, timeout)
        raised = await bench.wait_for(f"{what} halt", lambda s: halt(s, 1), 20)
    elif kind == "exit":
        await start_lockstep(bench, MODE_DETECT, 2, what=f"{what} entry")
        await bench.run(10)
        bench.cores[1].never_ack_halt = True
        bench.cfg = make_cfg(MODE_SPLIT, 2, timeout)
        raised = await bench.wait_for(f"{what} halt", lambda s: halt(s, 1), 80)
    else:
        bench.cores[0].never_ack_inv = True
        bench.cfg = make_cfg(MODE_DETECT, 2, timeout)
        await bench.pulse_start()
        raised = await bench.wait_for(f"{what} inv_req", lambda s: s["restore"][0]["inv_req"])
    if raised is None:
        return
    if kind == "halt":
        bench.rd_idle = [1, 0]
    else:
        bench.wr_idle = [0, 1]
    await bench.run(idle_low)
    bench.rd_idle = [1, 1]
    bench.wr_idle = [1, 1]
    escalate = await bench.wait_for(f"{what} escalation", lambda s: s["escalate_o"],
                                    timeout + idle_low + 40)
    if escalate is None:
        return
    low = raised + timeout + idle_low - 2
    high = raised + timeout + idle_low + 4
    if not low <= escalate <= high:
        bench.error(f"{what}: escalation at {escalate}, expected {low} to {high} "
                    f"(request at {raised}, timeout {timeout}, {idle_low} bus-busy cycles)")
    causes = [history[t]["err"]["cause"] for t in range(raised, len(history))
              if history[t]["err"]["valid"]]
    if ERR_ACK_TIMEOUT not in causes:
        bench.error(f"{what}: err_o causes {causes}, expected ERR_ACK_TIMEOUT")


@cocotb.test(timeout_time=300, timeout_unit="us")
async def acknowledge_timeout(dut):
    """A missing halt or invalidate acknowledge escalates after ACK_TIMEOUT counted cycles."""
    bench = await open_bench(dut, SEED + 70, ack_timeout=20)
    await timeout_case(bench, "halt acknowledge timeout", "halt", idle_low=30, timeout=20)
    bench.cores = [CoreModel(bench.rng), CoreModel(bench.rng)]
    bench.cfg = make_cfg(MODE_SPLIT, 2, 20)
    await bench.reset()
    await bench.run(8)
    await timeout_case(bench, "invalidate acknowledge timeout", "inv", idle_low=12, timeout=20)
    bench.cores = [CoreModel(bench.rng), CoreModel(bench.rng)]
    bench.cfg = make_cfg(MODE_SPLIT, 2, 20)
    await bench.reset()
    await bench.run(8)
    await timeout_case(bench, "exit halt acknowledge timeout", "exit", idle_low=10, timeout=20)
    bench.finish()


@cocotb.test(timeout_time=200, timeout_unit="us")
async def policy_runs_in_exit_halt(dut):
    """The policy keeps placing boundaries while the cores drain for the exit,
    so a drain point presented before the halt has its epoch closed."""
    bench = await open_bench(dut, SEED + 80, skew=3)
    await start_lockstep(bench, MODE_DETECT, 3, what="entry before exit")
    await bench.run(10)
    for core in bench.cores:
        core.halt_delay = (30, 40)
    bench.cfg = make_cfg(MODE_SPLIT, 3, CFG_TIMEOUT)
    lead = await bench.wait_for("exit halt", lambda s: halt(s, 0), 20)
    close = await bench.wait_for("exit close_req_o", lambda s: s["close_req_o"], 80)
    if lead is None or close is None:
        bench.finish()
    stopped = cycles_where(bench.history, lead, close, lambda s: s["policy_stop_o"])
    if stopped:
        bench.error(f"policy_stop_o high at {stopped[:6]} while the cores drain for the exit "
                    f"(halt at {lead}, close at {close})")
    await bench.wait_for("exit release", lambda s: not halt(s, 0) and not s["mode_busy_o"], 100)
    bench.finish()


@cocotb.test(timeout_time=300, timeout_unit="us")
async def held_request_pauses_timeout(dut):
    """Cycles in which the silent core's own data request is held by ready
    low do not count toward its ACK_TIMEOUT, with the bus idle. A request
    held on the other core does not stop the count."""
    timeout, held_cycles = 20, 30
    for core in (0, 1):
        bench = Bench(dut, SEED + 90 + core)
        if core == 0:
            await bench.start_clock()
        bench.cfg = make_cfg(MODE_SPLIT, 2, timeout)
        await bench.reset()
        await bench.run(8)
        what = f"exit halt with core {core}'s request held"
        await start_lockstep(bench, MODE_DETECT, 2, what=f"{what}, entry")
        await bench.run(10)
        bench.cores[1].never_ack_halt = True
        bench.cfg = make_cfg(MODE_SPLIT, 2, timeout)
        raised = await bench.wait_for(f"{what}: halt", lambda s: halt(s, 1), 80)
        if raised is None:
            bench.finish()
        bench.held[core] = 1
        await bench.run(held_cycles)
        bench.held[core] = 0
        paused = held_cycles if core == 1 else 0
        await bench.wait_for(f"{what}: escalation", lambda s: s["escalate_o"],
                             timeout + paused + 40)
        escalate = first(bench.history, raised, bench.now, lambda s: s["escalate_o"])
        if escalate is not None:
            low = raised + timeout + paused - 2
            high = raised + timeout + paused + 4
            if not low <= escalate <= high:
                bench.error(f"{what}: escalation at {escalate}, expected {low} to {high} "
                            f"(halt at {raised}, timeout {timeout}, {paused} paused cycles)")
        bench.finish()


@cocotb.test(timeout_time=300, timeout_unit="us")
async def trailing_timeout_from_own_halt(dut):
    """At a lockstep exit the trailing core's halt_req rises SKEW cycles
    after the leading one, and its acknowledge is timed from its own
    halt_req. A trailing core that never answers escalates ACK_TIMEOUT
    counted cycles after its halt_req, not after the leading core's."""
    timeout = 20
    for skew in (1, 4):
        bench = Bench(dut, SEED + 100 + skew)
        if skew == 1:
            await bench.start_clock()
        bench.cfg = make_cfg(MODE_SPLIT, skew, timeout)
        await bench.reset()
        await bench.run(8)
        what = f"trailing acknowledge timeout skew {skew}"
        await start_lockstep(bench, MODE_DETECT, skew, what=f"{what}, entry")
        await bench.run(10)
        bench.cores[1].never_ack_halt = True
        bench.cfg = make_cfg(MODE_SPLIT, skew, timeout)
        lead = await bench.wait_for(f"{what}: leading halt", lambda s: halt(s, 0), 80)
        trail = await bench.wait_for(f"{what}: trailing halt", lambda s: halt(s, 1), 20)
        await bench.wait_for(f"{what}: escalation", lambda s: s["escalate_o"], timeout + 40)
        if None in (lead, trail):
            bench.finish()
        escalate = first(bench.history, trail, bench.now, lambda s: s["escalate_o"])
        if trail - lead != skew:
            bench.error(f"{what}: halt_req rose at {lead} and {trail}, expected {skew} apart")
        if escalate is None or not trail + timeout <= escalate <= trail + timeout + 2:
            bench.error(f"{what}: escalation at {escalate}, expected {trail + timeout} to "
                        f"{trail + timeout + 2} (trailing halt_req at {trail}, leading at "
                        f"{lead}, timeout {timeout})")
        causes = [bench.history[t]["err"]["cause"] for t in range(trail, bench.now)
                  if bench.history[t]["err"]["valid"]]
        if ERR_ACK_TIMEOUT not in causes:
            bench.error(f"{what}: err_o causes {causes}, expected ERR_ACK_TIMEOUT")
        bench.finish()
