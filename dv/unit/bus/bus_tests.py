# =============================================================================
# bus_tests.py
# Unit tests of the bus unit
# =============================================================================

import random

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge

from axi_model import Memory
from bus_env import (AXI_OUTSTANDING, BusEnv, FetchDriver, LockDriver, SplitDriver,
                     amo_result, make_burst, random_access)
from bus_types import (AMO_ALL, CHK_AMO, CHK_DEV_LOAD, CHK_LR, CHK_REQ, CHK_RSP, CHK_SC, FRSP,
                       DOP_AMO, DOP_FENCE, DOP_FENCE_I, DOP_LOAD, DOP_LR,
                       DOP_SC, DOP_STORE, FREQ, LD_REQ, LD_RSP, MODE_DETECT, MODE_ROLLBACK,
                       MODE_SPLIT, RESP_DECERR, RESP_SLVERR, WR_BEAT, WR_BURST)

# -----------------------------------------------------------------------------
# Address map of the tests
# -----------------------------------------------------------------------------

FETCH_BASE = [0x0100_0000, 0x0110_0000]
DATA_BASE = [0x0200_0000, 0x0210_0000]
LOCK_LOAD_BASE = 0x0300_0000
LOCK_WRITE_BASE = 0x0310_0000
LOCK_CHK_BASE = 0x0320_0000
DEV_BASE = 0x4000_0000
DEV_LIMIT = 0x4000_0FFF
ERR_BASE = 0x60_0000_0000
ERR_RANGES = [(ERR_BASE, ERR_BASE + 0xFF, RESP_SLVERR),
              (ERR_BASE + 0x100, ERR_BASE + 0x1FF, RESP_DECERR)]
FETCH_ERR_RANGES = [(ERR_BASE + 0x220, ERR_BASE + 0x23F, RESP_SLVERR)]


def finish(env):
    assert not env.errors, f"{len(env.errors)} check(s) failed, first: {env.errors[0]}"


async def wait_idle(env, drivers, limit=20000):
    await env.wait_until(lambda: not any(d.busy() for d in drivers), limit, "drivers idle")
    await env.wait_until(lambda: int(env.dut.wr_idle_o.value) == 3 and
                         int(env.dut.rd_idle_o.value) == 3, limit, "bus idle")
    await ClockCycles(env.dut.clk_i, 4)


def compare_memory(env, regions):
    for base, span in regions:
        for addr in range(base, base + span, 8):
            got = env.mem.read(addr, 8)
            exp = env.ref.read(addr, 8)
            env.check(got == exp, f"memory at {addr:#x}: {got:#x} expected {exp:#x}")


def random_split_ops(rng, base, count, span=256, atomics=True, lrsc=True):
    ops = []
    for _ in range(count):
        pick = rng.random()
        if pick < 0.38:
            addr, size = random_access(rng, base, span)
            ops.append({"op": DOP_LOAD, "addr": addr, "size": size})
        elif pick < 0.72:
            addr, size = random_access(rng, base, span)
            ops.append({"op": DOP_STORE, "addr": addr, "size": size,
                        "data": rng.getrandbits(64)})
        elif pick < 0.78:
            addr, size = random_access(rng, DEV_BASE + (base >> 12 & 0xF00), 64)
            op = rng.choice([DOP_LOAD, DOP_STORE])
            ops.append({"op": op, "addr": addr, "size": size, "data": rng.getrandbits(64)})
        elif pick < 0.81:
            addr, size = random_access(rng, ERR_BASE, 0x200)
            op = rng.choice([DOP_LOAD, DOP_STORE])
            ops.append({"op": op, "addr": addr, "size": size, "data": rng.getrandbits(64)})
        elif pick < 0.84:
            op = rng.choice([DOP_FENCE, DOP_FENCE_I])
            ops.append({"op": op, "addr": 0, "pred": rng.randrange(16) if op == DOP_FENCE else 0})
        elif pick < 0.92 and atomics:
            addr, size = random_access(rng, base, span, sizes=(2, 3))
            ops.append({"op": DOP_AMO, "addr": addr, "size": size,
                        "amo": rng.choice(AMO_ALL), "data": rng.getrandbits(64)})
        elif lrsc:
            addr, size = random_access(rng, base, span, sizes=(2, 3))
            ops.append({"op": DOP_LR, "addr": addr, "size": size})
            if rng.random() < 0.4:
                other, osize = random_access(rng, base, span)
                ops.append({"op": DOP_STORE, "addr": other, "size": osize,
                            "data": rng.getrandbits(64)})
            if rng.random() < 0.2:
                addr, size = random_access(rng, base, span, sizes=(2, 3))
            ops.append({"op": DOP_SC, "addr": addr, "size": size,
                        "data": rng.getrandbits(64)})
    return ops


# -----------------------------------------------------------------------------
# Fetch
# -----------------------------------------------------------------------------

@cocotb.test()
async def fetch_bursts_errors_and_limit(dut):
    env = BusEnv(dut, seed=11)
    env.set_errors(FETCH_ERR_RANGES)
    env.set_backpressure(0.7, 0.2)
    await env.start()
    rng = env.rng
    drivers = [FetchDriver(env, s, gap_prob=0.2) for s in range(2)]
    for s, drv in enumerate(drivers):
        for _ in range(40):
            if rng.random() < 0.15:
                drv.queue.append(ERR_BASE + 0x200)
            else:
                drv.queue.append(FETCH_BASE[s] + 64 * rng.randrange(256))
        drv.start()
    await env.wait_until(lambda: all(d.lines_done == 40 for d in drivers), 20000, "fetch lines")

    # Every line allowed in flight on set 0 with a slow slave
    env.set_backpressure(1.0, 0.0)
    env.set_latency((80, 90), (2, 6))
    drivers[0].gap_prob = 0.0
    drivers[0].queue.extend(FETCH_BASE[0] + 64 * i for i in range(24))
    await env.wait_until(lambda: drivers[0].lines_done == 64, 20000, "slow fetch lines")
    env.check(env.slaves["m0f_axi"].max_reads_out == AXI_OUTSTANDING,
              f"fetch outstanding peak {env.slaves['m0f_axi'].max_reads_out}")
    env.check(drivers[0].ready_low_seen,
              f"fetch ready never dropped at {AXI_OUTSTANDING} outstanding")

    # Lockstep: set 0 fetches, set 1 is refused
    env.set_latency((2, 6), (2, 6))
    dut.mode_i.value = MODE_DETECT
    drivers[0].queue.extend(FETCH_BASE[0] + 64 * i for i in range(8))
    env.fetch_req.set(1, FREQ.pack(id=0, addr=FETCH_BASE[1]))
    env.fetch_valid.set(1, 1)
    await env.wait_until(lambda: drivers[0].lines_done == 72, 5000, "lockstep fetch lines")
    env.check(drivers[1].lines_done == 40, "set 1 fetched in lockstep")
    env.check(len(env.slaves["m1f_axi"].ar_log) == 40, "set 1 AR in lockstep")
    for drv in drivers:
        drv.check_axi()
    finish(env)


# -----------------------------------------------------------------------------
# Split-mode data
# -----------------------------------------------------------------------------

@cocotb.test()
async def split_random_traffic(dut):
    env = BusEnv(dut, seed=21)
    env.set_devices([(DEV_BASE, DEV_LIMIT)])
    env.set_errors(ERR_RANGES)
    env.set_backpressure(0.6, 0.3)
    env.set_latency((1, 12), (1, 12))
    await env.start()
    rng = env.rng
    drivers = [SplitDriver(env, s, gap_prob=0.1) for s in range(2)]
    for s, drv in enumerate(drivers):
        drv.queue = random_split_ops(rng, DATA_BASE[s], 400)
        drv.start()
    await wait_idle(env, drivers, 60000)
    compare_memory(env, [(DATA_BASE[s], 256) for s in range(2)])
    expected_errs = sorted(drivers[0].expected_errs + drivers[1].expected_errs)
    env.check(sorted(env.err_seen) == expected_errs,
              f"write errors reported {len(env.err_seen)} expected {len(expected_errs)}")
    check_split_axi(env)
    env.check(sum(d.sc_success for d in drivers) > 0, "no SC succeeded")
    env.check(sum(d.sc_fail for d in drivers) > 0, "no SC failed")
    finish(env)


def check_split_axi(env):
    """Field checks on every split-mode data transfer the slaves saw."""
    for s in range(2):
        slave = env.slaves[f"m{s}d_axi"]
        for rec in slave.aw_log:
            cache = 0 if env.is_dev(rec["addr"]) else 3
            nbytes = 1 << rec["size"]
            strb = ((1 << nbytes) - 1) << (rec["addr"] & 7)
            ok = (rec["len"] == 0 and rec["prot"] == 0 and rec["burst"] == 1
                  and rec["cache"] == cache and rec["addr"] % nbytes == 0
                  and rec["id"] in (0, 8) and rec["lock"] <= int(rec["id"] == 8))
            if "beats" in rec:
                ok = ok and rec["beats"][0][1] == strb
            env.check(ok, f"set {s} AW fields {rec}")
        for rec in slave.ar_log:
            cache = 0 if env.is_dev(rec["addr"]) else 3
            ok = (rec["len"] == 0 and rec["prot"] == 0 and rec["burst"] == 1
                  and rec["cache"] == cache and rec["addr"] % (1 << rec["size"]) == 0
                  and rec["lock"] <= int(rec["id"] == 8))
            env.check(ok, f"set {s} AR fields {rec}")


@cocotb.test()
async def split_every_size_and_offset(dut):
    env = BusEnv(dut, seed=31)
    env.set_backpressure(0.5, 0.4)
    await env.start()
    rng = env.rng
    drv = SplitDriver(env, 0, gap_prob=0.3)
    base = DATA_BASE[0] + 0x400
    for size in range(4):
        nbytes = 1 << size
        for offset in range(0, 8, nbytes):
            addr = base + offset
            drv.queue.append({"op": DOP_STORE, "addr": addr, "size": size,
                              "data": rng.getrandbits(64)})
            drv.queue.append({"op": DOP_LOAD, "addr": addr, "size": size})
            drv.queue.append({"op": DOP_LOAD, "addr": addr & ~7, "size": 3})
    drv.start()
    await wait_idle(env, [drv])
    compare_memory(env, [(base, 8)])
    env.check(drv.responses == 30, f"responses {drv.responses}")
    finish(env)


@cocotb.test()
async def split_ordering(dut):
    env = BusEnv(dut, seed=41)
    env.set_devices([(DEV_BASE, DEV_LIMIT)])
    env.set_latency((2, 4), (40, 40))
    await env.start()
    slave = env.slaves["m0d_axi"]
    drv = SplitDriver(env, 0)
    drv.start()
    base = DATA_BASE[0] + 0x800

    # Load after a store to the same word waits for the B response
    drv.queue.append({"op": DOP_STORE, "addr": base, "size": 3, "data": 0x1122334455667788})
    drv.queue.append({"op": DOP_LOAD, "addr": base + 4, "size": 2})
    await wait_idle(env, [drv])
    load_ar = slave.ar_log[-1]
    env.check(load_ar["b_done"] == 1, "same-word load issued before the store's B")

    # A load to another word passes the store
    drv.queue.append({"op": DOP_STORE, "addr": base + 8, "size": 3, "data": 0xA5})
    drv.queue.append({"op": DOP_LOAD, "addr": base + 16, "size": 3})
    await wait_idle(env, [drv])
    load_ar = slave.ar_log[-1]
    env.check(load_ar["b_done"] == 1, "load to another word waited for the store's B")

    # Device load, fence and AMO wait for every older B
    for op in ({"op": DOP_LOAD, "addr": DEV_BASE + 0x40, "size": 2},
               {"op": DOP_FENCE, "addr": 0, "pred": 0b0001},
               {"op": DOP_FENCE_I, "addr": 0},
               {"op": DOP_AMO, "addr": base + 24, "size": 3, "amo": 1, "data": 5}):
        drv.queue.append({"op": DOP_STORE, "addr": base + 32, "size": 3, "data": 7})
        drv.queue.append({"op": DOP_LOAD, "addr": base + 48, "size": 3})
        drv.queue.append(op)
        await wait_idle(env, [drv])
    env.check(slave.plain_b_count == 6, f"B count {slave.plain_b_count}")
    device_ars = [rec for rec in slave.ar_log if rec["cache"] == 0]
    env.check(len(device_ars) == 1 and device_ars[0]["b_done"] == 3,
              f"device load AR {device_ars}")
    compare_memory(env, [(base, 64)])
    finish(env)


@cocotb.test()
async def split_write_errors_both_sets(dut):
    env = BusEnv(dut, seed=45)
    env.set_errors(ERR_RANGES)
    env.set_latency((3, 3), (5, 5))
    await env.start()
    drivers = [SplitDriver(env, s) for s in range(2)]
    for s, drv in enumerate(drivers):
        for i in range(4):
            drv.queue.append({"op": DOP_STORE, "addr": ERR_BASE + 0x80 * s + 8 * i + 0x100 * (i & 1),
                              "size": 3, "data": i})
        drv.queue.append({"op": DOP_STORE, "addr": DATA_BASE[s], "size": 3, "data": 5})
        drv.start()
    await wait_idle(env, drivers)
    expected = sorted(drivers[0].expected_errs + drivers[1].expected_errs)
    env.check(len(expected) == 8 and sorted(env.err_seen) == expected,
              f"errors seen {[hex(a) for a in env.err_seen]}")
    compare_memory(env, [(DATA_BASE[s], 8) for s in range(2)])
    finish(env)


@cocotb.test()
async def split_outstanding_limits(dut):
    env = BusEnv(dut, seed=51)
    env.set_latency((60, 70), (60, 70))
    await env.start()
    slave = env.slaves["m0d_axi"]
    drv = SplitDriver(env, 0)
    drv.start()
    base = DATA_BASE[0] + 0xC00
    for i in range(24):
        drv.queue.append({"op": DOP_STORE, "addr": base + 8 * i, "size": 3, "data": i})
    for i in range(12):
        drv.queue.append({"op": DOP_LOAD, "addr": base + 0x100 + 8 * i, "size": 3})
    await wait_idle(env, [drv])
    env.check(slave.max_writes_out == AXI_OUTSTANDING, f"write peak {slave.max_writes_out}")
    env.check(slave.max_reads_out == 8, f"read peak {slave.max_reads_out}")
    compare_memory(env, [(base, 0x200)])
    finish(env)


# -----------------------------------------------------------------------------
# Atomics
# -----------------------------------------------------------------------------

AMO_VALUES = [0, 1, 0x7FFF_FFFF, 0x8000_0000, 0xFFFF_FFFF, 0x7FFF_FFFF_FFFF_FFFF,
              0x8000_0000_0000_0000, 0xFFFF_FFFF_FFFF_FFFF]


@cocotb.test()
async def split_atomics(dut):
    env = BusEnv(dut, seed=61)
    env.set_errors(ERR_RANGES + [(ERR_BASE + 0x300, ERR_BASE + 0x3FF, RESP_SLVERR, "w")])
    env.set_backpressure(0.7, 0.2)
    await env.start()
    rng = env.rng
    slave = env.slaves["m0d_axi"]
    drv = SplitDriver(env, 0)
    drv.start()
    base = DATA_BASE[0] + 0x1000

    # Every function and size, with and without an exclusive monitor
    for monitor in (env.monitor, None):
        slave.monitor = monitor
        for size in (2, 3):
            for func in AMO_ALL:
                for _ in range(3):
                    addr = base + rng.randrange(0, 64, 1 << size)
                    old = rng.choice(AMO_VALUES) ^ (rng.getrandbits(8) if rng.random() < 0.5 else 0)
                    operand = rng.choice(AMO_VALUES) ^ (rng.getrandbits(8) if rng.random() < 0.5 else 0)
                    drv.queue.append({"op": DOP_STORE, "addr": addr, "size": size, "data": old})
                    drv.queue.append({"op": DOP_AMO, "addr": addr, "size": size, "amo": func,
                                      "data": operand})
        await wait_idle(env, [drv])
        locks = [rec["lock"] for rec in slave.aw_log if rec["id"] == 8]
        env.check(all(locks) if monitor else not any(locks),
                  f"AMO write lock with monitor={monitor is not None}")
        slave.aw_log.clear()
    slave.monitor = env.monitor

    # Exclusive write refused twice: the AMO repeats from the read
    reads_before = len([r for r in slave.ar_log if r["id"] == 8])
    slave.excl_fail_next = 2
    drv.queue.append({"op": DOP_AMO, "addr": base, "size": 3, "amo": 1, "data": 3})
    await wait_idle(env, [drv])
    reads = len([r for r in slave.ar_log if r["id"] == 8]) - reads_before
    env.check(reads == 3, f"AMO retry reads {reads}")

    # LR/SC success, SC without reservation, broken by a store, other address
    slave.aw_log.clear()
    a = base + 0x80
    drv.queue += [
        {"op": DOP_LR, "addr": a, "size": 3},
        {"op": DOP_SC, "addr": a, "size": 3, "data": 0xBEEF},
        {"op": DOP_SC, "addr": a, "size": 3, "data": 0xDEAD},
        {"op": DOP_LR, "addr": a, "size": 2},
        {"op": DOP_STORE, "addr": a + 4, "size": 2, "data": 0x55},
        {"op": DOP_SC, "addr": a, "size": 2, "data": 0xDEAD},
        {"op": DOP_LR, "addr": a, "size": 3},
        {"op": DOP_SC, "addr": a + 8, "size": 3, "data": 0xDEAD},
        {"op": DOP_LR, "addr": a + 8, "size": 2},
        {"op": DOP_SC, "addr": a + 8, "size": 2, "data": 0x1234},
    ]
    await wait_idle(env, [drv])
    sc_writes = [rec for rec in slave.aw_log if rec["id"] == 8]
    env.check(len(sc_writes) == 2 and all(r["lock"] for r in sc_writes),
              f"SC writes {sc_writes}")

    # SC refused by the slave's monitor
    slave.aw_log.clear()
    drv.queue.append({"op": DOP_LR, "addr": a + 16, "size": 3})
    await wait_idle(env, [drv])
    slave.excl_fail_next = 1
    drv.queue.append({"op": DOP_SC, "addr": a + 16, "size": 3, "data": 0x77,
                      "expect_success": False})
    await wait_idle(env, [drv])

    # Without a monitor the SC is a plain write
    slave.monitor = None
    slave.aw_log.clear()
    drv.queue += [{"op": DOP_LR, "addr": a + 24, "size": 3},
                  {"op": DOP_SC, "addr": a + 24, "size": 3, "data": 0x99}]
    await wait_idle(env, [drv])
    env.check([r["lock"] for r in slave.aw_log] == [0], f"plain SC write {slave.aw_log}")
    slave.monitor = env.monitor

    # Read error, write error
    drv.queue.append({"op": DOP_AMO, "addr": ERR_BASE + 0x10, "size": 3, "amo": 0, "data": 1})
    drv.queue.append({"op": DOP_AMO, "addr": ERR_BASE + 0x110, "size": 2, "amo": 1, "data": 1})
    drv.queue.append({"op": DOP_AMO, "addr": ERR_BASE + 0x300, "size": 3, "amo": 1, "data": 1,
                      "override": {"err": 1}})
    drv.queue.append({"op": DOP_LR, "addr": ERR_BASE + 0x20, "size": 3})
    drv.queue.append({"op": DOP_SC, "addr": ERR_BASE + 0x20, "size": 3, "data": 1})
    await wait_idle(env, [drv])
    compare_memory(env, [(base, 0x100), (ERR_BASE + 0x300, 8)])
    finish(env)


# -----------------------------------------------------------------------------
# Lockstep sources
# -----------------------------------------------------------------------------

@cocotb.test()
async def lockstep_sources(dut):
    env = BusEnv(dut, seed=71)
    env.set_devices([(DEV_BASE, DEV_LIMIT)])
    env.set_errors(ERR_RANGES)
    env.set_backpressure(0.6, 0.3)
    env.set_latency((1, 15), (1, 15))
    dut.mode_i.value = MODE_ROLLBACK
    await env.start()
    rng = env.rng
    drv = LockDriver(env, gap_prob=0.2)
    for _ in range(150):
        addr, size = random_access(rng, LOCK_LOAD_BASE, 512)
        if rng.random() < 0.05:
            addr = ERR_BASE + rng.randrange(0, 0x200, 8)
        drv.loads.append({"addr": addr, "size": size})
    for i in range(120):
        block = LOCK_WRITE_BASE + 64 * rng.randrange(8)
        if rng.random() < 0.05:
            block = ERR_BASE + 64 * rng.randrange(8)
        burst = make_burst(rng, block, i)
        drv.bursts.append(burst)
    for _ in range(60):
        pick = rng.random()
        addr, size = random_access(rng, LOCK_CHK_BASE, 64, sizes=(2, 3))
        if pick < 0.2:
            daddr, dsize = random_access(rng, DEV_BASE, 256)
            drv.chks.append({"op": CHK_DEV_LOAD, "addr": daddr, "size": dsize})
        elif pick < 0.7:
            drv.chks.append({"op": CHK_AMO, "addr": addr, "size": size,
                             "amo": rng.choice(AMO_ALL), "data": rng.getrandbits(64)})
        else:
            drv.chks.append({"op": CHK_LR, "addr": addr, "size": size})
            drv.chks.append({"op": CHK_SC, "addr": addr, "size": size,
                             "data": rng.getrandbits(64)})
    drv.chks.append({"op": CHK_AMO, "addr": ERR_BASE + 8, "size": 3, "amo": 0, "data": 1})
    drv.start()
    await wait_idle(env, [drv], 60000)
    env.check(drv.done_count == 120, f"wr_done count {drv.done_count}")
    compare_memory(env, [(LOCK_WRITE_BASE, 512), (LOCK_CHK_BASE, 64)])
    env.check(not env.err_seen, "err_o raised in lockstep")
    slave = env.slaves["m0d_axi"]
    plain = [r for r in slave.aw_log if r["id"] == 0]
    env.check(len(plain) == 120, f"plain AW count {len(plain)}")
    for rec in plain:
        env.check(rec["lock"] == 0 and rec["cache"] == 3 and rec["burst"] == 1,
                  f"drain AW fields {rec}")
    for name in ("m1d_axi", "m1f_axi"):
        env.check(not env.slaves[name].ar_log, f"{name} read in lockstep")
    env.check(not env.slaves["m1d_axi"].aw_log, "set 1 wrote in lockstep")
    env.check(slave.max_writes_out <= AXI_OUTSTANDING, f"write peak {slave.max_writes_out}")

    # Every burst allowed outstanding
    env.set_backpressure(1.0, 0.0)
    env.set_latency((2, 4), (80, 90))
    slave.max_writes_out = 0
    for i in range(24):
        drv.bursts.append(make_burst(rng, LOCK_WRITE_BASE + 64 * (i % 8), i))
    await wait_idle(env, [drv], 20000)
    env.check(slave.max_writes_out == AXI_OUTSTANDING,
              f"lockstep write peak {slave.max_writes_out}")
    env.check(env.hold_cycles and env.limit_cycles,
              f"drain hold flags never set: {env.hold_cycles} and {env.limit_cycles} cycles")
    compare_memory(env, [(LOCK_WRITE_BASE, 512)])
    finish(env)


# -----------------------------------------------------------------------------
# Write table wrap
# -----------------------------------------------------------------------------

def check_plain_writes(env, slave, expected, tag):
    """Plain AWs of the slave, in order, against (addr, len, size, beats)."""
    plain = [rec for rec in slave.aw_log if rec["id"] == 0]
    env.check(len(plain) == len(expected), f"{tag}: {len(plain)} plain AWs, "
              f"expected {len(expected)}")
    for n, (rec, (addr, length, size, beats)) in enumerate(zip(plain, expected)):
        env.check((rec["addr"], rec["len"], rec["size"]) == (addr, length, size),
                  f"{tag}: AW {n} {rec['addr']:#x} len {rec['len']} size {rec['size']}, "
                  f"expected {addr:#x} len {length} size {size}")
        if beats is not None:
            env.check(rec.get("beats") == beats, f"{tag}: W beats of write {n}")


@cocotb.test()
async def write_table_wraps(dut):
    """Set 0's writes go round its write table at least three times in each
    of three phases: lockstep bursts with B held back, so the table stays
    full, lockstep bursts with random backpressure, and split stores with B
    held back. Every plain AW carries the address, length and size of the
    write taken in the same place in order, with that write's W beats."""
    env = BusEnv(dut, seed=131)
    env.set_latency((2, 4), (40, 50))
    dut.mode_i.value = MODE_ROLLBACK
    await env.start()
    rng = env.rng
    slave = env.slaves["m0d_axi"]
    count = 3 * AXI_OUTSTANDING + 5
    blocks = 32

    # Lockstep, table full
    drv = LockDriver(env)
    drv.start()
    bursts = [make_burst(rng, LOCK_WRITE_BASE + 64 * (i % blocks), i) for i in range(count)]
    drv.bursts.extend(bursts)
    await wait_idle(env, [drv], 20000)
    env.check(slave.max_writes_out == AXI_OUTSTANDING, f"write peak {slave.max_writes_out}")

    # Lockstep, random backpressure
    env.set_backpressure(0.5, 0.3)
    env.set_latency((2, 4), (1, 12))
    more = [make_burst(rng, LOCK_WRITE_BASE + 64 * (i % blocks), i) for i in range(count)]
    drv.bursts.extend(more)
    await wait_idle(env, [drv], 20000)
    env.check(drv.done_count == 2 * count, f"wr_done count {drv.done_count}")
    check_plain_writes(env, slave,
                       [(b["addr"], b["beats_m1"], b["size"], b["beats"]) for b in bursts + more],
                       "lockstep")
    compare_memory(env, [(LOCK_WRITE_BASE, 64 * blocks)])

    # Split stores, table full
    dut.mode_i.value = MODE_SPLIT
    env.set_backpressure(1.0, 0.0)
    env.set_latency((2, 4), (40, 50))
    await ClockCycles(dut.clk_i, 4)
    slave.aw_log.clear()
    slave.max_writes_out = 0
    split = SplitDriver(env, 0)
    split.start()
    base = DATA_BASE[0] + 0x800
    stores = []
    for i in range(count):
        addr, size = random_access(rng, base, 0x100)
        split.queue.append({"op": DOP_STORE, "addr": addr, "size": size,
                            "data": rng.getrandbits(64)})
        stores.append((addr, 0, size, None))
    await wait_idle(env, [split], 20000)
    env.check(slave.max_writes_out == AXI_OUTSTANDING, f"split write peak {slave.max_writes_out}")
    check_plain_writes(env, slave, stores, "split")
    compare_memory(env, [(base, 0x100)])
    finish(env)


@cocotb.test()
async def lockstep_reservation_and_reset(dut):
    env = BusEnv(dut, seed=75)
    env.set_backpressure(0.8, 0.1)
    dut.mode_i.value = MODE_DETECT
    await env.start()
    rng = env.rng
    drv = LockDriver(env)
    drv.start()
    block = LOCK_CHK_BASE + 0x100

    # A drained burst over the reserved word breaks the reservation
    drv.chks.append({"op": CHK_LR, "addr": block + 0x18, "size": 3})
    await wait_idle(env, [drv])
    drv.bursts.append({"addr": block + 0x10, "beats_m1": 2, "size": 3, "device": 0, "epoch": 3,
                       "beats": [(rng.getrandbits(64), 0xFF, int(i == 2)) for i in range(3)]})
    await wait_idle(env, [drv])
    drv.chks.append({"op": CHK_SC, "addr": block + 0x18, "size": 3, "data": 0x1111})
    await wait_idle(env, [drv])

    # A burst beside the reserved word leaves it
    drv.chks.append({"op": CHK_LR, "addr": block + 0x30, "size": 2})
    await wait_idle(env, [drv])
    drv.bursts.append({"addr": block + 0x20, "beats_m1": 1, "size": 3, "device": 0, "epoch": 4,
                       "beats": [(rng.getrandbits(64), 0xFF, int(i == 1)) for i in range(2)]})
    await wait_idle(env, [drv])
    drv.chks.append({"op": CHK_SC, "addr": block + 0x30, "size": 2, "data": 0x2222})
    await wait_idle(env, [drv])
    env.check(drv.chk_done == 4, f"checked accesses {drv.chk_done}")
    compare_memory(env, [(block, 64)])

    # Reset with all three sources busy
    env.set_latency((1, 10), (1, 10))
    for i in range(40):
        addr, size = random_access(rng, LOCK_LOAD_BASE, 256)
        drv.loads.append({"addr": addr, "size": size})
        drv.bursts.append(make_burst(rng, LOCK_WRITE_BASE + 64 * rng.randrange(4), i))
        addr, size = random_access(rng, LOCK_CHK_BASE, 64, sizes=(2, 3))
        drv.chks.append({"op": CHK_AMO, "addr": addr, "size": size, "amo": rng.choice(AMO_ALL),
                         "data": rng.getrandbits(64)})
    await ClockCycles(dut.clk_i, 60)
    dut.rst_ni.value = 0
    drv.loads, drv.bursts, drv.chks = [], [], []
    await ClockCycles(dut.clk_i, 3)
    env.ref.data = dict(env.mem.data)
    drv.loads.append({"addr": LOCK_LOAD_BASE + 8, "size": 3})
    drv.bursts.append(make_burst(rng, LOCK_WRITE_BASE, 9))
    drv.chks.append({"op": CHK_AMO, "addr": LOCK_CHK_BASE, "size": 3, "amo": 1, "data": 1})
    done_before = drv.done_count
    chk_before = drv.chk_done
    await RisingEdge(dut.clk_i)
    dut.rst_ni.value = 1
    await wait_idle(env, [drv])
    env.check(drv.done_count == done_before + 1 and drv.chk_done == chk_before + 1,
              "first accesses after reset not answered")
    compare_memory(env, [(LOCK_WRITE_BASE, 256), (LOCK_CHK_BASE, 64)])
    finish(env)


# -----------------------------------------------------------------------------
# Reset
# -----------------------------------------------------------------------------

@cocotb.test()
async def reset_mid_traffic(dut):
    env = BusEnv(dut, seed=81)
    env.set_backpressure(0.7, 0.2)
    env.set_latency((1, 10), (1, 10))
    await env.start()
    rng = env.rng
    fetch = [FetchDriver(env, s) for s in range(2)]
    split = [SplitDriver(env, s, gap_prob=0.1) for s in range(2)]
    for s in range(2):
        fetch[s].queue = [FETCH_BASE[s] + 64 * rng.randrange(64) for _ in range(30)]
        split[s].queue = random_split_ops(rng, DATA_BASE[s], 200, lrsc=False)
        fetch[s].start()
        split[s].start()
    await ClockCycles(dut.clk_i, 150)

    # Reset with traffic in flight; the memory keeps what was written
    dut.rst_ni.value = 0
    for drv in fetch + split:
        drv.queue = []
    await ClockCycles(dut.clk_i, 3)
    for name in ("dreq_ready_o", "fetch_ready_o", "ld_ready_o", "wr_burst_ready_o",
                 "wr_beat_ready_o", "chk_ready_o", "m0f_axi_rready", "m1f_axi_rready",
                 "m0d_axi_rready", "m1d_axi_rready", "m0d_axi_bready", "m1d_axi_bready"):
        env.check(int(getattr(dut, name).value) == 0, f"{name} high during reset")
    env.ref.data = dict(env.mem.data)

    # Requests already valid in the first cycle after reset
    for s in range(2):
        split[s].queue = [{"op": DOP_LOAD, "addr": DATA_BASE[s] + 8, "size": 3}]
        split[s].responses = 0
        fetch[s].queue = [FETCH_BASE[s]]
        fetch[s].lines_done = 0
    await RisingEdge(dut.clk_i)
    dut.rst_ni.value = 1
    await env.wait_until(lambda: all(f.lines_done == 1 for f in fetch) and
                         all(d.responses >= 1 for d in split), 2000, "first access after reset")
    for s in range(2):
        split[s].responses = 0
        split[s].queue = random_split_ops(rng, DATA_BASE[s], 150, lrsc=False)
    await wait_idle(env, split + fetch, 40000)
    for drv in fetch + split:
        env.check(not drv.accepted_in_reset, "request accepted in reset")
    compare_memory(env, [(DATA_BASE[s], 256) for s in range(2)])
    finish(env)


# -----------------------------------------------------------------------------
# Independent slave
# -----------------------------------------------------------------------------

@cocotb.test()
async def split_with_axi_ram(dut):
    from cocotbext.axi import AxiBus, AxiRam

    env = BusEnv(dut, seed=91, monitor=False, slaves=False)
    env.ref = Memory(default=lambda addr: 0)
    ram = AxiRam(AxiBus.from_prefix(dut, "m0d_axi"), dut.clk_i, dut.rst_ni,
                 reset_active_level=False, size=2**16)
    rng = random.Random(92)

    def pause():
        while True:
            yield rng.random() < 0.3

    ram.write_if.aw_channel.set_pause_generator(pause())
    ram.write_if.w_channel.set_pause_generator(pause())
    ram.write_if.b_channel.set_pause_generator(pause())
    ram.read_if.ar_channel.set_pause_generator(pause())
    ram.read_if.r_channel.set_pause_generator(pause())
    for name in ("m0f_axi_arready", "m1f_axi_arready", "m1d_axi_arready",
                 "m1d_axi_awready", "m1d_axi_wready", "m0f_axi_rvalid", "m1f_axi_rvalid",
                 "m1d_axi_rvalid", "m1d_axi_bvalid"):
        getattr(dut, name).value = 0
    await env.start()
    drv = SplitDriver(env, 0, gap_prob=0.1)
    drv.slave = _NullSlave()
    drv.queue = random_split_ops(rng, 0x1000, 300, atomics=True, lrsc=False)
    drv.queue = [op for op in drv.queue if op["addr"] < 0x10000]
    drv.start()
    await env.wait_until(lambda: not drv.busy(), 40000, "requests done")
    await env.wait_until(lambda: int(dut.wr_idle_o.value) & 1, 2000, "writes done")
    for addr in range(0x1000, 0x1100, 8):
        got = int.from_bytes(ram.read(addr, 8), "little")
        exp = env.ref.read(addr, 8)
        env.check(got == exp, f"RAM at {addr:#x}: {got:#x} expected {exp:#x}")
    finish(env)


class _NullSlave:
    """Stands in for the model's records when an outside slave answers."""

    monitor = None
    plain_b_count = 1 << 30
    ar_by_id = {}

    def __init__(self):
        self.ar_by_id = _AnyRecord()


class _AnyRecord(dict):

    def get(self, key, default=None):
        return {"cache": 3, "b_done": 1 << 30}


# -----------------------------------------------------------------------------
# Lockstep fetch from a device range
# -----------------------------------------------------------------------------

@cocotb.test()
async def lockstep_device_fetch_refused(dut):
    """A lockstep fetch to a device range gets eight error beats and no AR."""
    env = BusEnv(dut, seed=91)
    env.set_devices([(DEV_BASE, DEV_LIMIT)])
    dut.mode_i.value = MODE_DETECT
    await env.start()
    await ClockCycles(dut.clk_i, 2)
    beats = []
    sent = False
    for _ in range(200):
        await RisingEdge(dut.clk_i)
        if sent and int(dut.fetch_ready_o.value) & 1:
            env.fetch_valid.set(0, 0)
        rsp = FRSP.unpack(int(dut.fetch_rsp_o.value) & ((1 << FRSP.width) - 1))
        if rsp["valid"]:
            beats.append(rsp)
        if not sent:
            env.fetch_req.set(0, FREQ.pack(id=2, addr=DEV_BASE + 0x40))
            env.fetch_valid.set(0, 1)
            sent = True
        if len(beats) == 8:
            break
    env.fetch_valid.set(0, 0)
    await ClockCycles(dut.clk_i, 10)
    env.check(len(beats) == 8, f"{len(beats)} beats for a refused line")
    env.check(all(b["err"] == 1 and b["data"] == 0 and b["id"] == 2 for b in beats),
              "refused beats carry err, zero data and the request id")
    env.check([b["last"] for b in beats] == [0] * 7 + [1], "last on the eighth beat")
    env.check(len(env.slaves["m0f_axi"].ar_log) == 0, "refused line reached AXI")
    env.check(env.fetch_refused == [DEV_BASE + 0x40], f"refusal log {env.fetch_refused}")
    finish(env)


# -----------------------------------------------------------------------------
# Reservation across mode changes
# -----------------------------------------------------------------------------

@cocotb.test()
async def mode_change_clears_reservation(dut):
    """An LR before a mode change leaves no reservation for an SC after it."""
    env = BusEnv(dut, seed=95)
    await env.start()
    slave = env.slaves["m0d_axi"]
    split = SplitDriver(env, 0)
    lock = LockDriver(env)
    split.start()
    lock.start()
    addr = LOCK_CHK_BASE + 0x200

    # Split LR, then lockstep SC with no LR of its own
    split.queue.append({"op": DOP_LR, "addr": addr, "size": 3})
    await wait_idle(env, [split])
    dut.mode_i.value = MODE_DETECT
    await ClockCycles(dut.clk_i, 4)
    slave.aw_log.clear()
    lock.chks.append({"op": CHK_SC, "addr": addr, "size": 3, "data": 0x5151})
    await wait_idle(env, [lock])
    env.check(lock.chk_done == 1, f"checked accesses {lock.chk_done}")
    env.check(not slave.aw_log, f"SC without a reservation wrote {slave.aw_log}")

    # Lockstep LR in mode 1, SC after the change to mode 2
    lock.chks.append({"op": CHK_LR, "addr": addr + 8, "size": 3})
    await wait_idle(env, [lock])
    dut.mode_i.value = MODE_ROLLBACK
    lock.resv = None
    await ClockCycles(dut.clk_i, 4)
    lock.chks.append({"op": CHK_SC, "addr": addr + 8, "size": 3, "data": 0x6262})
    await wait_idle(env, [lock])
    env.check(lock.chk_done == 3, f"checked accesses {lock.chk_done}")
    env.check(not slave.aw_log, f"SC after a mode change wrote {slave.aw_log}")
    compare_memory(env, [(addr, 16)])
    finish(env)


# -----------------------------------------------------------------------------
# Error responses
# -----------------------------------------------------------------------------

@cocotb.test()
async def error_responses_carry_zero_data(dut):
    """Every response with err set carries zero data, whatever RDATA held."""
    env = BusEnv(dut, seed=96)
    write_only = (ERR_BASE + 0x300, ERR_BASE + 0x3FF, RESP_SLVERR, "w")
    env.set_errors(ERR_RANGES + FETCH_ERR_RANGES + [write_only])
    await env.start()
    fetch = FetchDriver(env, 0)
    split = SplitDriver(env, 0)
    fetch.start()
    split.start()
    env.check(env.mem.read(ERR_BASE + 0x220, 8) != 0, "error range reads as zero")

    # Split mode: fetch, loads and atomics with read or write errors
    fetch.queue.append(ERR_BASE + 0x200)
    split.queue += [
        {"op": DOP_LOAD, "addr": ERR_BASE + 0x10, "size": 3},
        {"op": DOP_LOAD, "addr": ERR_BASE + 0x134, "size": 2},
        {"op": DOP_AMO, "addr": ERR_BASE + 0x18, "size": 3, "amo": 1, "data": 1},
        {"op": DOP_LR, "addr": ERR_BASE + 0x20, "size": 3},
        {"op": DOP_AMO, "addr": ERR_BASE + 0x308, "size": 3, "amo": 1, "data": 1,
         "override": {"err": 1}},
    ]
    await wait_idle(env, [fetch, split])
    env.check(fetch.lines_done == 1 and split.responses == 5,
              f"lines {fetch.lines_done}, responses {split.responses}")

    # Lockstep: fetch, store-buffer loads and checked accesses
    dut.mode_i.value = MODE_DETECT
    await ClockCycles(dut.clk_i, 4)
    lock = LockDriver(env)
    lock.start()
    fetch.queue.append(ERR_BASE + 0x200)
    lock.loads += [{"addr": ERR_BASE + 0x40, "size": 3}, {"addr": ERR_BASE + 0x141, "size": 0}]
    lock.chks += [
        {"op": CHK_DEV_LOAD, "addr": ERR_BASE + 0x48, "size": 3},
        {"op": CHK_AMO, "addr": ERR_BASE + 0x50, "size": 2, "amo": 0, "data": 7},
        {"op": CHK_AMO, "addr": ERR_BASE + 0x310, "size": 3, "amo": 4, "data": 7},
    ]
    await wait_idle(env, [fetch, lock])
    env.check(fetch.lines_done == 2 and lock.chk_done == 3,
              f"lines {fetch.lines_done}, checked accesses {lock.chk_done}")
    finish(env)


# -----------------------------------------------------------------------------
# Split-mode fences
# -----------------------------------------------------------------------------

@cocotb.test()
async def split_fence_without_pred_w(dut):
    """A split-mode FENCE without pred.w is answered without waiting for older
    accesses, and one with pred.w waits for every older B."""
    env = BusEnv(dut, seed=97)
    env.set_latency((40, 40), (40, 40))
    await env.start()
    drv = SplitDriver(env, 0)
    drv.start()
    base = DATA_BASE[0] + 0x1800

    drv.queue += [
        {"op": DOP_STORE, "addr": base, "size": 3, "data": 0x1234},
        {"op": DOP_LOAD, "addr": base + 8, "size": 3},
        {"op": DOP_FENCE, "addr": 0, "pred": 0b1110},
        {"op": DOP_STORE, "addr": base + 16, "size": 3, "data": 0x5678},
        {"op": DOP_FENCE, "addr": 0, "pred": 0b0001},
    ]
    await wait_idle(env, [drv])
    fences = [rec for rec in drv.rsp_log if rec["op"] == DOP_FENCE]
    env.check(len(fences) == 2, f"fence responses {drv.rsp_log}")
    if len(fences) == 2:
        early, late = fences
        env.check(early["b_done"] == 0 and early["older_reads"],
                  f"FENCE without pred.w waited for older accesses: {early}")
        env.check(late["b_done"] == 2 and not late["older_reads"],
                  f"FENCE with pred.w passed older accesses: {late}")
    compare_memory(env, [(base, 24)])
    finish(env)


# -----------------------------------------------------------------------------
# Error reports around a mode change
# -----------------------------------------------------------------------------

@cocotb.test()
async def write_error_then_refused_fetch(dut):
    """A split-mode write error and a lockstep fetch refusal right after the
    mode change are both reported. The mode changes only once set 0 is idle,
    as the sequencer does, at each of the first cycles it could, and the
    fetch comes in the first cycle the bus has registered the new mode."""
    env = BusEnv(dut, seed=98)
    env.set_devices([(DEV_BASE, DEV_LIMIT)])
    env.set_errors(ERR_RANGES)
    env.set_latency((3, 3), (6, 6))
    await env.start()
    split = SplitDriver(env, 0)
    split.start()
    for delay in range(4):
        dut.mode_i.value = MODE_SPLIT
        await ClockCycles(dut.clk_i, 4)
        err_addr = ERR_BASE + 8 * delay
        fetch_addr = DEV_BASE + 0x40 * delay
        split.queue.append({"op": DOP_STORE, "addr": err_addr, "size": 3, "data": delay})
        await env.wait_until(lambda: split.stores_accepted == delay + 1, 200, "store taken")
        await env.wait_until(lambda: int(dut.wr_idle_o.value) & int(dut.rd_idle_o.value) & 1,
                             200, "set 0 idle")
        await ClockCycles(dut.clk_i, delay)
        dut.mode_i.value = MODE_DETECT
        await RisingEdge(dut.clk_i)
        env.fetch_req.set(0, FREQ.pack(id=1, addr=fetch_addr))
        env.fetch_valid.set(0, 1)
        await env.wait_until(lambda: int(dut.fetch_ready_o.value) & 1, 50, "fetch taken")
        await RisingEdge(dut.clk_i)
        env.fetch_valid.set(0, 0)
        await ClockCycles(dut.clk_i, 20)
        env.check(env.err_seen == [ERR_BASE + 8 * d for d in range(delay + 1)],
                  f"delay {delay}: write errors {[hex(a) for a in env.err_seen]}")
        env.check(env.fetch_refused == [DEV_BASE + 0x40 * d for d in range(delay + 1)],
                  f"delay {delay}: refusals {[hex(a) for a in env.fetch_refused]}")
    env.check(not env.slaves["m0f_axi"].ar_log, "a refused line reached AXI")
    finish(env)


# -----------------------------------------------------------------------------
# Outputs during reset
# -----------------------------------------------------------------------------

AXI_PAYLOADS = {
    "f": ("arid", "araddr", "arlen", "arsize", "arburst", "arlock", "arcache", "arprot",
          "arqos"),
    "d": ("awid", "awaddr", "awlen", "awsize", "awburst", "awlock", "awcache", "awprot",
          "awqos", "wdata", "wstrb", "wlast", "arid", "araddr", "arlen", "arsize", "arburst",
          "arlock", "arcache", "arprot", "arqos"),
}


def nonzero_in_reset(dut):
    """Data fields of the AXI and response outputs that are not zero."""
    found = []
    for s in range(2):
        for kind, names in AXI_PAYLOADS.items():
            for name in names:
                handle = getattr(dut, f"m{s}{kind}_axi_{name}")
                if not handle.value.is_resolvable or int(handle.value):
                    found.append(f"m{s}{kind}_axi_{name}={handle.value}")
    for name in ("drsp_o", "fetch_rsp_o"):
        value = getattr(dut, name).value
        if not value.is_resolvable or int(value):
            found.append(f"{name}={value}")
    return found


@cocotb.test()
async def payloads_zero_in_reset(dut):
    """Every AXI payload and response data field is zero while reset is held,
    also after traffic has left values in the output registers."""
    env = BusEnv(dut, seed=99)
    env.set_devices([(DEV_BASE, DEV_LIMIT)])
    env.set_backpressure(0.5, 0.3)
    await env.start()
    rng = env.rng
    fetch = [FetchDriver(env, s) for s in range(2)]
    split = [SplitDriver(env, s) for s in range(2)]
    for s in range(2):
        fetch[s].queue = [FETCH_BASE[s] + 64 * rng.randrange(64) for _ in range(10)]
        split[s].queue = random_split_ops(rng, DATA_BASE[s], 60, lrsc=False)
        fetch[s].start()
        split[s].start()
    await ClockCycles(dut.clk_i, 120)
    dut.rst_ni.value = 0
    for drv in fetch + split:
        drv.queue = []
    for cycle in range(4):
        await RisingEdge(dut.clk_i)
        found = nonzero_in_reset(dut)
        env.check(not found, f"reset cycle {cycle}: {found}")
    dut.rst_ni.value = 1
    finish(env)


# -----------------------------------------------------------------------------
# Reads stopped for a rollback
# -----------------------------------------------------------------------------

@cocotb.test()
async def read_stop_drops_unissued_reads(dut):
    """With AR held low, set 0 takes fetches and loads until its registers
    and AR slices are full. From the first cycle of read_stop_i the read
    already presented on each AR completes, and every other one is dropped:
    no further AR, no beat for a dropped line and an error response with
    zero data for a dropped load. Both masters then go idle, and reads flow
    again once read_stop_i falls."""
    env = BusEnv(dut, seed=101)
    dut.mode_i.value = MODE_ROLLBACK
    env.set_backpressure(0.0, 0.0)
    await env.start()
    await RisingEdge(dut.clk_i)
    fetch_log = env.slaves["m0f_axi"].ar_log
    load_log = env.slaves["m0d_axi"].ar_log
    fetches = [{"id": n, "addr": FETCH_BASE[0] + 64 * n} for n in range(4)]
    loads = [{"id": n, "addr": LOCK_LOAD_BASE + 8 * n, "size": 3} for n in range(3)]
    taken_fetches, taken_loads = [], []
    beats, responses = [], []
    stopping = False

    async def cycle():
        await RisingEdge(dut.clk_i)
        if fetches and int(dut.fetch_valid_i.value) & 1 and int(dut.fetch_ready_o.value) & 1:
            taken_fetches.append(fetches.pop(0))
        if loads and int(dut.ld_valid_i.value) and int(dut.ld_ready_o.value):
            taken_loads.append(loads.pop(0))
        rsp = FRSP.unpack(int(dut.fetch_rsp_o.value) & ((1 << FRSP.width) - 1))
        if rsp["valid"]:
            beats.append(rsp)
        rsp = LD_RSP.unpack(dut.ld_rsp_o.value)
        if rsp["valid"]:
            responses.append(rsp)
        offer = not stopping
        env.fetch_valid.set(0, int(offer and bool(fetches)))
        if fetches:
            env.fetch_req.set(0, FREQ.pack(**fetches[0]))
        dut.ld_valid_i.value = int(offer and bool(loads))
        if loads:
            dut.ld_req_i.value = LD_REQ.pack(**loads[0])

    # Fill set 0 with AR held low
    for _ in range(16):
        await cycle()
    env.check(int(dut.m0f_axi_arvalid.value) and int(dut.m0d_axi_arvalid.value),
              "no read presented before the stop")
    env.check(len(taken_fetches) >= 3 and len(taken_loads) == 2,
              f"{len(taken_fetches)} fetches and {len(taken_loads)} loads taken, expected at "
              f"least 3 and exactly 2")

    # Stop, then let AR go
    stopping = True
    dut.read_stop_i.value = 1
    await cycle()
    env.set_backpressure(1.0, 0.0)
    for _ in range(60):
        await cycle()
    env.check(int(dut.rd_idle_o.value) & 1, "set 0 reads not idle while stopped")
    env.check([rec["id"] for rec in fetch_log] == [0], f"fetch ARs {fetch_log}")
    env.check([rec["id"] for rec in load_log] == [0], f"load ARs {load_log}")
    env.check(len(beats) == 8 and all(beat["id"] == 0 and not beat["err"] for beat in beats),
              f"fetch beats {beats}")
    by_id = {rsp["id"]: rsp for rsp in responses}
    env.check(len(responses) == 2 and set(by_id) == {0, 1}, f"load responses {responses}")
    if 1 in by_id:
        env.check(by_id[1]["err"] == 1 and by_id[1]["data"] == 0,
                  f"dropped load answered {by_id[1]}")
    if 0 in by_id:
        env.check(by_id[0]["err"] == 0 and by_id[0]["data"] == env.ref.read(LOCK_LOAD_BASE, 8),
                  f"presented load answered {by_id[0]}")

    # Released
    dut.read_stop_i.value = 0
    stopping = False
    fetches[:] = [{"id": 1, "addr": FETCH_BASE[0] + 0x400}]
    loads[:] = [{"id": 5, "addr": LOCK_LOAD_BASE + 0x40, "size": 3}]
    beats.clear()
    responses.clear()
    for _ in range(60):
        await cycle()
    env.check(len(fetch_log) == 2 and len(load_log) == 2, "reads after the release")
    env.check(len(beats) == 8 and all(beat["id"] == 1 for beat in beats),
              f"fetch beats after the release {beats}")
    env.check([rsp["id"] for rsp in responses] == [5] and not responses[0]["err"],
              f"load responses after the release {responses}")
    finish(env)



# -----------------------------------------------------------------------------
# RREADY while other responses meet load beats
# -----------------------------------------------------------------------------

def read_unit(dut):
    return dut.u_dut.u_data0.u_read


@cocotb.test()
async def rready_held_at_drop_and_responses(dut):
    """RREADY of the data master stays high in the cycle in which the reads
    stop with a load in the AR skid entry while load beats arrive in that
    cycle and the one before (mode 2, eight back-to-back loads, ARREADY low
    about half the time, read data within a few cycles). The stop is raised
    in exactly such cycles, a few times over. Every load is answered once,
    a dropped one with an error. In split mode the same holds while atomic
    responses and fence answers meet load beats on the response port."""
    env = BusEnv(dut, seed=141)
    env.set_backpressure(0.5, 0.0)
    env.set_latency((1, 3), (2, 6))
    dut.mode_i.value = MODE_ROLLBACK
    await env.start()
    read = read_unit(dut)
    rng = env.rng
    hits = 0
    for trial in range(200):
        if hits >= 4:
            break
        loads = [{"id": n, "addr": LOCK_LOAD_BASE + 8 * rng.randrange(64), "size": 3}
                 for n in range(8)]
        taken, answered = [], {}
        stop_left = 0
        armed = True
        for _ in range(150):
            await FallingEdge(dut.clk_i)
            # A load in the skid entry, a load beat at the slice output and a
            # new beat arriving: the stop is raised in this cycle
            if (armed and int(read.ar_skid_valid.value) and int(read.r_load.value)
                    and int(dut.m0d_axi_rvalid.value)):
                hits += 1
                armed = False
                stop_left = 20
            dut.read_stop_i.value = int(stop_left > 0)
            stop_left = max(stop_left - 1, 0)
            dut.ld_valid_i.value = int(bool(loads))
            if loads:
                dut.ld_req_i.value = LD_REQ.pack(**loads[0])
            await ReadOnly()
            if loads and int(dut.ld_ready_o.value):
                taken.append(loads.pop(0))
            rsp = LD_RSP.unpack(dut.ld_rsp_o.value)
            if rsp["valid"]:
                env.check(rsp["id"] not in answered, f"load {rsp['id']} answered twice")
                answered[rsp["id"]] = rsp
            if not loads and not stop_left and len(answered) == len(taken):
                break
        await FallingEdge(dut.clk_i)
        dut.read_stop_i.value = 0
        dut.ld_valid_i.value = 0
        env.check(sorted(answered) == sorted(ld["id"] for ld in taken),
                  f"trial {trial}: answered {sorted(answered)}, taken "
                  f"{[ld['id'] for ld in taken]}")
        for ld in taken:
            rsp = answered.get(ld["id"])
            if rsp is not None and not rsp["err"]:
                env.check(rsp["data"] == env.ref.read(ld["addr"], 8),
                          f"trial {trial}: load {ld['id']} data {rsp['data']:#x}")
            elif rsp is not None:
                env.check(rsp["data"] == 0, f"trial {trial}: dropped load with data")
        await env.wait_until(lambda: int(dut.rd_idle_o.value) & 1, 200, "reads idle")
        await ClockCycles(dut.clk_i, 2)
    env.check(hits >= 4, f"stop with a load in the skid entry and beats arriving: {hits} times")

    # Split mode: atomics and fences answered while older loads return
    dut.mode_i.value = MODE_SPLIT
    env.set_latency((1, 8), (2, 6))
    env.set_backpressure(0.8, 0.0)
    await ClockCycles(dut.clk_i, 4)
    drv = SplitDriver(env, 0)
    drv.start()
    base = DATA_BASE[0] + 0x2000
    met = {"atomic": 0, "fence": 0}
    for group in range(60):
        for _ in range(6):
            drv.queue.append({"op": DOP_LOAD, "addr": base + 8 * rng.randrange(32), "size": 3})
        pick = group % 3
        if pick == 0:
            drv.queue.append({"op": DOP_AMO, "addr": base + 0x100 + 8 * rng.randrange(8),
                              "size": 3, "amo": rng.choice(AMO_ALL), "data": rng.getrandbits(64)})
        elif pick == 1:
            drv.queue.append({"op": DOP_LR, "addr": base + 0x100 + 8 * rng.randrange(8),
                              "size": 3})
        else:
            drv.queue.append({"op": DOP_FENCE, "addr": 0, "pred": 0b0010})
    for _ in range(20000):
        await RisingEdge(dut.clk_i)
        await ReadOnly()
        if int(read.r_load.value):
            met["atomic"] += (int(read.at_rsp_i.value) >> 66) & 1
            met["fence"] += int(read.sp_fence_valid_i.value)
        if not drv.busy():
            break
    await wait_idle(env, [drv])
    env.check(met["atomic"] > 0 and met["fence"] > 0, f"responses meeting a load beat: {met}")
    compare_memory(env, [(base, 0x140)])
    env.check(not env.rready_low, f"RREADY low in {len(env.rready_low)} cycles")
    finish(env)


# -----------------------------------------------------------------------------
# Reservation at a rollback
# -----------------------------------------------------------------------------

async def stop_for(dut, cycles):
    await FallingEdge(dut.clk_i)
    dut.read_stop_i.value = 1
    await ClockCycles(dut.clk_i, cycles, rising=False)
    dut.read_stop_i.value = 0


@cocotb.test()
async def rollback_clears_reservation(dut):
    """A rollback clears the reservation of set 0 (Interface, section 6.3).
    An SC to the address of an LR that completed before the rollback, or
    whose read was on AXI when it started, fails without an AXI access."""
    env = BusEnv(dut, seed=151)
    env.set_latency((20, 20), (2, 6))
    dut.mode_i.value = MODE_ROLLBACK
    await env.start()
    slave = env.slaves["m0d_axi"]
    lock = LockDriver(env)
    lock.start()
    addr = LOCK_CHK_BASE + 0x300

    # LR completed before the rollback
    lock.chks.append({"op": CHK_LR, "addr": addr, "size": 3})
    await wait_idle(env, [lock])
    await stop_for(dut, 20)
    lock.resv = None
    slave.aw_log.clear()
    lock.chks.append({"op": CHK_SC, "addr": addr, "size": 3, "data": 0x7171})
    await wait_idle(env, [lock])
    env.check(lock.chk_done == 2, f"checked accesses {lock.chk_done}")
    env.check(not slave.aw_log, f"SC after a rollback wrote {slave.aw_log}")

    # LR whose read is on AXI when the rollback starts and returns during it
    lock.chks.append({"op": CHK_LR, "addr": addr + 8, "size": 3})
    await env.wait_until(lambda: int(dut.m0d_axi_arvalid.value) and
                         int(dut.m0d_axi_arid.value) == 8, 200, "LR on AR")
    await stop_for(dut, 40)
    env.check(lock.chk_done == 3, f"LR not answered across the rollback: {lock.chk_done} done")
    lock.resv = None
    lock.chks.append({"op": CHK_SC, "addr": addr + 8, "size": 3, "data": 0x7272})
    await wait_idle(env, [lock])
    env.check(lock.chk_done == 4, f"checked accesses {lock.chk_done}")
    env.check(not slave.aw_log, f"SC after a rollback wrote {slave.aw_log}")

    # A new LR after the rollback reserves again
    lock.chks += [{"op": CHK_LR, "addr": addr + 16, "size": 3},
                  {"op": CHK_SC, "addr": addr + 16, "size": 3, "data": 0x7373}]
    await wait_idle(env, [lock])
    env.check(len(slave.aw_log) == 1 and slave.aw_log[0]["lock"] == 1,
              f"SC after a new LR: {slave.aw_log}")
    compare_memory(env, [(addr, 24)])
    finish(env)


# -----------------------------------------------------------------------------
# Checked accesses at the read stop
# -----------------------------------------------------------------------------

async def checked_at_stop(env, chk, offset, hold, block_ar=False, excl_fail=0):
    """Hands one checked access to set 0 in cycle h and raises read_stop_i
    in cycle h + offset for hold cycles. With block_ar, a load waits on AR
    with ARREADY low from before the hand-over until after the stop.
    Returns the samples of every cycle from h on, with rel = cycle - h."""
    dut = env.dut
    slave = env.slaves["m0d_axi"]
    slave.excl_fail_next = excl_fail
    if block_ar:
        slave.ar_ready_prob = 0.0
        while True:
            await FallingEdge(dut.clk_i)
            dut.ld_req_i.value = LD_REQ.pack(id=3, addr=LOCK_LOAD_BASE + 0x80, size=3)
            dut.ld_valid_i.value = 1
            await ReadOnly()
            if int(dut.ld_ready_o.value):
                break
        await FallingEdge(dut.clk_i)
        dut.ld_valid_i.value = 0
        await ClockCycles(dut.clk_i, 2)
    samples = []
    taken = None
    for cycle in range(300):
        await FallingEdge(dut.clk_i)
        if taken is None:
            dut.chk_req_i.value = CHK_REQ.pack(op=chk["op"], addr=chk["addr"], size=chk["size"],
                                               data=chk.get("data", 0), amo=chk.get("amo", 0))
            dut.chk_valid_i.value = 1
            rel = None
        else:
            dut.chk_valid_i.value = 0
            rel = cycle - taken
            dut.read_stop_i.value = int(offset <= rel < offset + hold)
            if block_ar and rel == offset + hold + 2:
                slave.ar_ready_prob = 1.0
            if rel > offset + hold + 60:
                break
        await ReadOnly()
        if taken is None and int(dut.chk_ready_o.value):
            taken = cycle
            rel = 0
        if rel is not None:
            samples.append({"rel": rel,
                            "arvalid": int(dut.m0d_axi_arvalid.value),
                            "arid": int(dut.m0d_axi_arid.value),
                            "awvalid": int(dut.m0d_axi_awvalid.value),
                            "awid": int(dut.m0d_axi_awid.value),
                            "stop": int(dut.read_stop_i.value),
                            "drop": int(dut.chk_drop_o.value),
                            "rsp": CHK_RSP.unpack(dut.chk_rsp_o.value),
                            "ld_rsp": LD_RSP.unpack(dut.ld_rsp_o.value)})
    await FallingEdge(dut.clk_i)
    dut.read_stop_i.value = 0
    slave.ar_ready_prob = 1.0
    return samples


@cocotb.test()
async def read_stop_drops_unread_checked_access(dut):
    """A device load, AMO or LR handed to set 0 just before detection starts
    no read on AXI after the detection cycle (Interface, sections 5.7 and
    5.8). Taken in cycle h, its read is on AR from h + 3 at the earliest.
    A stop in cycle h + 1 or h + 2, or while the read waits behind a load
    on AR, drops the access: no AR, no response and one chk_drop_o pulse in
    the cycle after the stop. A stop from h + 3 on, with the read on AR,
    lets the access run to its end, and an AMO whose exclusive write is
    refused repeats its read during the stop. The stop lasts 30 cycles in
    mode 2, as in a rollback, and one cycle in mode 1, as at an escalation."""
    env = BusEnv(dut, seed=161)
    env.set_devices([(DEV_BASE, DEV_LIMIT)])
    env.set_latency((3, 6), (3, 6))
    await env.start()
    rng = env.rng
    slave = env.slaves["m0d_axi"]

    def make_chk(op):
        if op == CHK_DEV_LOAD:
            return {"op": op, "addr": DEV_BASE + 8 * rng.randrange(16), "size": 3}
        chk = {"op": op, "addr": LOCK_CHK_BASE + 0x400 + 8 * rng.randrange(16), "size": 3}
        if op == CHK_AMO:
            chk.update(amo=AMO_ALL[1], data=rng.getrandbits(32))
        return chk

    for mode, hold in ((MODE_ROLLBACK, 30), (MODE_DETECT, 1)):
        dut.mode_i.value = mode
        await ClockCycles(dut.clk_i, 3)
        cases = []
        for op in (CHK_DEV_LOAD, CHK_AMO, CHK_LR):
            cases += [(op, offset, False, 0) for offset in (1, 2, 3, 4)]
            cases.append((op, 6, True, 0))
        cases.append((CHK_AMO, 4, False, 1))
        for op, offset, block_ar, excl_fail in cases:
            name = f"mode {mode} op {op} stop at h+{offset}, AR blocked {block_ar}"
            chk = make_chk(op)
            old = env.ref.read(chk["addr"], 8)
            reads_before = len([r for r in slave.ar_log if r["id"] == 8])
            samples = await checked_at_stop(env, chk, offset, hold, block_ar, excl_fail)
            stop = next((s["rel"] for s in samples if s["stop"]), None)
            first_ar = next((s["rel"] for s in samples if s["arvalid"] and s["arid"] == 8), None)
            drops = [s["rel"] for s in samples if s["drop"]]
            rsps = [s["rsp"] for s in samples if s["rsp"]["valid"]]
            env.check(stop == offset, f"{name}: stop at h+{stop}")
            if offset < 3 or block_ar:
                env.check(first_ar is None, f"{name}: atomic AR at h+{first_ar} after the stop")
                env.check(drops == [offset + 1], f"{name}: chk_drop_o at {drops}")
                env.check(not rsps, f"{name}: answered {rsps}")
                env.check(env.mem.read(chk["addr"], 8) == old, f"{name}: memory changed")
            else:
                env.check(first_ar is not None and first_ar <= offset,
                          f"{name}: atomic AR first at h+{first_ar}")
                env.check(not drops, f"{name}: chk_drop_o at {drops}")
                env.check(len(rsps) == 1, f"{name}: {len(rsps)} responses")
                if rsps:
                    env.check(rsps[0]["data"] == old and not rsps[0]["err"],
                              f"{name}: response {rsps[0]}, expected data {old:#x}")
                if op == CHK_AMO:
                    env.ref.write(chk["addr"], 8, amo_result(chk["amo"], old, chk["data"], 3))
                    env.check(bool(rsps) and rsps[0]["wrote"] == 1, f"{name}: AMO not written")
                    reads = len([r for r in slave.ar_log if r["id"] == 8]) - reads_before
                    env.check(reads == 1 + excl_fail, f"{name}: {reads} atomic reads")
            if block_ar:
                loads = [s["ld_rsp"] for s in samples if s["ld_rsp"]["valid"]]
                env.check(len(loads) == 1 and not loads[0]["err"],
                          f"{name}: the load on AR answered {loads}")
            await env.wait_until(lambda: int(dut.rd_idle_o.value) == 3 and
                                 int(dut.wr_idle_o.value) == 3, 400, "bus idle")
            await ClockCycles(dut.clk_i, 3)
    compare_memory(env, [(LOCK_CHK_BASE + 0x400, 128)])
    finish(env)


async def plain_burst_without_data(env, addr):
    """Hands a one-beat lockstep burst to set 0 and holds back its beat, so
    its address goes ahead and an atomic address waits behind its data."""
    dut = env.dut
    while True:
        await FallingEdge(dut.clk_i)
        dut.wr_burst_i.value = WR_BURST.pack(addr=addr, beats_m1=0, size=3, device=0, epoch=0)
        dut.wr_burst_valid_i.value = 1
        await ReadOnly()
        if int(dut.wr_burst_ready_o.value):
            break
    await FallingEdge(dut.clk_i)
    dut.wr_burst_valid_i.value = 0
    await ClockCycles(dut.clk_i, 4)


async def beat_after_stop(env, data):
    """Sends the held beat once read_stop_i has risen and fallen again."""
    dut = env.dut
    seen = False
    while True:
        await RisingEdge(dut.clk_i)
        if int(dut.read_stop_i.value):
            seen = True
        elif seen:
            break
    while True:
        await FallingEdge(dut.clk_i)
        dut.wr_beat_i.value = WR_BEAT.pack(data=data, strb=0xFF, last=1)
        dut.wr_beat_valid_i.value = 1
        await ReadOnly()
        if int(dut.wr_beat_ready_o.value):
            break
    await FallingEdge(dut.clk_i)
    dut.wr_beat_valid_i.value = 0


@cocotb.test()
async def read_stop_drops_unwritten_sc(dut):
    """An SC handed to set 0 just before detection, with its reservation
    held, writes on AXI after the detection cycle only when its address had
    entered the AW slice (Interface, sections 5.7 and 9.2). Taken in cycle
    h, its address enters the slice in h + 2 at the earliest and is on AW in
    h + 3. A stop in cycle h + 1 or h + 2, or while the address waits behind
    the data of a plain burst, drops the SC: no AW, no response, memory
    unchanged and one chk_drop_o pulse in the cycle after the stop. A stop
    from h + 3 on lets the write finish, and the SC is answered 0 with wrote
    set, or 1 with wrote clear when the slave refuses the exclusive write.
    The stop lasts 30 cycles in mode 2 and one cycle in mode 1."""
    env = BusEnv(dut, seed=171)
    env.set_latency((3, 6), (3, 6))
    await env.start()
    slave = env.slaves["m0d_axi"]
    base = LOCK_CHK_BASE + 0x600

    for mode, hold in ((MODE_ROLLBACK, 30), (MODE_DETECT, 1)):
        dut.mode_i.value = mode
        await ClockCycles(dut.clk_i, 3)
        cases = [(offset, False, 0) for offset in (1, 2, 3, 4)]
        cases += [(6, True, 0), (3, False, 1)]
        for number, (offset, behind, excl_fail) in enumerate(cases):
            addr = base + 0x40 * mode + 8 * number
            data = env.rng.getrandbits(64)
            name = f"mode {mode} SC stop at h+{offset}, behind a burst {behind}, " \
                   f"refused {excl_fail}"

            lr = await checked_at_stop(env, {"op": CHK_LR, "addr": addr, "size": 3}, 0, 0)
            lr_rsps = [s["rsp"] for s in lr if s["rsp"]["valid"]]
            env.check(len(lr_rsps) == 1 and lr_rsps[0]["data"] == env.ref.read(addr, 8),
                      f"{name}: LR answered {lr_rsps}")
            old = env.ref.read(addr, 8)

            if behind:
                await plain_burst_without_data(env, LOCK_WRITE_BASE + 0x40)
                env.ref.write(LOCK_WRITE_BASE + 0x40, 8, 0x5A5A)
                cocotb.start_soon(beat_after_stop(env, 0x5A5A))
            writes_before = len([w for w in slave.aw_log if w["id"] == 8])
            sc = {"op": CHK_SC, "addr": addr, "size": 3, "data": data}
            samples = await checked_at_stop(env, sc, offset, hold, excl_fail=excl_fail)
            stop = next((s["rel"] for s in samples if s["stop"]), None)
            first_aw = next((s["rel"] for s in samples if s["awvalid"] and s["awid"] == 8), None)
            drops = [s["rel"] for s in samples if s["drop"]]
            rsps = [s["rsp"] for s in samples if s["rsp"]["valid"]]
            writes = len([w for w in slave.aw_log if w["id"] == 8]) - writes_before
            env.check(stop == offset, f"{name}: stop at h+{stop}")
            if offset < 3 or behind:
                env.check(first_aw is None, f"{name}: atomic AW at h+{first_aw} after the stop")
                env.check(writes == 0, f"{name}: {writes} atomic writes")
                env.check(drops == [offset + 1], f"{name}: chk_drop_o at {drops}")
                env.check(not rsps, f"{name}: answered {rsps}")
                env.check(env.mem.read(addr, 8) == old, f"{name}: memory changed")
            else:
                env.check(first_aw is not None and first_aw <= offset,
                          f"{name}: atomic AW first at h+{first_aw}")
                env.check(writes == 1, f"{name}: {writes} atomic writes")
                env.check(not drops, f"{name}: chk_drop_o at {drops}")
                env.check(len(rsps) == 1, f"{name}: {len(rsps)} responses")
                if rsps:
                    env.check(rsps[0]["data"] == excl_fail and not rsps[0]["err"] and
                              rsps[0]["wrote"] == 1 - excl_fail, f"{name}: response {rsps[0]}")
                if not excl_fail:
                    env.ref.write(addr, 8, data)
            await env.wait_until(lambda: int(dut.rd_idle_o.value) == 3 and
                                 int(dut.wr_idle_o.value) == 3, 400, "bus idle")
            await ClockCycles(dut.clk_i, 3)
    compare_memory(env, [(base + 0x40, 0x80), (LOCK_WRITE_BASE + 0x40, 8)])
    finish(env)
