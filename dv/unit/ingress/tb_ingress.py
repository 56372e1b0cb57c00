# =============================================================================
# tb_ingress.py
# Ingress routing, skew lines, compare feeds and records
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
    CSR_LIST,
    DOP_AMO,
    DOP_FENCE,
    DOP_FENCE_I,
    DOP_LOAD,
    DOP_LR,
    DOP_SC,
    DOP_STORE,
    DREQ,
    DRSP,
    FREQ,
    FRSP,
    RETIRE,
)
from ingress_model import (  # noqa: E402
    DRSP_CORES,
    DREQ_CORES,
    FREQ_CORES,
    FRSP_CORES,
    IRQ_CORES,
    IRQ_SYNC,
    MODE_DETECT,
    MODE_ROLLBACK,
    MODE_SPLIT,
    REC_LANES,
    RETIRE_CORES,
    PADDR_MASK,
    edge_addresses,
    format_record,
    make_cfg,
    record_diff,
    route,
)

SEED = 5150
CLOCK_NS = 2
STALL_NO_SLOT = 2
MAX_REPORT = 12

OUTPUTS = [
    "core_dreq_ready_o", "core_drsp_o", "core_freq_ready_o", "core_frsp_o", "core_irq_o",
    "split_dreq_valid_o", "split_dreq_o", "fetch_valid_o", "fetch_req_o",
    "st_valid_o", "st_req_o", "st_device_o", "ld_valid_o", "ld_req_o",
    "chk_valid_o", "chk_req_o", "chk_device_o", "chk_rsp_ready_o",
    "cmp_lead_dreq_valid_o", "cmp_lead_dreq_o", "cmp_lead_dreq_device_o",
    "cmp_trail_dreq_valid_o", "cmp_trail_dreq_o",
    "cmp_lead_freq_valid_o", "cmp_lead_freq_o", "cmp_trail_freq_valid_o", "cmp_trail_freq_o",
    "lead_rec_o", "trail_rec_o", "stall_o",
]

INPUTS = [
    "cfg_i", "mode_i", "skew_i", "flush_i", "core_retire_i", "core_dreq_valid_i", "core_dreq_i",
    "core_freq_valid_i", "core_freq_i", "irq_sync_i", "bus_err_irq_i", "lead_irq_i",
    "split_dreq_ready_i", "split_drsp_i", "fetch_ready_i", "fetch_rsp_i", "st_ready_i",
    "st_hold_i", "ld_ready_i", "ld_rsp_i", "chk_ready_i", "chk_rsp_i", "core_halt_ack_i",
    "rollback_i", "slot_free_i", "slot_ready_i", "close_wait_i",
]

# -----------------------------------------------------------------------------
# Stimulus
# -----------------------------------------------------------------------------


def random_dreq(rng):
    op = rng.choice([DOP_LOAD] * 4 + [DOP_STORE] * 4 + [DOP_AMO, DOP_LR, DOP_SC, DOP_FENCE,
                                                         DOP_FENCE_I])
    if rng.random() < 0.4:
        addr = rng.choice(edge_addresses())
    else:
        addr = rng.choice([0x8000_0000, 0x00_3000_0100, 0x00_1000_0800]) + 8 * rng.randrange(64)
    req = {"op": op, "id": rng.randrange(8), "addr": addr, "size": 3,
           "pc": rng.getrandbits(64)}
    if op in (DOP_STORE, DOP_AMO, DOP_SC):
        req["data"] = rng.getrandbits(64)
    if op == DOP_AMO:
        req["amo"] = rng.randrange(9)
    if op in (DOP_AMO, DOP_LR, DOP_SC):
        req["aq"] = rng.randrange(2)
        req["rl"] = rng.randrange(2)
    if op == DOP_STORE:
        req["id"] = 0
    if op == DOP_FENCE:
        req["addr"] = 0
        req["pred"] = rng.randrange(16)
        req["succ"] = rng.randrange(16)
    if op == DOP_FENCE_I:
        req["addr"] = 0
        req["size"] = 0
    return DREQ.unpack(DREQ.pack(req))


def random_freq(rng):
    return {"id": rng.randrange(4), "addr": (0x8000_0000 + 64 * rng.randrange(256))}


def random_retire(rng):
    if rng.random() < 0.3:
        return RETIRE.unpack(0)
    rec = {"valid": 1, "last": rng.randrange(2), "pc": rng.getrandbits(64),
           "next_pc": rng.getrandbits(64), "insn": rng.getrandbits(32)}
    kind = rng.randrange(6)
    if kind == 0:
        rec["store"] = 1
        if rng.random() < 0.5:
            rec["wdata"] = rng.choice(edge_addresses())
        else:
            rec["wdata"] = rng.getrandbits(40)
    elif kind == 1:
        rec["dest"] = 1
        rec["dest_idx"] = rng.randrange(32)
        rec["wdata"] = rng.getrandbits(64)
    elif kind == 2:
        rec["dest"] = 2
        rec["dest_idx"] = rng.randrange(32)
        rec["wdata"] = rng.getrandbits(64)
    elif kind == 3:
        rec["dest"] = 3
        rec["dest_idx"] = rng.choice(CSR_LIST) if rng.random() < 0.7 else rng.choice(
            [0x001, 0x002, 0xC00, 0x7B0, 0x3A1, 0xB01])
        rec["wdata"] = rng.getrandbits(64)
    if rng.random() < 0.1:
        rec["trap"] = 1
        rec["cause"] = {"intr": rng.randrange(2), "code": rng.randrange(32)}
    return rec


def random_lanes(rng):
    lane0 = random_retire(rng)
    lane1 = random_retire(rng) if lane0["valid"] else RETIRE.unpack(0)
    return [lane0, lane1]


class CoreSource:
    """A core's request side: holds a request until it transfers."""

    def __init__(self, rng, rate, make):
        self.rng = rng
        self.rate = rate
        self.make = make
        self.pending = None
        self.stop = False

    def offer(self):
        if self.pending is None and not self.stop and self.rng.random() < self.rate:
            self.pending = self.make(self.rng)
        return self.pending

    def taken(self, accepted):
        if accepted:
            self.pending = None

# -----------------------------------------------------------------------------
# Bench
# -----------------------------------------------------------------------------


class Bench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.history = []
        self.inputs = {name: 0 for name in INPUTS}
        self.errors = []

    async def start_clocks(self):
        cocotb.start_soon(Clock(self.dut.clk_i, CLOCK_NS, unit="ns").start())
        cocotb.start_soon(Clock(self.dut.clk_check_i, CLOCK_NS, unit="ns").start())

    def error(self, text):
        self.errors.append(text)

    async def step(self, reset=False):
        await FallingEdge(self.dut.clk_i)
        self.dut.rst_ni.value = 0 if reset else 1
        for name, value in self.inputs.items():
            getattr(self.dut, name).value = value
        await ReadOnly()
        sample = dict(self.inputs)
        for name in OUTPUTS:
            sample[name] = int(getattr(self.dut, name).value)
        sample["reset"] = reset
        self.history.append(sample)
        return sample

    async def reset(self, cycles=3):
        for _ in range(cycles):
            await self.step(reset=True)
        self.history = []

    def finish(self):
        if self.errors:
            shown = "\n".join(self.errors[:MAX_REPORT])
            raise AssertionError(f"{len(self.errors)} errors, first ones:\n{shown}")

# -----------------------------------------------------------------------------
# Sample views
# -----------------------------------------------------------------------------


def core_dreq_valid(s, n):
    return (s["core_dreq_valid_i"] >> n) & 1


def core_dreq_ready(s, n):
    return (s["core_dreq_ready_o"] >> n) & 1


def core_freq_valid(s, n):
    return (s["core_freq_valid_i"] >> n) & 1


def core_freq_ready(s, n):
    return (s["core_freq_ready_o"] >> n) & 1


def accepted_dreqs(history, n):
    return [(t, DREQ_CORES.unpack(s["core_dreq_i"])[n]) for t, s in enumerate(history)
            if core_dreq_valid(s, n) and core_dreq_ready(s, n) and not s["reset"]]


def accepted_freqs(history, n):
    return [(t, FREQ_CORES.unpack(s["core_freq_i"])[n]) for t, s in enumerate(history)
            if core_freq_valid(s, n) and core_freq_ready(s, n) and not s["reset"]]


def port_transfers(history, valid, ready, payload, layout, index=None, extra=None):
    out = []
    for t, s in enumerate(history):
        v = s[valid] if index is None else (s[valid] >> index) & 1
        r = 1 if ready is None else (s[ready] if index is None else (s[ready] >> index) & 1)
        if v and r:
            word = s[payload]
            item = layout.unpack(word) if index is None else layout.unpack(word)[index]
            if extra is not None:
                item = (item, s[extra])
            out.append((t, item))
    return out


def compare_streams(bench, name, expected, observed):
    if len(expected) != len(observed):
        bench.error(f"{name}: {len(expected)} expected, {len(observed)} seen")
    for k, ((_, exp), (t_obs, obs)) in enumerate(zip(expected, observed)):
        if exp != obs:
            bench.error(f"{name} #{k} at cycle {t_obs}: expected {exp}, seen {obs}")
            break


def check_latency(bench, name, history, source, sink, max_latency=2, start=0):
    """sink(t) equals source(t - L) for one L in 0..max_latency on every cycle."""
    for latency in range(max_latency + 1):
        if all(sink(history[t]) == source(history[t - latency])
               for t in range(start + latency, len(history))):
            return latency
    bench.error(f"{name}: output does not follow its source at any latency up to {max_latency}")
    return None

# -----------------------------------------------------------------------------
# Checks
# -----------------------------------------------------------------------------


def valid_only(beat):
    return beat if beat["valid"] else {"valid": 0}


def check_skew_lines(bench, history, skew, start=0):
    views = {
        "dreq_ready": lambda s, n: core_dreq_ready(s, n),
        "freq_ready": lambda s, n: core_freq_ready(s, n),
        "drsp": lambda s, n: valid_only(DRSP_CORES.unpack(s["core_drsp_o"])[n]),
        "frsp": lambda s, n: valid_only(FRSP_CORES.unpack(s["core_frsp_o"])[n]),
        "irq": lambda s, n: IRQ_CORES.unpack(s["core_irq_o"])[n],
    }
    for name, view in views.items():
        for t in range(start + skew, len(history)):
            lead = view(history[t - skew], 0)
            trail = view(history[t], 1)
            if lead != trail:
                bench.error(f"skew {skew} {name}: core 1 at cycle {t} has {trail}, core 0 "
                            f"at cycle {t - skew} had {lead}")
                break


def check_lockstep_routing(bench, history):
    lead = accepted_dreqs(history, 0)
    expected = {"st": [], "ld": [], "chk": []}
    for t, req in lead:
        port, device = route(req)
        expected[port].append((t, (req, device) if port != "ld" else req))
    compare_streams(bench, "st", expected["st"],
                    port_transfers(history, "st_valid_o", "st_ready_i", "st_req_o", DREQ,
                                   extra="st_device_o"))
    compare_streams(bench, "ld", expected["ld"],
                    port_transfers(history, "ld_valid_o", "ld_ready_i", "ld_req_o", DREQ))
    compare_streams(bench, "chk", expected["chk"],
                    port_transfers(history, "chk_valid_o", "chk_ready_i", "chk_req_o", DREQ,
                                   extra="chk_device_o"))
    compare_streams(bench, "fetch set 0", accepted_freqs(history, 0),
                    port_transfers(history, "fetch_valid_o", "fetch_ready_i", "fetch_req_o",
                                   FREQ_CORES, index=0))
    for t, s in enumerate(history):
        if (s["fetch_valid_o"] >> 1) & 1 or s["split_dreq_valid_o"]:
            bench.error(f"cycle {t}: set 1 or split data port valid in lockstep")
            break


def check_lockstep_responses(bench, history):
    expected = []
    for t, s in enumerate(history):
        ld = DRSP.unpack(s["ld_rsp_i"])
        chk = DRSP.unpack(s["chk_rsp_i"])
        if ld["valid"] and chk["valid"] and s["chk_rsp_ready_o"]:
            bench.error(f"cycle {t}: chk_rsp_ready_o high while ld_rsp_i is valid")
        if ld["valid"]:
            expected.append((t, ld))
        elif chk["valid"] and s["chk_rsp_ready_o"]:
            expected.append((t, chk))
    observed = [(t, DRSP_CORES.unpack(s["core_drsp_o"])[0]) for t, s in enumerate(history)
                if DRSP_CORES.unpack(s["core_drsp_o"])[0]["valid"]]
    compare_streams(bench, "core 0 data responses", expected, observed)

    expected = [(t, FRSP_CORES.unpack(s["fetch_rsp_i"])[0]) for t, s in enumerate(history)
                if FRSP_CORES.unpack(s["fetch_rsp_i"])[0]["valid"]]
    observed = [(t, FRSP_CORES.unpack(s["core_frsp_o"])[0]) for t, s in enumerate(history)
                if FRSP_CORES.unpack(s["core_frsp_o"])[0]["valid"]]
    compare_streams(bench, "core 0 fetch responses", expected, observed)

    check_latency(bench, "core 0 irq", history, lambda s: s["lead_irq_i"],
                  lambda s: IRQ_CORES.unpack(s["core_irq_o"])[0])


def check_compare_feeds(bench, history):
    for t, s in enumerate(history):
        for kind, layout in (("dreq", DREQ), ("freq", FREQ)):
            lead_valid = s[f"cmp_lead_{kind}_valid_o"]
            trail_valid = s[f"cmp_trail_{kind}_valid_o"]
            if lead_valid != trail_valid or (
                    lead_valid and layout.unpack(s[f"cmp_lead_{kind}_o"])
                    != layout.unpack(s[f"cmp_trail_{kind}_o"])):
                bench.error(f"cycle {t}: compare {kind} streams differ for identical cores")
                return

    lead = [(t, (req, route(req)[1])) for t, req in accepted_dreqs(history, 0)]
    compare_streams(bench, "cmp_lead_dreq", lead,
                    port_transfers(history, "cmp_lead_dreq_valid_o", None, "cmp_lead_dreq_o",
                                   DREQ, extra="cmp_lead_dreq_device_o"))
    compare_streams(bench, "cmp_lead_freq", accepted_freqs(history, 0),
                    port_transfers(history, "cmp_lead_freq_valid_o", None, "cmp_lead_freq_o",
                                   FREQ))

    for kind, accepted in (("dreq", accepted_dreqs), ("freq", accepted_freqs)):
        trail_in = [t for t, _ in accepted(history, 1)]
        trail_out = [t for t, s in enumerate(history) if s[f"cmp_trail_{kind}_valid_o"]]
        if len(trail_in) != len(trail_out):
            bench.error(f"cmp_trail_{kind}: {len(trail_in)} core 1 transfers, "
                        f"{len(trail_out)} compare entries")
        offsets = {b - a for a, b in zip(trail_in, trail_out)}
        if len(offsets) > 1:
            bench.error(f"cmp_trail_{kind}: delay from core 1 transfer varies: {sorted(offsets)}")


def check_records(bench, history):
    for t in range(2, len(history)):
        for core, port in ((0, "lead_rec_o"), (1, "trail_rec_o")):
            lanes_in = RETIRE_CORES.unpack(history[t - 2]["core_retire_i"])[core]
            lanes_out = REC_LANES.unpack(history[t][port])
            for lane in range(2):
                expected = format_record(lanes_in[lane])
                diff = record_diff(expected, lanes_out[lane])
                if diff:
                    bench.error(f"{port} lane {lane} cycle {t}: fields {diff} differ, "
                                f"expected {[(f, expected[f]) for f in diff]}, seen "
                                f"{[(f, lanes_out[lane][f]) for f in diff]}")

# -----------------------------------------------------------------------------
# Lockstep traffic
# -----------------------------------------------------------------------------


async def lockstep_run(bench, skew, mode, cycles, flush_rate=0.0, response_rate=0.3,
                       drain=24, hold_rate=0.0):
    rng = bench.rng
    data0 = CoreSource(rng, 0.5, random_dreq)
    fetch0 = CoreSource(rng, 0.3, random_freq)
    lead_log = []
    chk_pending = None
    lead_irq = 0
    flush_left = 0

    for cycle in range(cycles + drain):
        stopping = cycle >= cycles
        data0.stop = fetch0.stop = stopping
        req = data0.offer()
        freq = fetch0.offer()
        lead_log.append((req, freq))
        trail = lead_log[-1 - skew] if len(lead_log) > skew else (None, None)

        inputs = bench.inputs
        inputs["cfg_i"] = make_cfg(mode, skew)
        inputs["mode_i"] = mode
        inputs["skew_i"] = skew
        inputs["core_dreq_valid_i"] = int(req is not None) | (int(trail[0] is not None) << 1)
        inputs["core_dreq_i"] = DREQ_CORES.pack([req or 0, trail[0] or 0])
        inputs["core_freq_valid_i"] = int(freq is not None) | (int(trail[1] is not None) << 1)
        inputs["core_freq_i"] = FREQ_CORES.pack([freq or 0, trail[1] or 0])
        inputs["core_retire_i"] = RETIRE_CORES.pack([random_lanes(rng), random_lanes(rng)])

        inputs["st_ready_i"] = int(rng.random() < 0.7)
        if hold_rate and rng.random() < hold_rate:
            inputs["st_hold_i"] = int(not inputs["st_hold_i"] and not stopping)
        inputs["ld_ready_i"] = int(rng.random() < 0.7)
        inputs["chk_ready_i"] = int(rng.random() < 0.7)
        inputs["fetch_ready_i"] = rng.randrange(4)
        inputs["split_dreq_ready_i"] = rng.randrange(4)

        busy = not stopping
        ld = {"valid": int(busy and rng.random() < response_rate), "id": rng.randrange(8),
              "data": rng.getrandbits(64), "err": int(rng.random() < 0.1)}
        inputs["ld_rsp_i"] = DRSP.pack(ld if ld["valid"] else {})
        if chk_pending is None and busy and rng.random() < response_rate:
            chk_pending = {"valid": 1, "id": rng.randrange(8), "data": rng.getrandbits(64),
                           "err": int(rng.random() < 0.1)}
        inputs["chk_rsp_i"] = DRSP.pack(chk_pending or {})
        beat = {"valid": int(busy and rng.random() < response_rate), "id": rng.randrange(4),
                "data": rng.getrandbits(64), "last": rng.randrange(2), "err": 0}
        noise = {"valid": int(rng.random() < 0.5), "id": rng.randrange(4),
                 "data": rng.getrandbits(64), "last": 0, "err": 0}
        inputs["fetch_rsp_i"] = FRSP_CORES.pack([beat if beat["valid"] else {}, noise])
        inputs["split_drsp_i"] = DRSP_CORES.pack([
            {"valid": int(rng.random() < 0.5), "id": 1, "data": rng.getrandbits(64)},
            {"valid": int(rng.random() < 0.5), "id": 2, "data": rng.getrandbits(64)}])

        if rng.random() < 0.1:
            lead_irq = rng.randrange(16)
        inputs["lead_irq_i"] = lead_irq if busy else 0
        inputs["irq_sync_i"] = IRQ_SYNC.pack([rng.randrange(8), rng.randrange(8)])
        inputs["bus_err_irq_i"] = rng.randrange(2)

        if flush_left == 0 and busy and rng.random() < flush_rate:
            flush_left = rng.randrange(1, 4)
        inputs["flush_i"] = int(flush_left > 0)
        flush_left = max(0, flush_left - 1)

        s = await bench.step()
        data0.taken(core_dreq_ready(s, 0) and req is not None)
        fetch0.taken(core_freq_ready(s, 0) and freq is not None)
        if chk_pending is not None and s["chk_rsp_ready_o"]:
            chk_pending = None


async def open_bench(dut, seed, mode, skew=1):
    bench = Bench(dut, seed)
    await bench.start_clocks()
    bench.inputs["cfg_i"] = make_cfg(mode, skew)
    bench.inputs["mode_i"] = mode
    bench.inputs["skew_i"] = skew
    await bench.reset()
    return bench

# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------


@cocotb.test(timeout_time=400, timeout_unit="us")
async def lockstep_routing_and_skew(dut):
    """Every skew: routing, exactly-once forwarding, skew lines, compare feeds, records."""
    bench = Bench(dut, SEED)
    await bench.start_clocks()
    for skew in (1, 2, 3, 4):
        mode = MODE_DETECT if skew % 2 else MODE_ROLLBACK
        bench.inputs = {name: 0 for name in INPUTS}
        bench.inputs.update(cfg_i=make_cfg(mode, skew), mode_i=mode, skew_i=skew)
        await bench.reset()
        await lockstep_run(bench, skew, mode, cycles=700)
        history = bench.history
        check_skew_lines(bench, history, skew)
        check_lockstep_routing(bench, history)
        check_lockstep_responses(bench, history)
        check_compare_feeds(bench, history)
        check_records(bench, history)
        counts = {port: sum(1 for s in history if s[f"{port}_valid_o"] and s[f"{port}_ready_i"])
                  for port in ("st", "ld", "chk")}
        counts["drsp0"] = sum(1 for s in history if DRSP_CORES.unpack(s["core_drsp_o"])[0]["valid"])
        dut._log.info(f"skew {skew}: transfers {counts}")
        for port, count in counts.items():
            if count < 10:
                bench.error(f"skew {skew}: only {count} transfers on {port}")
    bench.finish()


def check_stall_causes(bench, history):
    """One cause per cycle in which core 0 holds a request that is not
    taken, given on stall_o in the next cycle, and the threshold cause only
    while the hold is set. The first cycle after reset has the ports closed
    and counts nothing, and stall_o is low in it."""
    for t in range(min(2, len(history))):
        if history[t]["stall_o"]:
            bench.error(f"cycle {t}: stall_o {history[t]['stall_o']:07b} after reset")
            return 0
    held = 0
    for t in range(2, len(history)):
        cause, s = history[t]["stall_o"], history[t - 1]
        stalled = core_dreq_valid(s, 0) and not core_dreq_ready(s, 0)
        if bin(cause).count("1") != int(bool(stalled)):
            bench.error(f"cycle {t}: stall_o {cause:07b} with core 0 stalled {stalled} "
                        f"in cycle {t - 1}")
            return 0
        if (cause >> STALL_NO_SLOT) & 1:
            held += 1
            if not s["st_hold_i"]:
                bench.error(f"cycle {t}: threshold stall counted without the hold")
                return 0
    return held


@cocotb.test(timeout_time=200, timeout_unit="us")
async def threshold_hold(dut):
    """The policy's store hold keeps stores off the store port, the ready
    toward core 0 falls once the queue fills, core 1 sees that ready SKEW
    cycles later, and the stall is counted as cause 2."""
    bench = Bench(dut, SEED + 6)
    await bench.start_clocks()
    for skew, mode in ((1, MODE_DETECT), (4, MODE_ROLLBACK)):
        bench.inputs = {name: 0 for name in INPUTS}
        bench.inputs.update(cfg_i=make_cfg(mode, skew), mode_i=mode, skew_i=skew)
        await bench.reset()
        await lockstep_run(bench, skew, mode, cycles=800, hold_rate=0.15)
        history = bench.history
        check_skew_lines(bench, history, skew)
        check_lockstep_routing(bench, history)
        check_compare_feeds(bench, history)
        for t, s in enumerate(history):
            if s["st_hold_i"] and s["st_valid_o"]:
                bench.error(f"cycle {t}: st_valid_o high while the hold is set")
                break
        held = check_stall_causes(bench, history)
        dut._log.info(f"skew {skew}: {held} cycles counted as threshold stalls")
        if held < 10:
            bench.error(f"skew {skew}: only {held} threshold stall cycles")
    bench.finish()


@cocotb.test(timeout_time=100, timeout_unit="us")
async def trailing_requests_stay_local(dut):
    """Core 1's requests reach no bus port in lockstep."""
    bench = await open_bench(dut, SEED + 1, MODE_DETECT, skew=2)
    rng = bench.rng
    for _ in range(200):
        bench.inputs.update(
            core_dreq_valid_i=2 * int(rng.random() < 0.7),
            core_dreq_i=DREQ_CORES.pack([0, random_dreq(rng)]),
            core_freq_valid_i=2 * int(rng.random() < 0.7),
            core_freq_i=FREQ_CORES.pack([0, random_freq(rng)]),
            st_ready_i=1, ld_ready_i=1, chk_ready_i=1, fetch_ready_i=3, split_dreq_ready_i=3)
        s = await bench.step()
        for port in ("st_valid_o", "ld_valid_o", "chk_valid_o", "fetch_valid_o",
                     "split_dreq_valid_o", "cmp_lead_dreq_valid_o", "cmp_lead_freq_valid_o"):
            if s[port]:
                bench.error(f"cycle {len(bench.history) - 1}: {port} high with only core 1 "
                            "requesting")
    bench.finish()


@cocotb.test(timeout_time=200, timeout_unit="us")
async def split_routing(dut):
    """Split mode: each core on its own set, responses back, interrupt lines."""
    bench = await open_bench(dut, SEED + 2, MODE_SPLIT)
    rng = bench.rng
    data = [CoreSource(rng, 0.6, random_dreq) for _ in range(2)]
    fetch = [CoreSource(rng, 0.4, random_freq) for _ in range(2)]
    for cycle in range(1000):
        stopping = cycle >= 970
        reqs = []
        freqs = []
        for n in range(2):
            data[n].stop = fetch[n].stop = stopping
            reqs.append(data[n].offer())
            freqs.append(fetch[n].offer())
        bench.inputs.update(
            core_dreq_valid_i=sum(int(r is not None) << n for n, r in enumerate(reqs)),
            core_dreq_i=DREQ_CORES.pack([r or 0 for r in reqs]),
            core_freq_valid_i=sum(int(f is not None) << n for n, f in enumerate(freqs)),
            core_freq_i=FREQ_CORES.pack([f or 0 for f in freqs]),
            split_dreq_ready_i=rng.randrange(4),
            fetch_ready_i=rng.randrange(4),
            st_ready_i=1, ld_ready_i=1, chk_ready_i=1,
            split_drsp_i=DRSP_CORES.pack([
                {"valid": 1, "id": rng.randrange(8), "data": rng.getrandbits(64),
                 "err": rng.randrange(2)} if rng.random() < 0.4 and not stopping else {}
                for _ in range(2)]),
            fetch_rsp_i=FRSP_CORES.pack([
                {"valid": 1, "id": rng.randrange(4), "data": rng.getrandbits(64),
                 "last": rng.randrange(2), "err": rng.randrange(2)}
                if rng.random() < 0.4 and not stopping else {} for _ in range(2)]),
            ld_rsp_i=DRSP.pack({"valid": int(rng.random() < 0.3), "id": 5, "data": 7}),
            chk_rsp_i=DRSP.pack({"valid": int(rng.random() < 0.3), "id": 6, "data": 9}),
            irq_sync_i=IRQ_SYNC.pack([rng.randrange(8), rng.randrange(8)]),
            bus_err_irq_i=int(rng.random() < 0.3),
            lead_irq_i=rng.randrange(16))
        s = await bench.step()
        for n in range(2):
            data[n].taken(reqs[n] is not None and core_dreq_ready(s, n))
            fetch[n].taken(freqs[n] is not None and core_freq_ready(s, n))

    history = bench.history
    for n in range(2):
        compare_streams(bench, f"split data {n}", accepted_dreqs(history, n),
                        port_transfers(history, "split_dreq_valid_o", "split_dreq_ready_i",
                                       "split_dreq_o", DREQ_CORES, index=n))
        compare_streams(bench, f"split fetch {n}", accepted_freqs(history, n),
                        port_transfers(history, "fetch_valid_o", "fetch_ready_i",
                                       "fetch_req_o", FREQ_CORES, index=n))
        compare_streams(
            bench, f"split data responses {n}",
            [(t, DRSP_CORES.unpack(s["split_drsp_i"])[n]) for t, s in enumerate(history)
             if DRSP_CORES.unpack(s["split_drsp_i"])[n]["valid"]],
            [(t, DRSP_CORES.unpack(s["core_drsp_o"])[n]) for t, s in enumerate(history)
             if DRSP_CORES.unpack(s["core_drsp_o"])[n]["valid"]])
        compare_streams(
            bench, f"split fetch responses {n}",
            [(t, FRSP_CORES.unpack(s["fetch_rsp_i"])[n]) for t, s in enumerate(history)
             if FRSP_CORES.unpack(s["fetch_rsp_i"])[n]["valid"]],
            [(t, FRSP_CORES.unpack(s["core_frsp_o"])[n]) for t, s in enumerate(history)
             if FRSP_CORES.unpack(s["core_frsp_o"])[n]["valid"]])
        check_latency(bench, f"split irq {n}", history,
                      lambda s, n=n: (s["bus_err_irq_i"] << 3) | IRQ_SYNC.unpack(s["irq_sync_i"])[n],
                      lambda s, n=n: IRQ_CORES.unpack(s["core_irq_o"])[n])
    for t, s in enumerate(history):
        if s["st_valid_o"] or s["ld_valid_o"] or s["chk_valid_o"]:
            bench.error(f"cycle {t}: lockstep port valid in split mode")
            break
    bench.finish()


@cocotb.test(timeout_time=200, timeout_unit="us")
async def flush_empties_skew_lines(dut):
    """No response reaches the leading core while flush_i is high, and the
    trailing core keeps seeing exactly the leading core's inputs SKEW cycles
    later, so it stops getting responses SKEW cycles after the leading core."""
    skew = 3
    bench = await open_bench(dut, SEED + 3, MODE_ROLLBACK, skew=skew)
    await lockstep_run(bench, skew, MODE_ROLLBACK, cycles=600, flush_rate=0.05,
                       response_rate=0.6)
    history = bench.history
    flushes = 0
    for t, s in enumerate(history):
        drsp = DRSP_CORES.unpack(s["core_drsp_o"])
        frsp = FRSP_CORES.unpack(s["core_frsp_o"])
        if s["flush_i"]:
            flushes += 1
            if drsp[0]["valid"] or frsp[0]["valid"]:
                bench.error(f"cycle {t}: core 0 gets a response while flush_i is high")
        if t >= skew and history[t - skew]["flush_i"]:
            if drsp[1]["valid"] or frsp[1]["valid"]:
                bench.error(f"cycle {t}: core 1 gets a response {skew} cycles after a flush "
                            "cycle of the leading core")
    if flushes == 0:
        bench.error("no flush was applied")
    bench.finish()


@cocotb.test(timeout_time=100, timeout_unit="us")
async def reset_holds_ports_and_first_cycle(dut):
    """Nothing transfers in reset, and a request presented in the first cycle after it is taken in the second."""
    bench = Bench(dut, SEED + 4)
    await bench.start_clocks()
    load = DREQ.unpack(DREQ.pack({"op": DOP_LOAD, "id": 3, "addr": 0x8000_0040, "size": 3,
                                  "pc": 0x8000_0000}))
    fetch = {"id": 1, "addr": 0x8000_0100}

    for mode in (MODE_SPLIT, MODE_DETECT):
        bench.inputs = {name: 0 for name in INPUTS}
        bench.inputs.update(
            cfg_i=make_cfg(mode, 2), mode_i=mode, skew_i=2,
            core_dreq_valid_i=1 if mode else 3, core_dreq_i=DREQ_CORES.pack([load, load]),
            core_freq_valid_i=1 if mode else 3, core_freq_i=FREQ_CORES.pack([fetch, fetch]),
            split_dreq_ready_i=3, fetch_ready_i=3, st_ready_i=1, ld_ready_i=1, chk_ready_i=1,
            core_retire_i=RETIRE_CORES.pack([random_lanes(bench.rng), random_lanes(bench.rng)]))
        for _ in range(4):
            s = await bench.step(reset=True)
            for port in ("core_dreq_ready_o", "core_freq_ready_o", "split_dreq_valid_o",
                         "fetch_valid_o", "st_valid_o", "ld_valid_o", "chk_valid_o",
                         "cmp_lead_dreq_valid_o", "cmp_trail_dreq_valid_o",
                         "cmp_lead_freq_valid_o", "cmp_trail_freq_valid_o", "core_irq_o"):
                if s[port]:
                    bench.error(f"mode {mode}: {port} is {s[port]:#x} during reset")
            for n in range(2):
                if (DRSP_CORES.unpack(s["core_drsp_o"])[n]["valid"]
                        or FRSP_CORES.unpack(s["core_frsp_o"])[n]["valid"]):
                    bench.error(f"mode {mode}: core {n} response valid during reset")
        bench.history = []

        # Readies stay low in the first cycle after reset, and a request
        # presented then is held and taken in the second cycle.
        cores = (0, 1) if mode == MODE_SPLIT else (0,)
        s = await bench.step()
        for n in cores:
            if core_dreq_ready(s, n) or core_freq_ready(s, n):
                bench.error(f"mode {mode}: core {n} ready in the first cycle after reset")
        s = await bench.step()
        for n in cores:
            if not core_dreq_ready(s, n) or not core_freq_ready(s, n):
                bench.error(f"mode {mode}: core {n} request not taken in the second cycle after "
                            f"reset (dreq ready {core_dreq_ready(s, n)}, freq ready "
                            f"{core_freq_ready(s, n)})")
        bench.inputs.update(core_dreq_valid_i=0, core_freq_valid_i=0)
        for _ in range(8):
            await bench.step()
        history = bench.history
        if mode == MODE_SPLIT:
            for n in range(2):
                got = port_transfers(history, "split_dreq_valid_o", "split_dreq_ready_i",
                                     "split_dreq_o", DREQ_CORES, index=n)
                compare_streams(bench, f"first-cycle split data {n}", accepted_dreqs(history, n),
                                got)
        else:
            compare_streams(bench, "first-cycle lockstep load", accepted_dreqs(history, 0),
                            port_transfers(history, "ld_valid_o", "ld_ready_i", "ld_req_o", DREQ))
    bench.finish()


@cocotb.test(timeout_time=100, timeout_unit="us")
async def reset_mid_traffic(dut):
    """A reset under lockstep traffic empties the skew lines."""
    skew = 4
    bench = await open_bench(dut, SEED + 5, MODE_DETECT, skew=skew)
    await lockstep_run(bench, skew, MODE_DETECT, cycles=60, response_rate=0.8, drain=0)

    bench.inputs.update(core_dreq_valid_i=0, core_freq_valid_i=0, ld_rsp_i=0, chk_rsp_i=0,
                        fetch_rsp_i=0, lead_irq_i=0, core_retire_i=0)
    for _ in range(2):
        s = await bench.step(reset=True)
        for n in range(2):
            if (DRSP_CORES.unpack(s["core_drsp_o"])[n]["valid"]
                    or FRSP_CORES.unpack(s["core_frsp_o"])[n]["valid"]
                    or IRQ_CORES.unpack(s["core_irq_o"])[n]):
                bench.error(f"core {n} gets a response or interrupt during reset")
    bench.history = []
    for t in range(10):
        s = await bench.step()
        for n in range(2):
            if (DRSP_CORES.unpack(s["core_drsp_o"])[n]["valid"]
                    or FRSP_CORES.unpack(s["core_frsp_o"])[n]["valid"]):
                bench.error(f"cycle {t} after reset: core {n} gets a response from before it")
        if REC_LANES.unpack(s["lead_rec_o"])[0]["valid"] or \
                REC_LANES.unpack(s["trail_rec_o"])[0]["valid"]:
            bench.error(f"cycle {t} after reset: a record from before the reset is valid")

    load = {"op": DOP_LOAD, "id": 1, "addr": 0x8000_0008, "size": 3, "pc": 0x100}
    bench.inputs.update(core_dreq_valid_i=0, ld_ready_i=1)
    await bench.step(reset=True)
    bench.history = []
    bench.inputs.update(core_dreq_valid_i=1, core_dreq_i=DREQ_CORES.pack([load, 0]))
    s = await bench.step()
    if core_dreq_ready(s, 0):
        bench.error("lockstep load taken in the first cycle after a mid-traffic reset")
    s = await bench.step()
    if not core_dreq_ready(s, 0):
        bench.error("lockstep load not taken in the second cycle after a mid-traffic reset")
    bench.inputs.update(core_dreq_valid_i=0)
    for _ in range(6):
        await bench.step()
    compare_streams(bench, "load after reset", accepted_dreqs(bench.history, 0),
                    port_transfers(bench.history, "ld_valid_o", "ld_ready_i", "ld_req_o", DREQ))
    bench.finish()


def response_valids(s, n):
    return (DRSP_CORES.unpack(s["core_drsp_o"])[n]["valid"],
            FRSP_CORES.unpack(s["core_frsp_o"])[n]["valid"])


@cocotb.test(timeout_time=100, timeout_unit="us")
async def responses_stop_at_acknowledge(dut):
    """No response reaches a core in a cycle in which it acknowledges a halt,
    in split mode and in lockstep, and the trailing line is cleared when the
    trailing core's acknowledge rises."""
    skew = 3
    bench = await open_bench(dut, SEED + 6, MODE_SPLIT, skew=skew)

    # Split mode: each core's responses follow its own acknowledge
    acks = {0: range(20, 30), 1: range(25, 40)}
    for t in range(60):
        bench.inputs.update(
            core_halt_ack_i=sum(int(t in acks[n]) << n for n in range(2)),
            split_drsp_i=DRSP_CORES.pack([{"valid": 1, "id": 1, "data": t}] * 2),
            fetch_rsp_i=FRSP_CORES.pack([{"valid": 1, "id": 2, "data": t}] * 2))
        s = await bench.step()
        for n in range(2):
            expected = int(t not in acks[n])
            if response_valids(s, n) != (expected, expected):
                bench.error(f"split cycle {t}: core {n} response valids {response_valids(s, n)} "
                            f"with halt_ack_i {int(t in acks[n])}")

    # Lockstep: the trailing core acknowledges SKEW cycles after the leading
    # core, and once more on its own, briefly, to show the line clear
    bench.inputs.update(cfg_i=make_cfg(MODE_DETECT, skew), mode_i=MODE_DETECT, split_drsp_i=0,
                        core_halt_ack_i=0, fetch_rsp_i=0)
    await bench.reset()
    lead_ack = range(20, 30)
    trail_ack = set(range(20 + skew, 30 + skew)) | {50}
    rises = [t for t in sorted(trail_ack) if t - 1 not in trail_ack]
    cleared = {t for r in rises for t in range(r + 1, r + skew + 1)}
    lead_seen = {}
    for t in range(70):
        bench.inputs.update(
            core_halt_ack_i=int(t in lead_ack) | (int(t in trail_ack) << 1),
            ld_rsp_i=DRSP.pack({"valid": 1, "id": 3, "data": t}),
            fetch_rsp_i=FRSP_CORES.pack([{"valid": 1, "id": 1, "data": t}, {}]))
        s = await bench.step()
        lead = response_valids(s, 0)
        lead_seen[t] = lead
        expected = (int(t not in lead_ack),) * 2
        if lead != expected:
            bench.error(f"lockstep cycle {t}: core 0 response valids {lead}, expected {expected}")
        if t >= skew + 1:
            trail = response_valids(s, 1)
            blocked = t in trail_ack or t in cleared
            expected = (0, 0) if blocked else lead_seen[t - skew]
            if trail != expected:
                bench.error(f"lockstep cycle {t}: core 1 response valids {trail}, expected "
                            f"{expected} (halt_ack_i {int(t in trail_ack)}, cleared "
                            f"{int(t in cleared)})")
    bench.finish()


# Every range in use, one disabled, one of a single byte, one at each end of
# the address space
BOUND_RANGES = [
    (1, 0x00_0000_0000, 0x00_0000_0007),
    (1, 0x00_1000_0000, 0x00_1000_0FFF),
    (1, 0x00_2000_0010, 0x00_2000_0010),
    (0, 0x00_3000_0000, 0x00_3000_FFFF),
    (1, 0x00_4000_0001, 0x00_4FFF_FFFE),
    (1, 0x7F_FFFF_FFF0, 0x80_0000_000F),
    (1, 0x90_0000_0000, 0x90_0000_0000),
    (1, 0xFF_FFFF_FFF8, 0xFF_FFFF_FFFF),
]


@cocotb.test(timeout_time=200, timeout_unit="us")
async def device_bounds_every_range(dut):
    """Byte addresses at, inside and just outside the bounds of all eight
    ranges: loads, stores and AMOs are routed and flagged as device accesses
    exactly when an enabled range holds them, on the bus ports and on the
    compare feed."""
    addresses = []
    for _, base, limit in BOUND_RANGES:
        addresses += [(base - 1) & PADDR_MASK, base, (base + limit) // 2, limit,
                      (limit + 1) & PADDR_MASK]
    bench = await open_bench(dut, SEED + 7, MODE_DETECT)
    for skew in (1, 4):
        bench.inputs.update(cfg_i=make_cfg(MODE_DETECT, skew, BOUND_RANGES), skew_i=skew,
                            st_ready_i=1, ld_ready_i=1, chk_ready_i=1)
        await bench.reset()
        requests = []
        for addr in addresses:
            for op in (DOP_LOAD, DOP_STORE, DOP_AMO):
                req = {"op": op, "id": 0 if op == DOP_STORE else 2, "addr": addr, "size": 0,
                       "pc": 0x8000_0000 + 4 * len(requests)}
                if op != DOP_LOAD:
                    req["data"] = len(requests)
                requests.append(DREQ.unpack(DREQ.pack(req)))
        pending = list(requests)
        for _ in range(len(requests) * 3 + 20):
            req = pending[0] if pending else None
            bench.inputs.update(core_dreq_valid_i=int(req is not None),
                                core_dreq_i=DREQ_CORES.pack([req or 0, 0]))
            s = await bench.step()
            if req is not None and core_dreq_ready(s, 0):
                pending.pop(0)
        history = bench.history
        routed = {"st": [], "ld": [], "chk": []}
        for req in requests:
            port, device = route(req, BOUND_RANGES)
            routed[port].append((0, (req, device) if port != "ld" else req))
        observed = {
            "st": port_transfers(history, "st_valid_o", "st_ready_i", "st_req_o", DREQ,
                                 extra="st_device_o"),
            "ld": port_transfers(history, "ld_valid_o", "ld_ready_i", "ld_req_o", DREQ),
            "chk": port_transfers(history, "chk_valid_o", "chk_ready_i", "chk_req_o", DREQ,
                                  extra="chk_device_o"),
        }
        for port in routed:
            compare_streams(bench, f"skew {skew} {port}", routed[port], observed[port])
        compare_streams(bench, f"skew {skew} compare feed",
                        [(0, (req, route(req, BOUND_RANGES)[1])) for req in requests],
                        port_transfers(history, "cmp_lead_dreq_valid_o", None, "cmp_lead_dreq_o",
                                       DREQ, extra="cmp_lead_dreq_device_o"))
    bench.finish()
