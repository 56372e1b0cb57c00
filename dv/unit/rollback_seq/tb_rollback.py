# =============================================================================
# tb_rollback.py
# Sequencer rollback, retry, mode-switch and rollback error tests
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
    cycles_where,
    first,
    halt,
    start_lockstep,
    start_split,
)
from seq_model import (  # noqa: E402
    CAUSE_SOURCE,
    ERR_ACK_TIMEOUT,
    ERR_BUS_WRITE,
    ERR_CRC,
    ERR_REQ_DATA,
    ERR_REQ_FETCH,
    ERR_RETRY_LIMIT,
    ERR_SB_ECC,
    ERR_SHADOW_ECC,
    ERR_UNDO_ECC,
    MISMATCH_CAUSES,
    MODE_DETECT,
    MODE_ROLLBACK,
    MODE_SPLIT,
    NUM_SHADOW,
    CoreModel,
    WalkModel,
    make_cfg,
    shadow_dest,
)

# Section 10: detection to the first fetch at the restored PC, bus waits
# excluded. The testbench core fetches in the cycle after its resume.
RECOVERY_LIMIT = 200
FETCH_AFTER_RESUME = 1
# Section 10, step 2: the earliest restore start after detection and after
# the leading core's last retirement record
RESTORE_AFTER_DETECT = 12
RESTORE_AFTER_RETIRE = 8
TARGET_PC = 0x0000_0000_8000_2468
TARGET_EPOCH = {"wrap": 1, "slot": 5}
MAX_MISMATCH_GAP = 5

# -----------------------------------------------------------------------------
# Steps
# -----------------------------------------------------------------------------


async def lockstep_bench(dut, seed, skew=2, mode=MODE_ROLLBACK, clock=True, **walk):
    bench = Bench(dut, seed)
    if clock:
        await bench.start_clock()
    bench.cfg = make_cfg(MODE_SPLIT, skew, CFG_TIMEOUT)
    await bench.reset()
    await bench.run(8)
    await start_lockstep(bench, mode, skew, idle_delay=4, what=f"mode {mode} start")
    await bench.run(6)
    bench.walk = WalkModel(bench.rng, **walk)
    bench.walk.load([bench.rng.getrandbits(64) for _ in range(NUM_SHADOW)])
    bench.target = {"valid": 1, "logged": 1, "epoch": TARGET_EPOCH, "count": 0x1234,
                    "start_pc": TARGET_PC, "store_seq": 0x55}
    return bench


async def mismatch(bench, cause=ERR_CRC):
    """Drives one mismatch for a cycle and returns its detection cycle."""
    source = CAUSE_SOURCE[cause]
    bench.err[source] = {"valid": 1, "cause": cause, "addr": 0x40}
    detect = bench.now
    await bench.step()
    bench.err[source] = {}
    return detect


async def error_pulse(bench, cause):
    return await mismatch(bench, cause)


async def hold_quiesce(bench, read_cycles, io_cycles):
    """Holds set 0 reads and the io unit busy after detection."""
    bench.rd_idle = [0, 1]
    bench.io_idle = 0
    for cycle in range(max(read_cycles, io_cycles)):
        if cycle == read_cycles:
            bench.rd_idle = [1, 1]
        if cycle == io_cycles:
            bench.io_idle = 1
        await bench.step()
    bench.rd_idle = [1, 1]
    bench.io_idle = 1


async def wait_resume(bench, detect, limit=400):
    """Runs until both cores run again after a rollback."""
    return await bench.wait_for("resume after the rollback",
                                lambda s: bench.now - 1 > detect + 2 and not halt(s, 0)
                                and not halt(s, 1), limit)

# -----------------------------------------------------------------------------
# Rollback checks
# -----------------------------------------------------------------------------


def one_pulse(bench, history, begin, end, name, what):
    pulses = cycles_where(history, begin, end, lambda s: s[name])
    if len(pulses) != 1:
        bench.error(f"{what}: {name} at {pulses[:8]}, expected one pulse")
        return None
    return pulses[0]


def held(bench, history, begin, end, name, what, value=1):
    for t in range(begin, min(end, len(history))):
        if bool(history[t][name]) != bool(value):
            bench.error(f"{what}: {name} {history[t][name]} at {t}, expected {value} from "
                        f"{begin} to {end - 1}")
            return False
    return True


def check_rollback(bench, detect, end, skew, what, bus_waits=0):
    """The sequence of section 10 from detection at cycle detect. Returns the
    leading core's resume cycle."""
    history = bench.history
    values = bench.walk.shadow

    # 1. Halt within 2 cycles without drain, the trailing core SKEW later
    lead = first(history, detect, end, lambda s: halt(s, 0))
    if lead is None or lead > detect + 2:
        bench.error(f"{what}: leading halt_req at {lead}, expected by {detect + 2}")
        return None
    trail = first(history, detect, end, lambda s: halt(s, 1))
    if trail != lead + skew:
        bench.error(f"{what}: trailing halt_req at {trail}, expected {lead + skew}")
    resume = first(history, lead, end, lambda s: not halt(s, 0))
    if resume is None:
        bench.error(f"{what}: leading core never resumed")
        return None
    for n, begin in ((0, lead), (1, trail)):
        for t in range(begin, min(resume + (skew if n else 0), end)):
            r = history[t]["restore"][n]
            if not r["halt_req"] or r["halt_drain"]:
                bench.error(f"{what}: core {n} halt_req {r['halt_req']} drain {r['halt_drain']} "
                            f"at {t}, expected a halt without drain until the resume")
                break

    # Rollback level, policy stop, freeze and the counted start
    start = one_pulse(bench, history, detect, end, "rollback_start_o", what)
    if start is not None and start != lead:
        bench.error(f"{what}: rollback_start_o at {start}, leading halt at {lead}")
    held(bench, history, lead, resume, "rollback_o", what)
    held(bench, history, lead, resume, "policy_stop_o", what)
    held(bench, history, detect + 2, resume, "freeze_o", what)
    # Set 0 reads stop in the detection cycle itself, so that none taken
    # before the halt reaches AR after it
    held(bench, history, detect, resume, "read_stop_o", what)
    for name in ("rollback_o", "policy_stop_o", "freeze_o", "read_stop_o"):
        if history[resume][name]:
            bench.error(f"{what}: {name} still high in the resume cycle {resume}")

    # 2. Quiesce: acknowledges, set 0 reads and the io unit before the squash
    squash = one_pulse(bench, history, detect, end, "squash_o", what)
    flush = one_pulse(bench, history, detect, end, "flush_o", what)
    restore = one_pulse(bench, history, detect, end, "restore_start_o", what)
    count = one_pulse(bench, history, detect, end, "count_load_o", what)
    if None in (squash, flush, restore, count):
        return None
    if flush != squash:
        bench.error(f"{what}: flush_o at {flush}, squash_o at {squash}")
    if not history[squash]["freeze_o"]:
        bench.error(f"{what}: squash_o at {squash} without freeze_o")
    quiet = [t for t in range(detect, squash)
             if all(history[t]["halt_ack"]) and history[t]["rd_idle"][0] and
             history[t]["io_idle"]]
    if not quiet or quiet[-1] != squash - 1 or \
            any(not (history[t]["rd_idle"][0] and history[t]["io_idle"])
                for t in range(quiet[0], squash)):
        bench.error(f"{what}: squash at {squash} before the quiesce ended")
    held(bench, history, lead, squash, "quiesce_o", what)
    if history[squash]["quiesce_o"]:
        bench.error(f"{what}: quiesce_o still high with the squash at {squash}")
    held(bench, history, lead, restore, "wake_all_o", what)
    retired = [t for t in range(detect, restore) if history[t]["lead_retire"]]
    earliest = max([detect + RESTORE_AFTER_DETECT] +
                   [t + RESTORE_AFTER_RETIRE for t in retired[-1:]])
    if restore < earliest:
        bench.error(f"{what}: restore_start_o at {restore}, earliest {earliest} (last "
                    f"retirement {retired[-1:]})")
    if restore < squash or count < squash:
        bench.error(f"{what}: restore_start_o at {restore}, count_load_o at {count}, both "
                    f"expected with or after the squash at {squash}")
    if count >= resume or restore >= resume:
        bench.error(f"{what}: restore_start_o {restore}, count_load_o {count}, resume {resume}")

    # 3. Every entry to both cores, in the cycle the walk gives it
    written = {}
    for t in range(detect, end):
        s = history[t]
        expected = [None, None]
        for lane, wr in enumerate(s["rest_wr"]):
            if wr["valid"]:
                expected[lane] = (*shadow_dest(wr["idx"]), wr["data"])
        for n in range(2):
            for lane, wr in enumerate(s["restore"][n]["wr"]):
                got = (wr["dest"], wr["idx"], wr["data"]) if wr["valid"] else None
                if got != expected[lane]:
                    bench.error(f"{what}: core {n} lane {lane} write {got} at {t}, expected "
                                f"{expected[lane]}")
                    return None
                if got and n == 0:
                    if got[:2] in written:
                        bench.error(f"{what}: {got[:2]} written twice")
                    written[got[:2]] = (t, got[2])
                    if not (halt(s, 0) and halt(s, 1) and all(s["halt_ack"])):
                        bench.error(f"{what}: write at {t} while a core is not halted")
    expected = {shadow_dest(idx): values[idx] for idx in range(NUM_SHADOW)}
    if {key: value for key, (_, value) in written.items()} != expected:
        missing = sorted(set(expected) - set(written))
        bench.error(f"{what}: restore writes differ, missing {missing[:6]}")
        return None
    writes = sorted(t for t, _ in written.values())

    # 4. Invalidate during the writes, PC load after them
    marks = {}
    for field in ("inv_req", "pc_load"):
        per_core = [cycles_where(history, detect, end, lambda s, n=n, f=field: s["restore"][n][f])
                    for n in range(2)]
        if len(per_core[0]) != 1 or per_core[0] != per_core[1]:
            bench.error(f"{what}: {field} at {per_core}, expected one shared cycle")
            return None
        marks[field] = per_core[0][0]
    if not writes[0] <= marks["inv_req"] <= writes[-1]:
        bench.error(f"{what}: inv_req at {marks['inv_req']}, writes {writes[0]} to {writes[-1]}")
    if marks["pc_load"] <= writes[-1]:
        bench.error(f"{what}: pc_load at {marks['pc_load']}, last write at {writes[-1]}")
    for n in range(2):
        pc = history[marks["pc_load"]]["restore"][n]["pc"]
        if pc != TARGET_PC:
            bench.error(f"{what}: core {n} pc_load {pc:#x}, expected {TARGET_PC:#x}")

    # 5. Resume after the last write, the PC load and both invalidate acks
    acks = [first(history, marks["inv_req"] + 1, end, lambda s, n=n: s["inv_ack"][n])
            for n in range(2)]
    if None in acks:
        bench.error(f"{what}: inv_ack {acks}")
        return None
    gate = max([writes[-1], marks["pc_load"]] + acks)
    if resume <= gate:
        bench.error(f"{what}: resume at {resume}, not after {gate} (last write {writes[-1]}, "
                    f"pc_load {marks['pc_load']}, inv_ack {acks})")
    trail_resume = first(history, resume, end, lambda s: not halt(s, 1))
    if trail_resume != resume + skew:
        bench.error(f"{what}: trailing resume at {trail_resume}, expected {resume + skew}")
    resumed = one_pulse(bench, history, detect, end, "resumed_o", what)
    if resumed is not None and resumed != resume:
        bench.error(f"{what}: resumed_o at {resumed}, leading resume at {resume}")

    # A rollback is not a mode change and does not escalate
    for t in range(detect, end):
        s = history[t]
        if s["escalate_o"] or s["mode_o"] != MODE_ROLLBACK or s["mode_busy_o"] or \
                s["err"]["valid"]:
            bench.error(f"{what}: escalate {s['escalate_o']} mode {s['mode_o']} busy "
                        f"{s['mode_busy_o']} err {s['err']['valid']} at {t}")
            break

    recovery = resume + FETCH_AFTER_RESUME - detect - bus_waits
    bench.dut._log.info(f"{what}: detect {detect}, halts {lead}/{trail}, squash {squash}, "
                        f"restore {restore}, writes {writes[0]}..{writes[-1]}, inv "
                        f"{marks['inv_req']}, pc {marks['pc_load']}, resume {resume}, "
                        f"recovery {recovery} cycles without {bus_waits} bus-wait cycles")
    if recovery > RECOVERY_LIMIT:
        bench.error(f"{what}: recovery {recovery} cycles, limit {RECOVERY_LIMIT}")
    return resume


async def full_rollback(bench, skew, what, cause=ERR_CRC, read_cycles=0, io_cycles=0):
    detect = await mismatch(bench, cause)
    if read_cycles or io_cycles:
        await hold_quiesce(bench, read_cycles, io_cycles)
    resume = await wait_resume(bench, detect)
    await bench.run(skew + 6)
    if resume is None:
        return None
    waits = max(0, max(read_cycles, io_cycles) - 8)
    return check_rollback(bench, detect, bench.now, skew, what, waits)

# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------


@cocotb.test(timeout_time=900, timeout_unit="us")
async def rollback_sequence(dut):
    """A mismatch in mode 2: halt, quiesce, restore to both cores, resume,
    for every skew, with slow reads, a busy io unit, a waking bank and
    entry pairs that share a RAM."""
    for number, skew in enumerate((1, 2, 3, 4)):
        bench = await lockstep_bench(dut, SEED + 200 + skew, skew, clock=(number == 0),
                                     wake=bench_wake(skew), single=0.3)
        reads, io = (0, 0) if skew == 1 else (10 * skew, 5 * skew)
        for round_number, cause in enumerate(MISMATCH_CAUSES[:2]):
            what = f"rollback skew {skew} cause {cause}"
            resume = await full_rollback(bench, skew, what, cause, reads, io)
            if resume is None:
                break
            if round_number == 0:
                bench.verified = {"valid": 1, "epoch": TARGET_EPOCH}
                await bench.step()
                bench.verified = {}
                await bench.run(4)
        bench.finish()


def bench_wake(skew):
    return 0 if skew % 2 else 7


def budget(skew):
    """Section 10 recovery budget for the testbench core model."""
    quiesce = max(8 + skew, 10)
    return 1 + quiesce + 1 + 2 + 3 + NUM_SHADOW + 3


@cocotb.test(timeout_time=600, timeout_unit="us")
async def recovery_budget(dut):
    """The longest restore (every entry pair in one RAM) with both cores
    acknowledging in 8 cycles and no bus wait stays within the budget."""
    for number, skew in enumerate((1, 2, 3, 4)):
        bench = await lockstep_bench(dut, SEED + 250 + skew, skew, clock=(number == 0),
                                     single=1.0)
        bench.retire_until_ack = False
        for core in bench.cores:
            core.halt_delay = (8, 8)
        what = f"recovery budget skew {skew}"
        detect = await mismatch(bench, ERR_CRC)
        if await wait_resume(bench, detect) is None:
            bench.finish()
        await bench.run(skew + 6)
        resume = check_rollback(bench, detect, bench.now, skew, what)
        if resume is None:
            bench.finish()
            continue
        fetch = resume + FETCH_AFTER_RESUME
        if fetch - detect > budget(skew):
            bench.error(f"{what}: first fetch {fetch - detect} cycles after detection, budget "
                        f"{budget(skew)}")
        bench.finish()


@cocotb.test(timeout_time=600, timeout_unit="us")
async def mismatch_joins_rollback(dut):
    """Mismatches during any step of a rollback join it: one rollback, one
    restore and no escalation."""
    for number, offset in enumerate((1, 4, 20, 45, 58)):
        skew = 2 + number % 3
        bench = await lockstep_bench(dut, SEED + 300 + number, skew, clock=(number == 0))
        what = f"mismatch {offset} cycles into a rollback"
        detect = await mismatch(bench, ERR_REQ_FETCH)
        await bench.run(offset - 1)
        for cause in (ERR_CRC, ERR_REQ_DATA):
            joined = await mismatch(bench, cause)
            if not bench.history[joined]["rollback_o"]:
                bench.error(f"{what}: no rollback in progress at {joined}")
        resume = await wait_resume(bench, detect)
        await bench.run(skew + 6)
        if resume is not None:
            check_rollback(bench, detect, bench.now, skew, what)
        bench.finish()


async def rollback_count(bench, skew, what, verifies):
    """One rollback that must complete, then a number of verified epochs."""
    resume = await full_rollback(bench, skew, what)
    for _ in range(verifies):
        bench.verified = {"valid": 1, "epoch": TARGET_EPOCH}
        await bench.step()
        bench.verified = {}
        await bench.run(3)
    return resume


async def expect_retry_escalation(bench, what):
    detect = await mismatch(bench, ERR_CRC)
    await bench.run(30)
    history = bench.history
    escalate = first(history, detect, bench.now, lambda s: s["escalate_o"])
    if escalate is None or escalate > detect + 3:
        bench.error(f"{what}: escalate_o at {escalate}, expected by {detect + 3}")
    causes = [(t, history[t]["err"]["cause"]) for t in range(detect, bench.now)
              if history[t]["err"]["valid"]]
    if [cause for _, cause in causes] != [ERR_RETRY_LIMIT]:
        bench.error(f"{what}: err_o {causes}, expected one ERR_RETRY_LIMIT")
    elif history[causes[0][0]]["err"]["epoch"] != TARGET_EPOCH:
        bench.error(f"{what}: ERR_RETRY_LIMIT with epoch {history[causes[0][0]]['err']['epoch']}")
    for name in ("rollback_start_o", "restore_start_o", "resumed_o", "quiesce_o"):
        if cycles_where(history, detect, bench.now, lambda s, n=name: s[n]):
            bench.error(f"{what}: {name} after the retry-limit mismatch")
    for t in range(detect + 2, bench.now):
        if not halt(history[t], 0):
            bench.error(f"{what}: leading core running at {t} after escalation")
            break


@cocotb.test(timeout_time=900, timeout_unit="us")
async def retry_counter(dut):
    """The counter clears on the second verified epoch after a resume, and a
    mismatch with it at RETRY_LIMIT escalates with ERR_RETRY_LIMIT."""
    skew = 2
    bench = await lockstep_bench(dut, SEED + 400, skew)
    bench.cfg = make_cfg(MODE_ROLLBACK, skew, CFG_TIMEOUT, retry_limit=2)
    # Cleared by two verifies, kept by one: the third mismatch then finds 2
    await rollback_count(bench, skew, "retry 1", verifies=2)
    await rollback_count(bench, skew, "retry 2", verifies=1)
    await rollback_count(bench, skew, "retry 3", verifies=0)
    await expect_retry_escalation(bench, "limit 2 after one clear")
    bench.finish()

    bench = await lockstep_bench(dut, SEED + 401, 3, clock=False)
    bench.cfg = make_cfg(MODE_ROLLBACK, 3, CFG_TIMEOUT, retry_limit=3)
    for number in range(3):
        await rollback_count(bench, 3, f"retry {number + 1} of 3", verifies=1)
    await expect_retry_escalation(bench, "limit 3 without progress")
    bench.finish()

    bench = await lockstep_bench(dut, SEED + 402, 1, clock=False)
    bench.cfg = make_cfg(MODE_ROLLBACK, 1, CFG_TIMEOUT, retry_limit=1)
    for number in range(4):
        await rollback_count(bench, 1, f"limit 1 with progress, rollback {number + 1}", 2)
    await rollback_count(bench, 1, "limit 1, last rollback", verifies=0)
    await expect_retry_escalation(bench, "limit 1")
    bench.finish()


@cocotb.test(timeout_time=300, timeout_unit="us")
async def retry_limit_reports_target(dut):
    """The oldest epoch at detection verifies in the cycle after it, so the
    target taken two cycles after detection is the next epoch. The
    sequencer's own cause 12 report carries that target's epoch, in the
    cycle after the target is taken (interface, section 5.8)."""
    skew = 2
    later = {"wrap": 0, "slot": 6}
    bench = await lockstep_bench(dut, SEED + 450, skew)
    bench.cfg = make_cfg(MODE_ROLLBACK, skew, CFG_TIMEOUT, retry_limit=1)
    await rollback_count(bench, skew, "rollback before the limit", verifies=0)
    detect = await mismatch(bench, ERR_CRC)
    bench.verified = {"valid": 1, "epoch": TARGET_EPOCH}
    await bench.step()
    bench.verified = {}
    bench.target = dict(bench.target, epoch=later)
    await bench.run(20)
    history = bench.history
    reports = [(t, history[t]["err"]) for t in range(detect, bench.now)
               if history[t]["err"]["valid"]]
    if len(reports) != 1 or reports[0][1]["cause"] != ERR_RETRY_LIMIT:
        bench.error(f"retry limit: err_o {reports}, expected one ERR_RETRY_LIMIT")
    else:
        cycle, report = reports[0]
        if report["epoch"] != later or cycle != detect + 3:
            bench.error(f"retry limit: epoch {report['epoch']} at {cycle}, expected {later} at "
                        f"{detect + 3}")
    bench.finish()


@cocotb.test(timeout_time=300, timeout_unit="us")
async def unlogged_target_escalates(dut):
    """A mismatch whose target epoch was opened in mode 1 escalates. The
    target is taken two cycles after detection (interface, section 5.8), so
    the quiesce may have begun by then, but it ends at the escalation and no
    rollback is counted."""
    bench = await lockstep_bench(dut, SEED + 500, 2)
    bench.target["logged"] = 0
    detect = await mismatch(bench, ERR_REQ_DATA)
    await bench.run(30)
    history = bench.history
    escalate = first(history, detect, bench.now, lambda s: s["escalate_o"])
    if escalate is None or escalate > detect + 3:
        bench.error(f"unlogged target: escalate_o at {escalate}")
    for name in ("rollback_start_o", "restore_start_o", "resumed_o"):
        if cycles_where(history, detect, bench.now, lambda s, n=name: s[n]):
            bench.error(f"unlogged target: {name} seen")
    if escalate is not None:
        for name in ("quiesce_o", "wake_all_o"):
            if cycles_where(history, escalate, bench.now, lambda s, n=name: s[n]):
                bench.error(f"unlogged target: {name} seen after the escalation")
    bench.finish()


@cocotb.test(timeout_time=900, timeout_unit="us")
async def fatal_error_ends_rollback(dut):
    """A fatal error during a rollback escalates, and the cores get no more
    writes, no PC load and no resume."""
    cases = [(ERR_UNDO_ECC, 40), (ERR_SHADOW_ECC, 60), (ERR_BUS_WRITE, 3), (ERR_SB_ECC, 12),
             (ERR_UNDO_ECC, 5)]
    for number, (cause, offset) in enumerate(cases):
        skew = 1 + number % 4
        bench = await lockstep_bench(dut, SEED + 600 + number, skew, clock=(number == 0))
        what = f"cause {cause} {offset} cycles into a rollback"
        detect = await mismatch(bench, ERR_CRC)
        await bench.run(offset - 1)
        fatal = await error_pulse(bench, cause)
        await bench.run(120)
        history = bench.history
        escalate = first(history, fatal, bench.now, lambda s: s["escalate_o"])
        if escalate is None or escalate > fatal + 3:
            bench.error(f"{what}: escalate_o at {escalate}, expected by {fatal + 3}")
            bench.finish()
            continue
        for t in range(escalate, bench.now):
            s = history[t]
            for n in range(2):
                r = s["restore"][n]
                if not r["halt_req"] or r["pc_load"] or r["inv_req"] or \
                        any(lane["valid"] for lane in r["wr"]):
                    bench.error(f"{what}: core {n} port {r} at {t} after escalation")
                    break
            if s["rollback_o"] or s["quiesce_o"] or s["resumed_o"] or s["restore_start_o"] or \
                    s["count_load_o"]:
                bench.error(f"{what}: rollback outputs still active at {t}")
                break
            if t > escalate and not (s["freeze_o"] and s["flush_o"]):
                bench.error(f"{what}: freeze {s['freeze_o']} flush {s['flush_o']} at {t}")
                break
        if not cycles_where(history, detect, bench.now, lambda s: s["rollback_start_o"]):
            bench.error(f"{what}: the rollback never started")
        bench.finish()


@cocotb.test(timeout_time=600, timeout_unit="us")
async def rollback_acknowledge_timeout(dut):
    """ACK_TIMEOUT applies to the rollback halt of each core from its own
    halt_req, and to the invalidate."""
    timeout = 20
    for number, (kind, skew) in enumerate((("halt", 3), ("inv", 2))):
        bench = await lockstep_bench(dut, SEED + 700 + number, skew, clock=(number == 0))
        bench.cfg = make_cfg(MODE_ROLLBACK, skew, timeout)
        what = f"rollback {kind} acknowledge timeout"
        if kind == "halt":
            bench.cores[1].never_ack_halt = True
        else:
            bench.cores[0].never_ack_inv = True
        detect = await mismatch(bench, ERR_CRC)
        await bench.wait_for(f"{what}: escalation", lambda s: s["escalate_o"], 200)
        history = bench.history
        if kind == "halt":
            begin = first(history, detect, bench.now, lambda s: halt(s, 1))
        else:
            begin = first(history, detect, bench.now, lambda s: s["restore"][0]["inv_req"])
        escalate = first(history, detect, bench.now, lambda s: s["escalate_o"])
        if None in (begin, escalate) or not begin + timeout <= escalate <= begin + timeout + 2:
            bench.error(f"{what}: escalation at {escalate}, request at {begin}, timeout "
                        f"{timeout}")
        causes = [history[t]["err"]["cause"] for t in range(detect, bench.now)
                  if history[t]["err"]["valid"]]
        if causes != [ERR_ACK_TIMEOUT]:
            bench.error(f"{what}: err_o causes {causes}, expected ERR_ACK_TIMEOUT")
        await bench.run(20)
        if cycles_where(history, detect, bench.now, lambda s: s["resumed_o"]):
            bench.error(f"{what}: resumed after the timeout")
        bench.finish()


async def exit_after_resume(bench, skew, timeout):
    """A rollback with a MODE write to split during it, so the exit's halt
    rises in the cycle after the resume. Returns the resume cycle."""
    for core in bench.cores:
        core.halt_delay = (1, 1)
        core.inv_delay = (1, 1)
    bench.cfg = make_cfg(MODE_ROLLBACK, skew, timeout)
    detect = await mismatch(bench, ERR_CRC)
    await bench.run(20)
    bench.cfg = make_cfg(MODE_SPLIT, skew, timeout)
    return await bench.wait_for("resume", lambda s: bench.now - 1 > detect + 2
                                and not halt(s, 0), 300)


@cocotb.test(timeout_time=300, timeout_unit="us")
async def exit_halt_timer_after_resume(dut):
    """The exit's halt rises one cycle after a rollback resume, while the
    trailing core's rollback halt is still high. Each core's timer starts at
    its own halt_req of the exit halt (interface, section 3.6). Cores that
    acknowledge in one cycle pass with ACK_TIMEOUT 2. A trailing core that
    never acknowledges escalates exactly ACK_TIMEOUT counted cycles after
    its own halt_req rises."""
    skew, timeout = 4, 2
    for number, answers in enumerate((True, False)):
        bench = await lockstep_bench(dut, SEED + 720 + number, skew, clock=(number == 0))
        what = f"exit halt after a resume, trailing core {'answers' if answers else 'silent'}"
        resume = await exit_after_resume(bench, skew, timeout)
        if resume is None:
            bench.finish()
            continue
        await bench.wait_for("trailing release", lambda s: not halt(s, 1), 20)
        bench.cores[1].never_ack_halt = not answers
        await bench.run(60)
        history = bench.history
        lead = first(history, resume, bench.now, lambda s: halt(s, 0))
        trail = first(history, resume + skew, bench.now, lambda s: halt(s, 1))
        escalate = first(history, resume, bench.now, lambda s: s["escalate_o"])
        if lead != resume + 1 or trail != lead + skew:
            bench.error(f"{what}: resume at {resume}, exit halts at {lead} and {trail}")
        elif answers and escalate is not None:
            bench.error(f"{what}: escalated at {escalate}, trailing halt_req rose at {trail}")
        elif not answers and escalate != trail + timeout + 1:
            bench.error(f"{what}: escalate_o at {escalate}, expected {trail + timeout + 1} "
                        f"(trailing halt_req at {trail}, timeout {timeout})")
        if answers and not cycles_where(history, resume, bench.now,
                                        lambda s: s["mode_o"] == MODE_SPLIT):
            bench.error(f"{what}: the exit did not reach split mode")
        bench.finish()


@cocotb.test(timeout_time=900, timeout_unit="us")
async def reset_mid_rollback(dut):
    """A reset in any step of a rollback returns every output to its reset
    value, and START works after it."""
    for number, offset in enumerate((1, 3, 14, 30, 60)):
        skew = 1 + number % 4
        bench = await lockstep_bench(dut, SEED + 800 + number, skew, clock=(number == 0))
        what = f"reset {offset} cycles into a rollback"
        await mismatch(bench, ERR_CRC)
        await bench.run(offset - 1)
        for _ in range(3):
            s = await bench.step(reset=True)
            for n in range(2):
                r = dict(s["restore"][n])
                if r.pop("halt_req") != 1 or any(r[k] for k in ("halt_drain", "pc_load", "pc",
                                                                "inv_req")) or \
                        any(lane["valid"] or lane["data"] for lane in r["wr"]):
                    bench.error(f"{what}: core {n} restore port {s['restore'][n]} in reset")
            for name in RESET_LOW:
                if s[name]:
                    bench.error(f"{what}: {name} high during reset")
            if s["mode_o"] != MODE_SPLIT or s["err"]["valid"]:
                bench.error(f"{what}: mode {s['mode_o']} err {s['err']} during reset")
        bench.cfg = make_cfg(MODE_SPLIT, skew, CFG_TIMEOUT)
        bench.walk.plan = {}
        bench.cores = [CoreModel(bench.rng), CoreModel(bench.rng)]
        await bench.run(4)
        await start_split(bench, f"{what}, then split START")
        bench.finish()


@cocotb.test(timeout_time=600, timeout_unit="us")
async def lockstep_mode_switch(dut):
    """A change between modes 1 and 2 takes effect at the marked boundary,
    with MODE_BUSY up until then, and decides what a mismatch does."""
    for number, (old, new) in enumerate(((MODE_DETECT, MODE_ROLLBACK),
                                         (MODE_ROLLBACK, MODE_DETECT))):
        skew = 2 + number
        bench = await lockstep_bench(dut, SEED + 900 + number, skew, mode=old,
                                     clock=(number == 0))
        what = f"switch from mode {old} to {new}"
        bench.cfg = make_cfg(new, skew, CFG_TIMEOUT)
        await bench.run(30)
        begin = bench.now - 30
        for t in range(begin + 2, bench.now):
            s = bench.history[t]
            if s["mode_o"] != old or not s["mode_busy_o"] or halt(s, 0):
                bench.error(f"{what}: mode {s['mode_o']} busy {s['mode_busy_o']} halt "
                            f"{halt(s, 0)} at {t} before the boundary")
                break
        bench.mode_switch = 1
        switch = bench.now
        await bench.step()
        bench.mode_switch = 0
        await bench.run(4)
        s = bench.history[switch + 1]
        if s["mode_o"] != new:
            bench.error(f"{what}: mode_o {s['mode_o']} the cycle after the boundary")
        if bench.history[-1]["mode_busy_o"]:
            bench.error(f"{what}: mode_busy_o still high after the boundary")
        if new == MODE_ROLLBACK:
            await full_rollback(bench, skew, f"{what}, then a mismatch")
        else:
            detect = await mismatch(bench, ERR_CRC)
            await bench.run(10)
            if not cycles_where(bench.history, detect, bench.now, lambda s: s["escalate_o"]) \
                    or cycles_where(bench.history, detect, bench.now,
                                    lambda s: s["rollback_start_o"]):
                bench.error(f"{what}: a mismatch in mode 1 did not escalate")
        bench.finish()

    # A mismatch while the switch to mode 2 waits still escalates
    bench = await lockstep_bench(dut, SEED + 910, 2, mode=MODE_DETECT, clock=False)
    bench.cfg = make_cfg(MODE_ROLLBACK, 2, CFG_TIMEOUT)
    await bench.run(5)
    detect = await mismatch(bench, ERR_REQ_FETCH)
    await bench.run(10)
    if not cycles_where(bench.history, detect, bench.now, lambda s: s["escalate_o"]):
        bench.error("pending switch to mode 2: a mismatch did not escalate")
    bench.finish()


@cocotb.test(timeout_time=600, timeout_unit="us")
async def exit_after_replay_and_rollback(dut):
    """The exit's draining halt waits while a replay is pending. A mismatch
    during the exit rolls back, and the exit then runs to split mode."""
    skew = 3
    bench = await lockstep_bench(dut, SEED + 1000, skew)
    bench.replay_pending = 1
    bench.cfg = make_cfg(MODE_SPLIT, skew, CFG_TIMEOUT)
    await bench.run(40)
    waiting = bench.history[-38:]
    if any(halt(s, 0) for s in waiting) or not all(s["mode_busy_o"] for s in waiting):
        bench.error("exit: halted or not busy while a replay is pending")
    bench.replay_pending = 0
    cleared = bench.now
    lead = await bench.wait_for("exit halt", lambda s: halt(s, 0), 10)
    if lead is None or lead > cleared + 2:
        bench.error(f"exit: halt at {lead}, replay cleared at {cleared}")
    elif not bench.history[lead]["restore"][0]["halt_drain"]:
        bench.error("exit: halt without drain")

    # Mismatch during the exit's close wait, then the exit completes
    bench.close_ack_delay = (40, 50)
    await bench.wait_for("exit close", lambda s: s["close_req_o"], 40)
    await bench.run(5)
    detect = await mismatch(bench, ERR_CRC)
    s = await bench.step()
    if s["restore"][0]["halt_drain"]:
        bench.error("exit: halt_drain still set after the mismatch")
    bench.close_ack_at = None
    bench.close_ack_delay = (1, 4)
    resume = await wait_resume(bench, detect)
    await bench.run(skew + 6)
    if resume is not None:
        held(bench, bench.history, detect + 1, resume, "mode_busy_o", "exit rollback")
    await bench.wait_for("exit after the rollback",
                         lambda s: s["mode_o"] == MODE_SPLIT and not s["mode_busy_o"]
                         and not halt(s, 0), 300)
    restarts = cycles_where(bench.history, detect, bench.now, lambda s: s["close_req_o"])
    if not restarts:
        bench.error("exit: the epoch close did not run again after the rollback")
    bench.finish()
