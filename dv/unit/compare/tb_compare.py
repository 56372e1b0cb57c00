# =============================================================================
# tb_compare.py
# Compare unit: field verdicts, store count, self-test
# =============================================================================

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge

# -----------------------------------------------------------------------------
# Field layouts, most significant field first
# -----------------------------------------------------------------------------

DREQ_FIELDS = [("op", 3), ("id", 3), ("addr", 40), ("size", 2), ("data", 64), ("amo", 4),
               ("aq", 1), ("rl", 1), ("pred", 4), ("succ", 4), ("pc", 64)]
FREQ_FIELDS = [("id", 2), ("addr", 40)]

OP_LOAD, OP_STORE, OP_AMO, OP_LR, OP_SC, OP_FENCE, OP_FENCE_I = range(7)
MODE_SPLIT, MODE_DETECT = 0, 1
ERR_REQ_FETCH, ERR_REQ_DATA, ERR_SELFTEST = 1, 2, 6
FIELD_CODE = {"valid": 1, "op": 2, "id": 3, "addr": 4, "size": 5, "data": 6, "amo": 7,
              "aq": 8, "rl": 8, "pred": 8, "succ": 8, "pc": 9,
              "fvalid": 10, "fid": 11, "faddr": 12}
DREQ_PRIORITY = ["op", "id", "addr", "size", "data", "amo", "order", "pc"]

# kun_err_t: valid, cause[4], field[4], epoch[4], addr[40]
ERR_ADDR_W = 40


def pack(fields, values):
    word = 0
    for name, width in fields:
        word = (word << width) | (values[name] & ((1 << width) - 1))
    return word


def random_dreq(rng, op=None):
    values = {name: rng.getrandbits(width) for name, width in DREQ_FIELDS}
    values["op"] = rng.choice([OP_LOAD, OP_STORE, OP_AMO, OP_FENCE]) if op is None else op
    return values


def unpack_err(word):
    addr = word & ((1 << ERR_ADDR_W) - 1)
    word >>= ERR_ADDR_W + 4
    field = word & 0xF
    word >>= 4
    cause = word & 0xF
    valid = word >> 4
    return valid, cause, field, addr


class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.errors = []
        self.drain_ok = 0

    async def start(self, mode=MODE_DETECT):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk_i, 2, unit="ns").start())
        for name in ("flush_i", "count_load_i", "target_i", "lead_dreq_valid_i", "lead_dreq_i",
                     "lead_dreq_device_i", "trail_dreq_valid_i", "trail_dreq_i",
                     "lead_freq_valid_i", "lead_freq_i", "trail_freq_valid_i", "trail_freq_i",
                     "selftest_start_i"):
            getattr(dut, name).value = 0
        dut.mode_i.value = mode
        dut.rst_ni.value = 0
        await ClockCycles(dut.clk_i, 3)
        dut.rst_ni.value = 1
        cocotb.start_soon(self.monitor())

    async def monitor(self):
        while True:
            await RisingEdge(self.dut.clk_i)
            await ReadOnly()
            valid, cause, field, addr = unpack_err(int(self.dut.err_o.value))
            if valid:
                self.errors.append((cause, field, addr))
            if int(self.dut.drain_ok_o.value):
                self.drain_ok += 1

    async def idle(self, cycles):
        dut = self.dut
        await FallingEdge(dut.clk_i)
        dut.lead_dreq_valid_i.value = 0
        dut.trail_dreq_valid_i.value = 0
        dut.lead_freq_valid_i.value = 0
        dut.trail_freq_valid_i.value = 0
        await ClockCycles(dut.clk_i, cycles)

    async def present(self, lead, trail, lead_device=0, lead_fetch=None, trail_fetch=None):
        dut = self.dut
        await FallingEdge(dut.clk_i)
        dut.lead_dreq_valid_i.value = lead is not None
        dut.trail_dreq_valid_i.value = trail is not None
        dut.lead_dreq_i.value = pack(DREQ_FIELDS, lead) if lead else 0
        dut.trail_dreq_i.value = pack(DREQ_FIELDS, trail) if trail else 0
        dut.lead_dreq_device_i.value = lead_device
        dut.lead_freq_valid_i.value = lead_fetch is not None
        dut.trail_freq_valid_i.value = trail_fetch is not None
        dut.lead_freq_i.value = pack(FREQ_FIELDS, lead_fetch) if lead_fetch else 0
        dut.trail_freq_i.value = pack(FREQ_FIELDS, trail_fetch) if trail_fetch else 0


# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------

@cocotb.test()
async def equal_streams_count_stores(dut):
    """Equal requests raise nothing, count stores and release drain points."""
    rng = random.Random(1)
    bench = Bench(dut)
    await bench.start()
    stores = drains = 0
    for _ in range(400):
        if rng.random() < 0.3:
            await bench.present(None, None)
            continue
        req = random_dreq(rng)
        device = int(req["op"] == OP_LOAD and rng.random() < 0.3)
        stores += req["op"] == OP_STORE
        drains += req["op"] in (OP_AMO, OP_FENCE) or device == 1
        fetch = {"id": rng.getrandbits(2), "addr": rng.getrandbits(40)} if rng.random() < 0.5 else None
        await bench.present(req, dict(req), device, fetch, dict(fetch) if fetch else None)
    await bench.idle(6)
    assert bench.errors == [], bench.errors
    assert int(dut.store_seq_o.value) == stores
    assert bench.drain_ok == drains


@cocotb.test()
async def each_field_reported(dut):
    """A one-bit difference in each field is reported with that field."""
    rng = random.Random(2)
    bench = Bench(dut)
    await bench.start()
    for name, width in DREQ_FIELDS:
        lead = random_dreq(rng, op=OP_LOAD)
        trail = dict(lead)
        trail[name] ^= 1 << rng.randrange(width)
        bench.errors.clear()
        await bench.present(lead, trail)
        await bench.idle(5)
        assert bench.errors, f"difference in {name} not reported"
        cause, field, addr = bench.errors[0]
        assert cause == ERR_REQ_DATA and field == FIELD_CODE[name], (name, cause, field)
        assert addr == lead["addr"]
    # valid alone
    bench.errors.clear()
    await bench.present(random_dreq(rng), None)
    await bench.idle(5)
    assert bench.errors and bench.errors[0][:2] == (ERR_REQ_DATA, FIELD_CODE["valid"])
    # fetch fields
    for name, code in (("id", "fid"), ("addr", "faddr")):
        lead = {"id": rng.getrandbits(2), "addr": rng.getrandbits(40)}
        trail = dict(lead)
        trail[name] ^= 1
        bench.errors.clear()
        await bench.present(None, None, 0, lead, trail)
        await bench.idle(5)
        assert bench.errors and bench.errors[0][:2] == (ERR_REQ_FETCH, FIELD_CODE[code]), bench.errors
    bench.errors.clear()
    await bench.present(None, None, 0, {"id": 1, "addr": 64}, None)
    await bench.idle(5)
    assert bench.errors and bench.errors[0][:2] == (ERR_REQ_FETCH, FIELD_CODE["fvalid"])


@cocotb.test()
async def selftest_passes_around_traffic(dut):
    """The self-test completes on idle cycles without disturbing equal traffic."""
    rng = random.Random(3)
    bench = Bench(dut)
    await bench.start()
    await FallingEdge(dut.clk_i)
    dut.selftest_start_i.value = 1
    await FallingEdge(dut.clk_i)
    dut.selftest_start_i.value = 0
    cycles = 0
    while True:
        if rng.random() < 0.25:
            req = random_dreq(rng, op=OP_LOAD)
            await bench.present(req, dict(req))
        else:
            await bench.present(None, None)
        cycles += 1
        await ReadOnly()
        if not int(dut.selftest_busy_o.value):
            break
        assert cycles < 5000, "self-test did not finish"
    await bench.idle(4)
    assert int(dut.selftest_fail_o.value) == 0
    assert bench.errors == [], bench.errors


@cocotb.test()
async def split_mode_silent(dut):
    """Nothing is compared in split mode, while the self-test still runs."""
    rng = random.Random(4)
    bench = Bench(dut)
    await bench.start(mode=MODE_SPLIT)
    for _ in range(50):
        await bench.present(random_dreq(rng), random_dreq(rng))
    await bench.idle(5)
    assert bench.errors == []
    await FallingEdge(dut.clk_i)
    dut.selftest_start_i.value = 1
    await FallingEdge(dut.clk_i)
    dut.selftest_start_i.value = 0
    await ClockCycles(dut.clk_i, 2000)
    assert int(dut.selftest_busy_o.value) == 0
    assert int(dut.selftest_fail_o.value) == 0
    assert bench.errors == []


@cocotb.test()
async def count_load_sets_store_count(dut):
    """A count load takes the target's start store count."""
    rng = random.Random(5)
    bench = Bench(dut)
    await bench.start()
    await FallingEdge(dut.clk_i)
    dut.target_i.value = 1234
    dut.count_load_i.value = 1
    await FallingEdge(dut.clk_i)
    dut.count_load_i.value = 0
    req = random_dreq(rng, op=OP_STORE)
    await bench.present(req, dict(req))
    await bench.idle(5)
    assert int(dut.store_seq_o.value) == 1235


@cocotb.test()
async def stuck_comparator_fails_selftest(dut):
    """A comparator whose field differences stick at equal fails the self-test."""
    bench = Bench(dut)
    await bench.start()
    await FallingEdge(dut.clk_i)
    dut.selftest_start_i.value = 1
    await FallingEdge(dut.clk_i)
    dut.selftest_start_i.value = 0
    # The fault is injected from the testbench: the registered differences
    # are overwritten in the middle of every cycle.
    for _ in range(1500):
        await FallingEdge(dut.clk_i)
        dut.diff_q.value = 0
        if not int(dut.selftest_busy_o.value):
            break
    await bench.idle(4)
    assert int(dut.selftest_fail_o.value) == 1
    assert bench.errors and bench.errors[0][0] == ERR_SELFTEST, bench.errors


@cocotb.test()
async def flush_leaves_no_verdict(dut):
    """A flush up to two cycles after a request pair is presented drops its
    mismatch, drain-point release and store count. A flush in the cycle the
    verdict is already registered does not hide it."""
    rng = random.Random(6)
    bench = Bench(dut)
    await bench.start()
    for kind, op in (("diff", OP_LOAD), ("store", OP_STORE), ("drain", OP_AMO)):
        for delay in range(4):
            seq = int(dut.store_seq_o.value)
            bench.errors.clear()
            bench.drain_ok = 0
            lead = random_dreq(rng, op=op)
            trail = dict(lead)
            if kind == "diff":
                trail["data"] ^= 1 << rng.randrange(64)
            await bench.present(lead, trail)
            for _ in range(delay):
                await bench.present(None, None)
            dut.flush_i.value = 1
            await FallingEdge(dut.clk_i)
            dut.flush_i.value = 0
            dut.lead_dreq_valid_i.value = 0
            dut.trail_dreq_valid_i.value = 0
            await bench.idle(5)
            seen = {"diff": len(bench.errors), "store": int(dut.store_seq_o.value) - seq,
                    "drain": bench.drain_ok}[kind]
            expected = int(delay == 3)
            assert seen == expected, (kind, delay, seen, bench.errors)
            if kind != "diff":
                assert bench.errors == [], (kind, delay, bench.errors)


@cocotb.test()
async def count_load_after_flush(dut):
    """The store count restarts at the target after a flush with stores in
    the pipeline, and counts the re-executed stores from there."""
    rng = random.Random(7)
    bench = Bench(dut)
    await bench.start()
    for _ in range(5):
        req = random_dreq(rng, op=OP_STORE)
        await bench.present(req, dict(req))
    for gap in (0, 1, 3):
        req = random_dreq(rng, op=OP_STORE)
        await bench.present(req, dict(req))
        dut.flush_i.value = 1
        dut.count_load_i.value = int(gap == 0)
        dut.target_i.value = 300 + gap
        await bench.present(None, None)
        dut.flush_i.value = 0
        dut.count_load_i.value = 0
        for cycle in range(1, gap + 1):
            dut.count_load_i.value = int(cycle == gap)
            await FallingEdge(dut.clk_i)
            dut.count_load_i.value = 0
        await bench.idle(4)
        assert int(dut.store_seq_o.value) == 300 + gap, (gap, int(dut.store_seq_o.value))
        for _ in range(3):
            req = random_dreq(rng, op=OP_STORE)
            await bench.present(req, dict(req))
        await bench.idle(4)
        assert int(dut.store_seq_o.value) == 303 + gap
    assert bench.errors == []


async def start_selftest(dut):
    await FallingEdge(dut.clk_i)
    dut.selftest_start_i.value = 1
    await FallingEdge(dut.clk_i)
    dut.selftest_start_i.value = 0


@cocotb.test()
async def selftest_after_escalation_checks_every_step(dut):
    """With the flush held high, as after an escalation, a self-test still
    checks its verdicts: a healthy comparator passes and a stuck one fails."""
    bench = Bench(dut)
    await bench.start()
    await FallingEdge(dut.clk_i)
    dut.flush_i.value = 1
    await start_selftest(dut)
    for _ in range(1500):
        await FallingEdge(dut.clk_i)
        if not int(dut.selftest_busy_o.value):
            break
    assert not int(dut.selftest_busy_o.value), "self-test did not finish"
    assert int(dut.selftest_fail_o.value) == 0
    assert bench.errors == [], bench.errors

    await start_selftest(dut)
    for _ in range(1500):
        await FallingEdge(dut.clk_i)
        dut.diff_q.value = 0
        if not int(dut.selftest_busy_o.value):
            break
    await bench.idle(4)
    assert int(dut.selftest_fail_o.value) == 1, "stuck comparator passed the self-test"
    assert bench.errors and bench.errors[0][0] == ERR_SELFTEST, bench.errors


@cocotb.test()
async def selftest_step_kept_through_squash(dut):
    """A flush of one to four cycles in the middle of a self-test, as in a
    rollback's squash, drops no step. The comparator is made to fail only in
    the verdicts of the steps that the flush meets, so a dropped step shows
    as a pass."""
    bench = Bench(dut)
    await bench.start()
    dropped = []
    for length in range(1, 5):
        await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 0
        await ClockCycles(dut.clk_i, 2)
        dut.rst_ni.value = 1
        bench.errors.clear()
        await start_selftest(dut)
        await ClockCycles(dut.clk_i, 20 + 7 * length)

        # The flush is high at `length` clock edges. The verdicts that the
        # old unit dropped are those of the next length + 1 cycles.
        await FallingEdge(dut.clk_i)
        dut.flush_i.value = 1
        for cycle in range(length + 1):
            await FallingEdge(dut.clk_i)
            if cycle == length - 1:
                dut.flush_i.value = 0
            dut.diff_q.value = 0
        for _ in range(1500):
            await FallingEdge(dut.clk_i)
            if not int(dut.selftest_busy_o.value):
                break
        await bench.idle(4)
        if not (int(dut.selftest_fail_o.value) == 1 and bench.errors
                and bench.errors[0][0] == ERR_SELFTEST):
            dropped.append(length)
    assert dropped == [], f"steps dropped by flushes of {dropped} cycles"


async def drive_stale_lead(dut, dreq, fetch):
    """Leaves the leading port fields at old values with valid low."""
    await FallingEdge(dut.clk_i)
    dut.lead_dreq_i.value = pack(DREQ_FIELDS, dreq)
    dut.lead_freq_i.value = pack(FREQ_FIELDS, fetch)


@cocotb.test()
async def error_address_of_mismatched_request(dut):
    """ERR_ADDR takes the fetch address for a fetch cause and the data
    address for a data cause, from the valid side when only one is valid."""
    rng = random.Random(8)
    bench = Bench(dut)
    await bench.start()
    wrong = []

    def fetch():
        return {"id": rng.getrandbits(2), "addr": rng.getrandbits(40)}

    async def check(expected_cause, expected_field, expected_addr, label):
        await bench.idle(5)
        expected = [(expected_cause, expected_field, expected_addr)]
        if bench.errors != expected:
            wrong.append((label, [(c, f, hex(a)) for c, f, a in bench.errors], hex(expected_addr)))
        bench.errors.clear()

    # Fetch address differs beside an equal data pair
    req = random_dreq(rng, op=OP_LOAD)
    lead_fetch = fetch()
    trail_fetch = dict(lead_fetch, addr=lead_fetch["addr"] ^ 0x40)
    await bench.present(req, dict(req), 0, lead_fetch, trail_fetch)
    await check(ERR_REQ_FETCH, FIELD_CODE["faddr"], lead_fetch["addr"], "fetch beside data")

    # Fetch id differs beside an equal data pair
    req = random_dreq(rng, op=OP_STORE)
    lead_fetch = fetch()
    trail_fetch = dict(lead_fetch, id=lead_fetch["id"] ^ 1)
    await bench.present(req, dict(req), 0, lead_fetch, trail_fetch)
    await check(ERR_REQ_FETCH, FIELD_CODE["fid"], lead_fetch["addr"], "fetch id beside data")

    # Data differs beside an equal fetch pair
    lead = random_dreq(rng, op=OP_STORE)
    trail = dict(lead, data=lead["data"] ^ 1)
    lead_fetch = fetch()
    await bench.present(lead, trail, 0, lead_fetch, dict(lead_fetch))
    await check(ERR_REQ_DATA, FIELD_CODE["data"], lead["addr"], "data beside fetch")

    # Trailing data request alone, stale leading port fields
    await drive_stale_lead(dut, random_dreq(rng), fetch())
    trail = random_dreq(rng, op=OP_LOAD)
    await FallingEdge(dut.clk_i)
    dut.trail_dreq_valid_i.value = 1
    dut.trail_dreq_i.value = pack(DREQ_FIELDS, trail)
    await check(ERR_REQ_DATA, FIELD_CODE["valid"], trail["addr"], "trailing data alone")

    # Trailing fetch alone, stale leading port fields
    await drive_stale_lead(dut, random_dreq(rng), fetch())
    trail_fetch = fetch()
    await FallingEdge(dut.clk_i)
    dut.trail_freq_valid_i.value = 1
    dut.trail_freq_i.value = pack(FREQ_FIELDS, trail_fetch)
    await check(ERR_REQ_FETCH, FIELD_CODE["fvalid"], trail_fetch["addr"], "trailing fetch alone")

    # Trailing fetch alone beside an equal data pair
    req = random_dreq(rng, op=OP_LOAD)
    trail_fetch = fetch()
    await bench.present(req, dict(req), 0, None, trail_fetch)
    await check(ERR_REQ_FETCH, FIELD_CODE["fvalid"], trail_fetch["addr"],
                "trailing fetch beside data")

    # Leading data request alone beside an equal fetch pair
    lead = random_dreq(rng, op=OP_LOAD)
    lead_fetch = fetch()
    await bench.present(lead, None, 0, lead_fetch, dict(lead_fetch))
    await check(ERR_REQ_DATA, FIELD_CODE["valid"], lead["addr"], "leading data alone")
    assert wrong == [], "; ".join(str(item) for item in wrong)
