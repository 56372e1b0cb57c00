# =============================================================================
# tb_rollback_seq.py
# Sequencer start, entry, exit, escalation and timeout tests
# =============================================================================

import sys
from pathlib import Path

import cocotb

sys.path.insert(0, str(Path(__file__).resolve().parents[2]))
sys.path.insert(0, str(Path(__file__).resolve().parent))
from seq_bench import (  # noqa: E402
    CFG_TIMEOUT,
    RESET_LOW,
    SEED,
    Bench,
    check_busy,
    check_quiet_restore_port,
    check_split_release,
    cycles_where,
    entry_tail,
    first,
    halt,
    open_bench,
    start_lockstep,
    start_split,
)
from seq_model import (  # noqa: E402
    CAUSE_SOURCE,
    ERR_ACK_TIMEOUT,
    ERR_BUS_WRITE,
    ERR_FETCH_DEVICE,
    ERR_SELFTEST,
    FATAL_CAUSES,
    MISMATCH_CAUSES,
    MODE_DETECT,
    MODE_ROLLBACK,
    MODE_SPLIT,
    SHADOW_PC,
    SPLIT_PC,
    CoreModel,
    WalkModel,
    make_cfg,
)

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
    bench.walk.plan = {}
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


async def lowered_case(bench, what, kind, waited, lowered):
    if kind == "halt":
        await start_split(bench, what)
        await bench.run(5)
        bench.cores[1].never_ack_halt = True
        bench.cfg = make_cfg(MODE_DETECT, 2, CFG_TIMEOUT)
        raised = await bench.wait_for(f"{what} halt", lambda s: halt(s, 1), 20)
    else:
        bench.cores[0].never_ack_inv = True
        bench.cfg = make_cfg(MODE_DETECT, 2, CFG_TIMEOUT)
        await bench.pulse_start()
        raised = await bench.wait_for(f"{what} inv_req", lambda s: s["restore"][0]["inv_req"])
    if raised is None:
        return
    await bench.run(waited)
    early = first(bench.history, raised, bench.now, lambda s: s["escalate_o"])
    if early is not None:
        bench.error(f"{what}: escalation at {early}, before ACK_TIMEOUT was lowered")
        return

    # Lower the limit well below the count reached
    written = bench.now
    bench.cfg = make_cfg(MODE_DETECT, 2, lowered)
    escalate = await bench.wait_for(f"{what} escalation", lambda s: s["escalate_o"], 40)
    if escalate is None:
        return
    bench.dut._log.info(f"{what}: escalation {escalate - written} cycles after the write")
    if escalate > written + 1:
        bench.error(f"{what}: escalation at {escalate}, expected by {written + 1} (ACK_TIMEOUT "
                    f"lowered to {lowered} at {written}, {waited} cycles into the wait)")
    causes = [bench.history[t]["err"]["cause"] for t in range(raised, bench.now)
              if bench.history[t]["err"]["valid"]]
    if ERR_ACK_TIMEOUT not in causes:
        bench.error(f"{what}: err_o causes {causes}, expected ERR_ACK_TIMEOUT")


@cocotb.test(timeout_time=300, timeout_unit="us")
async def lowered_acknowledge_timeout(dut):
    """ACK_TIMEOUT lowered below the count of a halt or invalidate wait in
    progress expires that wait at once."""
    bench = await open_bench(dut, SEED + 75)
    await lowered_case(bench, "halt wait with ACK_TIMEOUT lowered", "halt", waited=60,
                       lowered=20)
    bench.cores = [CoreModel(bench.rng), CoreModel(bench.rng)]
    bench.cfg = make_cfg(MODE_SPLIT, 2, CFG_TIMEOUT)
    await bench.reset()
    await bench.run(8)
    await lowered_case(bench, "invalidate wait with ACK_TIMEOUT lowered", "inv", waited=40,
                       lowered=10)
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
