# =============================================================================
# tb_ingress_rollback.py
# Ingress behaviour during a rollback and the stall causes
# =============================================================================

import sys
from pathlib import Path

import cocotb

sys.path.insert(0, str(Path(__file__).resolve().parents[2]))
sys.path.insert(0, str(Path(__file__).resolve().parent))
from tb.kun_types import DOP_AMO, DOP_LOAD, DOP_STORE, DREQ, FREQ  # noqa: E402
from ingress_model import (  # noqa: E402
    DREQ_CORES,
    DRSP,
    DRSP_CORES,
    FREQ_CORES,
    FRSP_CORES,
    IRQ_CORES,
    IRQ_SYNC,
    MODE_DETECT,
    MODE_ROLLBACK,
    RETIRE_CORES,
    make_cfg,
    route,
)
from tb_ingress import (  # noqa: E402
    INPUTS,
    SEED,
    Bench,
    CoreSource,
    accepted_dreqs,
    accepted_freqs,
    compare_streams,
    core_dreq_ready,
    core_dreq_valid,
    core_freq_ready,
    core_freq_valid,
    open_bench,
    port_transfers,
    random_dreq,
    random_freq,
    random_lanes,
    valid_only,
)

STALL_SB_FULL = 0
STALL_DRAIN = 1
STALL_NO_SLOT = 2
STALL_BANK_WAKE = 3
STALL_ROLLBACK = 4
STALL_BUS = 6
DRAIN_CYCLES = 30

# -----------------------------------------------------------------------------
# Traffic with a rollback window
# -----------------------------------------------------------------------------


async def rollback_run(bench, skew, mode, cycles, window, flush_at, ack_at):
    """Random lockstep traffic with rollback_i high over window, a
    one-cycle flush at flush_at, as the sequencer gives them, and the
    halt acknowledges from ack_at to the end of the window, SKEW cycles
    later for the trailing core."""
    rng = bench.rng
    data0 = CoreSource(rng, 0.6, random_dreq)
    fetch0 = CoreSource(rng, 0.4, random_freq)
    lead_log = []
    chk_pending = None
    for cycle in range(cycles + DRAIN_CYCLES):
        data0.stop = fetch0.stop = cycle >= cycles
        req = data0.offer()
        freq = fetch0.offer()
        lead_log.append((req, freq))
        trail = lead_log[-1 - skew] if len(lead_log) > skew else (None, None)

        inputs = bench.inputs
        inputs.update(cfg_i=make_cfg(mode, skew), mode_i=mode, skew_i=skew)
        inputs["core_dreq_valid_i"] = int(req is not None) | (int(trail[0] is not None) << 1)
        inputs["core_dreq_i"] = DREQ_CORES.pack([req or 0, trail[0] or 0])
        inputs["core_freq_valid_i"] = int(freq is not None) | (int(trail[1] is not None) << 1)
        inputs["core_freq_i"] = FREQ_CORES.pack([freq or 0, trail[1] or 0])
        inputs["core_retire_i"] = RETIRE_CORES.pack([random_lanes(rng), random_lanes(rng)])
        ready = 0.5 if cycle < cycles else 1.0
        inputs["st_ready_i"] = int(rng.random() < ready)
        inputs["ld_ready_i"] = int(rng.random() < ready)
        inputs["chk_ready_i"] = int(rng.random() < ready)
        inputs["fetch_ready_i"] = rng.randrange(4)
        ld = {"valid": int(rng.random() < 0.4), "id": rng.randrange(8),
              "data": rng.getrandbits(64)}
        inputs["ld_rsp_i"] = DRSP.pack(ld if ld["valid"] else {})
        if chk_pending is None and rng.random() < 0.3:
            chk_pending = {"valid": 1, "id": rng.randrange(8), "data": rng.getrandbits(64)}
        inputs["chk_rsp_i"] = DRSP.pack(chk_pending or {})
        beat = {"valid": int(rng.random() < 0.5), "id": rng.randrange(4),
                "data": rng.getrandbits(64), "last": rng.randrange(2)}
        inputs["fetch_rsp_i"] = FRSP_CORES.pack([beat if beat["valid"] else {}, {}])
        inputs["lead_irq_i"] = rng.randrange(16)
        inputs["irq_sync_i"] = IRQ_SYNC.pack([rng.randrange(8), rng.randrange(8)])
        inputs["rollback_i"] = int(cycle in window)
        lead_ack = ack_at <= cycle < window.stop
        trail_ack = ack_at + skew <= cycle < window.stop + skew
        inputs["core_halt_ack_i"] = int(lead_ack) | (int(trail_ack) << 1)
        inputs["flush_i"] = int(cycle == flush_at)

        s = await bench.step()
        data0.taken(core_dreq_ready(s, 0) and req is not None)
        fetch0.taken(core_freq_ready(s, 0) and freq is not None)
        if chk_pending is not None and s["chk_rsp_ready_o"]:
            chk_pending = None


def response_valid(s, n):
    return (DRSP_CORES.unpack(s["core_drsp_o"])[n]["valid"] or
            FRSP_CORES.unpack(s["core_frsp_o"])[n]["valid"])


def check_window(bench, history, window, ack_at, what):
    """Nothing enters, leaves or answers during the window, the leading
    core's requests are discarded once it acknowledges, and every stall
    cycle in it is a rollback stall, given on stall_o a cycle later."""
    for t in window:
        s = history[t]
        moving = {name: s[name] for name in ("st_valid_o", "ld_valid_o", "chk_valid_o",
                                             "cmp_lead_dreq_valid_o", "cmp_trail_dreq_valid_o",
                                             "cmp_lead_freq_valid_o", "cmp_trail_freq_valid_o")
                  if s[name]}
        if s["fetch_valid_o"] & 1:
            moving["fetch_valid_o"] = 1
        acked = int(t >= ack_at)
        if core_dreq_ready(s, 0) != acked or core_freq_ready(s, 0) != acked:
            moving[f"core 0 ready other than the acknowledge {acked}"] = 1
        for n in range(2):
            if response_valid(s, n):
                moving[f"core {n} response"] = 1
        if moving:
            bench.error(f"{what}: {sorted(moving)} at cycle {t} during the rollback")
            return
        stalled = core_dreq_valid(s, 0) and not core_dreq_ready(s, 0)
        cause = history[t + 1]["stall_o"]
        if cause != (int(stalled) << STALL_ROLLBACK):
            bench.error(f"{what}: stall_o {cause:07b} at {t + 1}, core 0 held {stalled} at {t}")
            return


def check_after_window(bench, history, window, flush_at, ack_at, skew, what):
    """A request taken before the window and still queued at the flush is
    dropped. Every other request is routed once, in order, and the
    trailing core sees the leading core's stream except during the window."""
    begin, end = window.start, window.stop
    routed = {"st": [], "ld": [], "chk": []}
    for port in routed:
        routed[port] = port_transfers(history, f"{port}_valid_o", f"{port}_ready_i",
                                      f"{port}_req_o", DREQ)
    taken = accepted_dreqs(history, 0)
    for port in routed:
        before = [req for t, req in taken if t < begin and route(req)[0] == port]
        after = [req for t, req in taken if t >= end and route(req)[0] == port]
        sent_before = [req for t, req in routed[port] if t < begin]
        sent_after = [(t, req) for t, req in routed[port] if t >= end]
        if sent_before != before[:len(sent_before)]:
            bench.error(f"{what}: {port} requests before the rollback out of order")
        compare_streams(bench, f"{what} {port} after the rollback",
                        [(0, req) for req in after], sent_after)
        if not sent_after:
            bench.error(f"{what}: no {port} request routed after the rollback")
    fetches = [(t, f) for t, f in accepted_freqs(history, 0) if t >= end]
    issued = [(t, f) for t, f in port_transfers(history, "fetch_valid_o", "fetch_ready_i",
                                                "fetch_req_o", FREQ_CORES, index=0) if t >= end]
    compare_streams(bench, f"{what} fetches after the rollback", fetches, issued)

    # Trailing core inputs follow the leading core's, with the responses cut,
    # outside the halts
    views = {
        "dreq_ready": lambda s, n: core_dreq_ready(s, n),
        "freq_ready": lambda s, n: core_freq_ready(s, n),
        "drsp": lambda s, n: valid_only(DRSP_CORES.unpack(s["core_drsp_o"])[n]),
        "irq": lambda s, n: IRQ_CORES.unpack(s["core_irq_o"])[n],
    }
    halted = range(ack_at + skew, end + 2 * skew + 1)
    for name, view in views.items():
        for t in range(skew + 1, len(history)):
            if t in halted:
                continue
            lead = view(history[t - skew], 0)
            if name == "drsp" and (t in window or t - skew == flush_at):
                lead = {"valid": 0}
            trail = view(history[t], 1)
            if lead != trail:
                bench.error(f"{what} {name}: core 1 at cycle {t} has {trail}, core 0 at "
                            f"cycle {t - skew} had {lead}")
                break

# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------


@cocotb.test(timeout_time=400, timeout_unit="us")
async def rollback_stops_traffic(dut):
    """From the first rollback cycle no leading request is routed and none
    is taken before the leading core acknowledges, no fetch reaches set 0,
    neither core gets a response, the compare feeds pause, and queued
    requests are dropped by the flush."""
    bench = Bench(dut, SEED + 100)
    await bench.start_clocks()
    for skew in (1, 2, 4):
        mode = MODE_ROLLBACK
        bench.inputs = {name: 0 for name in INPUTS}
        bench.inputs.update(cfg_i=make_cfg(mode, skew), mode_i=mode, skew_i=skew)
        await bench.reset()
        begin = 120 + 7 * skew
        window = range(begin, begin + 40 + 5 * skew)
        flush_at = window.stop - 6
        ack_at = begin + 3 + skew
        await rollback_run(bench, skew, mode, 400, window, flush_at, ack_at)
        what = f"skew {skew}"
        check_window(bench, bench.history, window, ack_at, what)
        check_after_window(bench, bench.history, window, flush_at, ack_at, skew, what)
        discarded = sum(1 for t in window if core_dreq_valid(bench.history[t], 0)
                        and core_dreq_ready(bench.history[t], 0))
        dut._log.info(f"{what}: {discarded} requests discarded after the acknowledge")
    bench.finish()


async def stall_case(bench, what, head, expect, **inputs):
    """One held cycle with the given inputs, whose cause is on stall_o in
    the next cycle."""
    bench.inputs.update(inputs)
    s = await bench.step()
    after = await bench.step()
    held = core_dreq_valid(s, 0) and not core_dreq_ready(s, 0)
    if not held:
        bench.error(f"{what}: core 0 not held with a {head} at the queue head")
    elif after["stall_o"] != 1 << expect:
        bench.error(f"{what}: stall_o {after['stall_o']:07b}, expected cause {expect}")


@cocotb.test(timeout_time=100, timeout_unit="us")
async def stall_causes_by_slot(dut):
    """A held store or a drain point waiting on its close is charged to the
    slot (2) or the bank wake (3), and a rollback to cause 4."""
    for mode in (MODE_DETECT, MODE_ROLLBACK):
        bench = await open_bench(dut, SEED + 110 + mode, mode, skew=1)
        store = DREQ.pack({"op": DOP_STORE, "addr": 0x8000_0000, "size": 3, "data": 7})
        amo = DREQ.pack({"op": DOP_AMO, "addr": 0x8000_0040, "size": 3, "data": 1})

        # Held stores fill the queue
        bench.inputs.update(core_dreq_valid_i=1, core_dreq_i=DREQ_CORES.pack([store, 0]),
                            st_ready_i=1, st_hold_i=1, slot_free_i=1, slot_ready_i=1)
        for _ in range(4):
            await bench.step()
        cases = [
            ("hold, slot ready", STALL_NO_SLOT, {}),
            ("hold, no free slot", STALL_NO_SLOT, {"slot_free_i": 0, "slot_ready_i": 0}),
            ("hold, bank waking", STALL_BANK_WAKE, {"slot_free_i": 1, "slot_ready_i": 0}),
            ("hold in a rollback", STALL_ROLLBACK, {"rollback_i": 1}),
            ("full buffer", STALL_SB_FULL, {"rollback_i": 0, "st_hold_i": 0, "st_ready_i": 0}),
        ]
        for what, expect, inputs in cases:
            await stall_case(bench, f"mode {mode} {what}", "store", expect, **inputs)

        # Drain points fill the queue behind a busy io unit
        bench.inputs.update(flush_i=1)
        await bench.step()
        bench.inputs.update(flush_i=0, core_dreq_i=DREQ_CORES.pack([amo, 0]), chk_ready_i=0,
                            st_hold_i=0, st_ready_i=1, slot_free_i=1, slot_ready_i=1,
                            close_wait_i=0)
        for _ in range(4):
            await bench.step()
        cases = [
            ("drain point, io busy", STALL_DRAIN, {}),
            ("drain point, close waits on a slot", STALL_NO_SLOT,
             {"close_wait_i": 1, "slot_free_i": 0, "slot_ready_i": 0}),
            ("drain point, close waits on a bank", STALL_BANK_WAKE,
             {"slot_free_i": 1, "slot_ready_i": 0}),
            ("drain point, close with a slot ready", STALL_DRAIN, {"slot_ready_i": 1}),
            ("drain point in a rollback", STALL_ROLLBACK, {"rollback_i": 1}),
        ]
        for what, expect, inputs in cases:
            await stall_case(bench, f"mode {mode} {what}", "drain point", expect, **inputs)
        bench.finish()


# -----------------------------------------------------------------------------
# Requests held through the halt
# -----------------------------------------------------------------------------


def lead_request_at(cycle, begin, end):
    """The leading core's fetch and data request in a cycle. Before the
    rollback it hands over a new pair every other cycle. It keeps one pair
    valid from detection to its resume, frozen by the halt, and hands over
    a fresh pair in each of the six cycles from the resume."""
    if cycle < begin:
        if cycle % 2:
            return None, None
        tag = cycle
    elif cycle < end:
        tag = 0x7F
    elif cycle < end + 6:
        tag = 0x100 + cycle
    else:
        return None, None
    freq = {"id": tag & 3, "addr": 0x8000_0000 + 64 * (tag & 0x1FF)}
    dreq = DREQ.unpack(DREQ.pack({"op": DOP_LOAD, "id": tag & 7, "size": 3,
                                  "addr": 0x8000_4000 + 8 * (tag & 0x1FF), "pc": tag}))
    return freq, dreq


def check_held_through_halt(bench, history, skew, end, what):
    """No request the leading core presented during its halt reaches the
    compare feeds after the resume. Each feed carries exactly the requests
    handed over from the resume on, SKEW cycles later, and the leading and
    trailing feeds agree cycle by cycle from the resume."""
    feeds = (("freq", FREQ, accepted_freqs), ("dreq", DREQ, accepted_dreqs))
    for kind, layout, accepted in feeds:
        handed = [(t + skew, req) for t, req in accepted(history, 0) if t >= end]
        seen = [(t, req) for t, req in port_transfers(history, f"cmp_lead_{kind}_valid_o",
                                                      None, f"cmp_lead_{kind}_o", layout)
                if t >= end]
        if handed != seen:
            bench.error(f"{what} cmp_lead_{kind}: handed over after the resume at "
                        f"{[t for t, _ in handed]}, compared at {[t for t, _ in seen]}")
        for t in range(end, len(history)):
            s = history[t]
            lead = s[f"cmp_lead_{kind}_valid_o"]
            trail = s[f"cmp_trail_{kind}_valid_o"]
            if lead != trail or (lead and layout.unpack(s[f"cmp_lead_{kind}_o"])
                                 != layout.unpack(s[f"cmp_trail_{kind}_o"])):
                bench.error(f"{what} cycle {t}: compare {kind} feeds differ after the resume "
                            f"(leading valid {lead}, trailing valid {trail})")
                break


@cocotb.test(timeout_time=100, timeout_unit="us")
async def request_held_through_halt(dut):
    """A leading core that keeps a fetch and a data request valid from
    detection through its halt acknowledge until the resume has them taken
    and discarded, and none of them reaches the comparator after
    rollback_i falls. The flush comes well before the resume, as the
    sequencer gives it with the squash."""
    bench = Bench(dut, SEED + 120)
    await bench.start_clocks()
    for skew in (1, 4):
        mode = MODE_ROLLBACK
        bench.inputs = {name: 0 for name in INPUTS}
        bench.inputs.update(cfg_i=make_cfg(mode, skew), mode_i=mode, skew_i=skew,
                            fetch_ready_i=1, ld_ready_i=1, st_ready_i=1, chk_ready_i=1)
        await bench.reset()
        begin = 20
        ack_at = begin + 2
        end = begin + 30
        flush_at = end - 8
        lead_log = []
        for cycle in range(end + 6 + 2 * skew + 8):
            lead_log.append(lead_request_at(cycle, begin, end))
            freq, dreq = lead_log[cycle]
            trail_freq, trail_dreq = lead_log[cycle - skew] if cycle >= skew else (None, None)
            inputs = bench.inputs
            inputs["core_freq_valid_i"] = (int(freq is not None) |
                                           (int(trail_freq is not None) << 1))
            inputs["core_freq_i"] = FREQ_CORES.pack([freq or 0, trail_freq or 0])
            inputs["core_dreq_valid_i"] = (int(dreq is not None) |
                                           (int(trail_dreq is not None) << 1))
            inputs["core_dreq_i"] = DREQ_CORES.pack([dreq or 0, trail_dreq or 0])
            inputs["rollback_i"] = int(begin <= cycle < end)
            lead_ack = ack_at <= cycle < end
            trail_ack = ack_at + skew <= cycle < end + skew
            inputs["core_halt_ack_i"] = int(lead_ack) | (int(trail_ack) << 1)
            inputs["flush_i"] = int(cycle == flush_at)
            await bench.step()

        what = f"skew {skew}"
        history = bench.history
        held = sum(1 for t in range(ack_at, end) if core_freq_valid(history[t], 0)
                   and core_freq_ready(history[t], 0))
        if held != end - ack_at:
            bench.error(f"{what}: {held} held fetches taken during the halt, expected "
                        f"{end - ack_at}")
        check_held_through_halt(bench, history, skew, end, what)
        dut._log.info(f"{what}: {held} held fetches discarded during the halt")
    bench.finish()
