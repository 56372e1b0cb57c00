# =============================================================================
# seq_bench.py
# Sequencer bench, history views and sequence checks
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
    ERR,
    ERR_IN,
    LOCK_PC,
    MODE_SPLIT,
    REST_WR_LANES,
    RESTORE_CORES,
    SHADOW_PC,
    SPLIT_PC,
    TARGET,
    VERIFIED,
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
           "resumed_o", "rollback_o", "rollback_start_o", "wake_all_o", "count_load_o",
           "epoch_entry_o", "close_req_o", "escalate_o", "err_o", "read_stop_o"]
RESET_LOW = ["restore_start_o", "shadow_init_o", "squash_o", "resumed_o", "count_load_o",
             "epoch_entry_o", "close_req_o", "escalate_o", "freeze_o", "flush_o", "quiesce_o",
             "rollback_o", "rollback_start_o", "wake_all_o", "read_stop_o"]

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
        self.target = {"valid": 1, "logged": 1}
        self.verified = {}
        self.mode_switch = 0
        self.replay_pending = 0
        self.retire_rate = 0.5
        self.retire_until_ack = True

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
        # The leading core retires until it acknowledges a halt, or with
        # retire_until_ack clear only until its halt_req
        running = not acks[0][0]
        if not self.retire_until_ack and self.history:
            running = not self.history[-1]["restore"][0]["halt_req"]
        retire = int(running and self.rng.random() < self.retire_rate)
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
        dut.lead_retire_i.value = retire
        dut.sb_empty_i.value = self.sb_empty
        dut.all_verified_i.value = self.all_verified
        dut.io_idle_i.value = self.io_idle
        dut.target_i.value = TARGET.pack(self.target)
        dut.verified_i.value = VERIFIED.pack(self.verified)
        dut.mode_switch_i.value = self.mode_switch
        dut.replay_pending_i.value = self.replay_pending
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
                 cfg_mode=self.cfg, close_ack=int(self.close_ack_at == t),
                 rest_wr=REST_WR_LANES.unpack(rest_wr), rest_done=done,
                 rd_idle=list(self.rd_idle), io_idle=self.io_idle,
                 verified=dict(self.verified), mode_switch=self.mode_switch,
                 replay_pending=self.replay_pending, lead_retire=retire)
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

