# =============================================================================
# tb_signature.py
# Signature unit: CRC values, epoch pairing, mismatch, watchdog, count order
# =============================================================================

import random
import sys
from collections import deque
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge

sys.path.insert(0, str(Path(__file__).resolve().parents[2]))
from tb.kun_types import Array, Struct  # noqa: E402

# -----------------------------------------------------------------------------
# Layouts and reference CRC
# -----------------------------------------------------------------------------

CAUSE = Struct("kun_cause_t", [("intr", 1), ("code", 5)])
REC = Struct("kun_rec_t", [("valid", 1), ("last", 1), ("store", 1), ("device", 1), ("pc", 64),
                           ("next_pc", 64), ("insn", 32), ("dest", 2), ("dest_idx", 12),
                           ("shadow_hit", 1), ("shadow_idx", 7), ("wdata", 64), ("trap", 1),
                           ("cause", CAUSE)])
LANES = Array("kun_rec_lanes_t", REC, 2)
EPOCH = Struct("kun_epoch_t", [("wrap", 1), ("slot", 3)])
BOUNDARY = Struct("kun_boundary_t", [("valid", 1), ("trigger", 3), ("epoch", EPOCH), ("count", 64),
                                     ("start_pc", 64), ("store_seq", 32)])
TARGET = Struct("kun_target_t", [("valid", 1), ("epoch", EPOCH), ("count", 64), ("start_pc", 64),
                                 ("store_seq", 32)])
RESULT = Struct("kun_sig_result_t", [("valid", 1), ("epoch", EPOCH), ("match", 1)])
ERR = Struct("kun_err_t", [("valid", 1), ("cause", 4), ("field", 4), ("epoch", EPOCH), ("addr", 40)])
IMAGE = [("last", 1), ("store", 1), ("pc", 64), ("next_pc", 64), ("insn", 32), ("dest", 2),
         ("dest_idx", 12), ("wdata", 64), ("trap", 1)]
WATCHDOG_LOW = 665
MODE_SPLIT, MODE_LOCKSTEP = 0, 1
ERR_CRC, ERR_WATCHDOG = 3, 4
POLY = 0x42F0E1EBA9EA3693
MASK = (1 << 64) - 1


def image_bits(rec):
    bits = []
    for name, width in IMAGE:
        value = rec[name]
        bits += [(value >> i) & 1 for i in reversed(range(width))]
    cause = (rec["cause"]["intr"] << 5) | rec["cause"]["code"]
    bits += [(cause >> i) & 1 for i in reversed(range(6))]
    return bits


def crc_fold(crc, rec):
    for bit in image_bits(rec):
        feedback = (crc >> 63) ^ bit
        crc = (crc << 1) & MASK
        if feedback:
            crc ^= POLY
    return crc


def random_record(rng, last=True):
    return {"valid": 1, "last": int(last), "store": rng.getrandbits(1), "pc": rng.getrandbits(64),
            "next_pc": rng.getrandbits(64), "insn": rng.getrandbits(32), "dest": rng.getrandbits(2),
            "dest_idx": rng.getrandbits(12), "wdata": rng.getrandbits(64), "trap": rng.getrandbits(1),
            "cause": {"intr": rng.getrandbits(1), "code": rng.getrandbits(5)}}


class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.results = []
        self.errors = []
        self.closes = []
        self.cycle = 0
        self.error_cycles = []
        self.lead_close_cycles = []
        self.trail_close_cycles = []
        self.ahead_cycles = []

    async def start(self, watchdog=200, mode=MODE_LOCKSTEP):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk_i, 2, unit="ns").start())
        dut.cfg_i.value = watchdog << WATCHDOG_LOW
        dut.mode_i.value = mode
        for name in ("flush_i", "count_load_i", "target_i", "lead_rec_i", "trail_rec_i", "boundary_i"):
            getattr(dut, name).value = 0
        dut.rst_ni.value = 0
        await ClockCycles(dut.clk_i, 3)
        dut.rst_ni.value = 1
        cocotb.start_soon(self.monitor())

    async def monitor(self):
        while True:
            await RisingEdge(self.dut.clk_i)
            await ReadOnly()
            self.cycle += 1
            result = RESULT.unpack(int(self.dut.result_o.value))
            if result["valid"]:
                self.results.append((result["epoch"]["slot"], result["match"]))
            err = ERR.unpack(int(self.dut.err_o.value))
            if err["valid"]:
                self.errors.append((err["cause"], err["epoch"]["slot"]))
                self.error_cycles.append((err["cause"], err["epoch"]["slot"], self.cycle))
            if int(self.dut.u_lead.close_valid_o.value):
                self.closes.append(int(self.dut.u_lead.close_crc_o.value))
                self.lead_close_cycles.append(self.cycle)
            if int(self.dut.u_trail.close_valid_o.value):
                self.trail_close_cycles.append(self.cycle)
            if int(self.dut.trail_count_o.value) > int(self.dut.lead_count_o.value):
                self.ahead_cycles.append(self.cycle)

    async def run(self, cycles, boundaries, skew=2, corrupt=None, drop_trail_after=None,
                  clear_lead_last=None, swap=False):
        """cycles: list of per-cycle lane lists; boundaries: {cycle_index: (slot, count)}.
        clear_lead_last clears the last bit of the first leading record of that
        cycle, and swap sends the delayed stream to the leading core."""
        dut = self.dut
        trail = deque([[]] * skew)
        for index in range(len(cycles) + skew + 8):
            await FallingEdge(dut.clk_i)
            lead = cycles[index] if index < len(cycles) else []
            trail.append(lead)
            trail_now = trail.popleft()
            if corrupt and index - skew == corrupt[0] and trail_now:
                trail_now = [dict(rec) for rec in trail_now]
                trail_now[0]["wdata"] ^= corrupt[1]
            if drop_trail_after is not None and index - skew >= drop_trail_after:
                trail_now = []
            if clear_lead_last == index and lead:
                lead = [dict(lead[0], last=0)] + lead[1:]
            if swap:
                lead, trail_now = trail_now, lead
            dut.lead_rec_i.value = LANES.pack(lead + [{}] * (2 - len(lead)))
            dut.trail_rec_i.value = LANES.pack(trail_now + [{}] * (2 - len(trail_now)))
            # Boundaries are pushed two cycles after the record that ends the epoch
            hit = boundaries.get(index - 2)
            if hit:
                dut.boundary_i.value = BOUNDARY.pack(valid=1, epoch={"slot": hit[0]}, count=hit[1])
            else:
                dut.boundary_i.value = 0


def make_stream(rng, cycles, boundary_every):
    """Random records (some multi-record instructions) and boundary points."""
    stream, boundaries, epochs = [], {}, [[]]
    count = 0
    slot = 0
    since = 0
    for index in range(cycles):
        lanes = []
        for _ in range(rng.choice([0, 1, 2, 2])):
            last = rng.random() < 0.8
            rec = random_record(rng, last)
            lanes.append(rec)
            epochs[-1].append(rec)
            if last:
                count += 1
                since += 1
                # A boundary at most once per cycle, after an instruction
                if since >= boundary_every and index not in boundaries:
                    slot = (slot + 1) % 8
                    boundaries[index] = (slot, count)
                    epochs.append([])
                    since = 0
        stream.append(lanes)
    return stream, boundaries, epochs


def expected_crcs(epochs, closed):
    out = []
    for records in epochs[:closed]:
        crc = MASK
        for rec in records:
            crc = crc_fold(crc, rec)
        out.append(crc)
    return out


# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------

@cocotb.test()
async def healthy_pair_matches(dut):
    """Identical streams verify every closed epoch, with CRCs equal to the model."""
    rng = random.Random(11)
    bench = Bench(dut)
    await bench.start()
    stream, boundaries, epochs = make_stream(rng, 300, boundary_every=7)
    await bench.run(stream, boundaries)
    await ClockCycles(dut.clk_i, 10)
    closed = len(boundaries)
    assert bench.errors == [], bench.errors
    assert len(bench.results) == closed, (len(bench.results), closed)
    assert all(match for _, match in bench.results)
    assert bench.closes == expected_crcs(epochs, closed)


@cocotb.test()
async def boundary_between_lanes(dut):
    """A boundary after lane 0 of a two-record cycle splits the cycle."""
    rng = random.Random(12)
    bench = Bench(dut)
    await bench.start()
    stream = [[random_record(rng), random_record(rng)] for _ in range(12)]
    # count after cycle 3 lane 0 is 7
    boundaries = {3: (1, 7), 8: (2, 18)}
    epochs = [[], [], []]
    count = 0
    current = 0
    for index, lanes in enumerate(stream):
        for rec in lanes:
            epochs[current].append(rec)
            count += 1
            if (current == 0 and count == 7) or (current == 1 and count == 18):
                current += 1
    await bench.run(stream, boundaries)
    await ClockCycles(dut.clk_i, 10)
    assert bench.errors == []
    assert bench.closes == expected_crcs(epochs, 2)
    assert [match for _, match in bench.results] == [1, 1]


@cocotb.test()
async def trailing_difference_reported(dut):
    """One flipped bit in a trailing record fails that epoch's signature."""
    rng = random.Random(13)
    bench = Bench(dut)
    await bench.start()
    stream, boundaries, epochs = make_stream(rng, 120, boundary_every=6)
    victim = next(index for index, lanes in enumerate(stream) if lanes and index > 30)
    await bench.run(stream, boundaries, corrupt=(victim, 1 << 17))
    await ClockCycles(dut.clk_i, 10)
    failing = [slot for slot, match in bench.results if not match]
    assert len(failing) == 1, bench.results
    assert bench.errors and bench.errors[0][0] == ERR_CRC


@cocotb.test()
async def missing_trailing_epoch_fires_watchdog(dut):
    """A trailing core that stops sending records trips the watchdog."""
    rng = random.Random(14)
    bench = Bench(dut)
    await bench.start(watchdog=40)
    stream, boundaries, epochs = make_stream(rng, 80, boundary_every=6)
    await bench.run(stream, boundaries, drop_trail_after=50)
    await ClockCycles(dut.clk_i, 80)
    assert any(cause == ERR_WATCHDOG for cause, _ in bench.errors), bench.errors
    assert sum(1 for cause, _ in bench.errors if cause == ERR_WATCHDOG) == 1


@cocotb.test()
async def close_now_without_records(dut):
    """A boundary at the current count closes the epoch with no record pending."""
    rng = random.Random(15)
    bench = Bench(dut)
    await bench.start()
    stream = [[random_record(rng)] for _ in range(5)] + [[] for _ in range(10)]
    boundaries = {9: (3, 5)}
    await bench.run(stream, boundaries)
    await ClockCycles(dut.clk_i, 10)
    assert bench.closes == expected_crcs([[rec for lanes in stream for rec in lanes]], 1)
    assert [match for _, match in bench.results] == [1]


@cocotb.test()
async def count_load_restarts_counts(dut):
    """A count load sets both retirement counts to the target's start count."""
    bench = Bench(dut)
    await bench.start()
    await FallingEdge(dut.clk_i)
    dut.target_i.value = TARGET.pack(count=1000, epoch={"slot": 5})
    dut.count_load_i.value = 1
    await FallingEdge(dut.clk_i)
    dut.count_load_i.value = 0
    await ReadOnly()
    assert int(dut.lead_count_o.value) == 1000
    assert int(dut.trail_count_o.value) == 1000


@cocotb.test()
async def flush_at_watchdog_limit_is_silent(dut):
    """A flush in the cycle the watchdog reaches its limit reports nothing."""
    rng = random.Random(16)
    bench = Bench(dut)
    await bench.start(watchdog=30)
    stream = [[random_record(rng)] for _ in range(6)] + [[] for _ in range(4)]
    cocotb.start_soon(bench.run(stream, {3: (1, 4)}, drop_trail_after=0))
    for _ in range(200):
        await FallingEdge(dut.clk_i)
        if int(dut.lead_overdue.value):
            dut.flush_i.value = 1
            await FallingEdge(dut.clk_i)
            dut.flush_i.value = 0
            break
    else:
        assert False, "the leading signature never became overdue"
    await ClockCycles(dut.clk_i, 10)
    assert not any(cause == ERR_WATCHDOG for cause, _ in bench.errors), bench.errors


@cocotb.test()
async def watchdog_times_each_leading_close(dut):
    """Each leading close starts its own watchdog, not the moment it reaches the queue head."""
    rng = random.Random(17)
    bench = Bench(dut)
    await bench.start(watchdog=512)
    stream = [[random_record(rng)] for _ in range(20)] + [[] for _ in range(4)]
    # Epoch 0 ends at cycle 4, epoch 1 ten cycles later
    boundaries = {4: (1, 5), 14: (2, 15)}
    await bench.run(stream, boundaries, skew=490, drop_trail_after=5)
    await ClockCycles(dut.clk_i, 600)
    lead_a, lead_b = bench.lead_close_cycles[:2]
    assert lead_b - lead_a == 10, bench.lead_close_cycles
    assert len(bench.trail_close_cycles) == 1, bench.trail_close_cycles
    assert bench.trail_close_cycles[0] - lead_a <= 512
    watchdog = [(slot, cycle) for cause, slot, cycle in bench.error_cycles if cause == ERR_WATCHDOG]
    # The close is pushed one cycle after close_valid and the error is registered
    assert watchdog == [(1, lead_b + 512 + 2)], (watchdog, lead_b)


async def trail_lag_watchdog(dut, lag):
    """Watchdog errors for one epoch whose trailing close comes lag cycles late."""
    rng = random.Random(18)
    bench = Bench(dut)
    await bench.start(watchdog=60)
    stream = [[random_record(rng)] for _ in range(8)] + [[] for _ in range(4)]
    await bench.run(stream, {4: (1, 5)}, skew=lag)
    await ClockCycles(dut.clk_i, 20)
    assert bench.trail_close_cycles[0] - bench.lead_close_cycles[0] == lag
    return [cause for cause, _, _ in bench.error_cycles if cause == ERR_WATCHDOG]


@cocotb.test()
async def watchdog_quiet_at_limit(dut):
    """A trailing close exactly CRC_WATCHDOG cycles late is in time."""
    assert await trail_lag_watchdog(dut, 60) == []


@cocotb.test()
async def watchdog_fires_past_limit(dut):
    """A trailing close one cycle past CRC_WATCHDOG is a mismatch."""
    assert await trail_lag_watchdog(dut, 61) == [ERR_WATCHDOG]


async def lone_trailing_close(dut, watchdog=40, mode=MODE_LOCKSTEP, cleared=2, skew=2):
    """After a count load to epoch 5 at count 0, five instructions close
    epoch 5 on the trailing core only, because the leading core's third
    record (or the record numbered cleared) lost its last bit and its count
    stops at 4."""
    rng = random.Random(21)
    bench = Bench(dut)
    await bench.start(watchdog=watchdog, mode=mode)
    await FallingEdge(dut.clk_i)
    dut.target_i.value = TARGET.pack(count=0, epoch={"slot": 5})
    dut.count_load_i.value = 1
    await FallingEdge(dut.clk_i)
    dut.count_load_i.value = 0
    stream = [[random_record(rng)] for _ in range(5)] + [[] for _ in range(4)]
    cocotb.start_soon(bench.run(stream, {4: (6, 5)}, skew=skew, clear_lead_last=cleared))
    return bench


def watchdog_errors(bench):
    return [(slot, cycle) for cause, slot, cycle in bench.error_cycles if cause == ERR_WATCHDOG]


@cocotb.test()
async def trailing_close_alone_fires_watchdog(dut):
    """A trailing close with no leading close fires the watchdog once,
    CRC_WATCHDOG + 1 cycles after the close, with the trailing epoch. The
    trailing count passing the leading one is reported before it."""
    bench = await lone_trailing_close(dut, watchdog=40)
    await ClockCycles(dut.clk_i, 200)
    assert bench.lead_close_cycles == [], bench.lead_close_cycles
    assert len(bench.trail_close_cycles) == 1, bench.trail_close_cycles
    assert int(dut.lead_count_o.value) == 4 and int(dut.trail_count_o.value) == 5
    # Same latency as the leading case: pushed one cycle after close_valid,
    # and the error is registered
    assert watchdog_errors(bench) == [(5, bench.trail_close_cycles[0] + 40 + 2)], bench.error_cycles
    assert bench.errors == [(ERR_CRC, 5), (ERR_WATCHDOG, 5)] and bench.results == [], \
        (bench.errors, bench.results)


@cocotb.test()
async def trailing_close_alone_quiet_in_split_mode(dut):
    """In split mode a trailing close left alone raises nothing."""
    bench = await lone_trailing_close(dut, watchdog=40, mode=MODE_SPLIT)
    await ClockCycles(dut.clk_i, 200)
    assert len(bench.trail_close_cycles) == 1, bench.trail_close_cycles
    assert bench.errors == [] and bench.results == [], (bench.errors, bench.results)


@cocotb.test()
@cocotb.parametrize(signal=["flush_i", "count_load_i"], point=["early", "due"])
async def discard_before_trailing_watchdog(dut, signal, point):
    """A flush or count load while a lone trailing close waits, either 10
    cycles after its close or in the first cycle it is overdue, clears it
    without a watchdog error. Only the count-order error, reported before
    the discard, is logged."""
    bench = await lone_trailing_close(dut, watchdog=40)
    for _ in range(200):
        await FallingEdge(dut.clk_i)
        waiting = int(dut.trail_waiting.value) and not int(dut.lead_waiting.value)
        if point == "early" and waiting and bench.trail_close_cycles \
                and bench.cycle - bench.trail_close_cycles[0] >= 10:
            break
        if point == "due" and int(dut.trail_overdue.value):
            break
    else:
        assert False, "the trailing signature never reached the point"
    getattr(dut, signal).value = 1
    await FallingEdge(dut.clk_i)
    getattr(dut, signal).value = 0
    await ClockCycles(dut.clk_i, 100)
    assert not int(dut.trail_waiting.value)
    assert bench.errors == [(ERR_CRC, 5)] and bench.results == [], \
        (signal, point, bench.errors, bench.results)


async def lead_lag_watchdog(dut, lag):
    """One epoch whose leading close comes lag cycles after the trailing
    one. The stream delayed by lag cycles goes to the leading core."""
    rng = random.Random(22)
    bench = Bench(dut)
    await bench.start(watchdog=60)
    stream = [[random_record(rng)] for _ in range(5)] + [[] for _ in range(4)]
    await bench.run(stream, {4: (1, 5)}, skew=lag, swap=True)
    await ClockCycles(dut.clk_i, 80)
    assert bench.lead_close_cycles[0] - bench.trail_close_cycles[0] == lag, \
        (bench.lead_close_cycles, bench.trail_close_cycles)
    return bench


@cocotb.test()
async def leading_close_quiet_at_limit(dut):
    """A leading close exactly CRC_WATCHDOG cycles after the trailing one is
    in time, and the pair verifies. The trailing count running ahead is
    reported once as a count-order error."""
    bench = await lead_lag_watchdog(dut, 60)
    assert bench.errors == [(ERR_CRC, 0)], bench.errors
    assert bench.results == [(0, 1)], bench.results


@cocotb.test()
async def leading_close_past_limit_fires(dut):
    """A leading close one cycle past CRC_WATCHDOG is a mismatch, reported
    once with the trailing epoch, after the count-order error."""
    bench = await lead_lag_watchdog(dut, 61)
    assert watchdog_errors(bench) == [(0, bench.trail_close_cycles[0] + 60 + 2)], bench.error_cycles
    assert bench.errors == [(ERR_CRC, 0), (ERR_WATCHDOG, 0)], bench.errors


async def run_from_count(dut, start, cuts, rng):
    """Loads the count, runs two-record cycles and closes an epoch at every
    count in cuts; returns the bench and the expected CRCs."""
    bench = Bench(dut)
    await bench.start()
    await FallingEdge(dut.clk_i)
    dut.target_i.value = TARGET.pack(count=start, epoch={"slot": 0})
    dut.count_load_i.value = 1
    await FallingEdge(dut.clk_i)
    dut.count_load_i.value = 0
    stream = [[random_record(rng), random_record(rng)] for _ in range(8)] + [[] for _ in range(4)]
    boundaries, epochs = {}, [[]]
    count = start
    for index, lanes in enumerate(stream):
        for rec in lanes:
            epochs[-1].append(rec)
            count = (count + 1) & MASK
            if count in cuts:
                boundaries[index] = (len(epochs) % 8, count)
                epochs.append([])
    assert len(boundaries) == len(cuts), "one boundary per cycle at most"
    await bench.run(stream, boundaries)
    await ClockCycles(dut.clk_i, 10)
    return bench, expected_crcs(epochs, len(cuts))


@cocotb.test()
@cocotb.parametrize(start=[(1 << 32) - 9, (1 << 32) - 4, (1 << 32) - 3, (1 << 64) - 4])
async def close_across_count_carries(dut, start):
    """Closes after either lane where the count carries into bit 32 or wraps
    at 2**64: cycle 1 ends an epoch after lane 1 and cycle 4 after lane 0."""
    rng = random.Random(start)
    cuts = [(start + offset) & MASK for offset in (1, 4, 6, 8, 9)]
    bench, expected = await run_from_count(dut, start, cuts, rng)
    assert bench.errors == [], bench.errors
    assert bench.closes == expected
    assert [match for _, match in bench.results] == [1] * len(cuts)


@cocotb.test()
async def flush_drops_pair_at_heads(dut):
    """A flush or count load in the cycle a leading and a trailing close
    meet at the queue heads gives no verdict for them."""
    rng = random.Random(19)
    for signal in ("flush_i", "count_load_i"):
        bench = Bench(dut)
        await bench.start()
        stream = [[random_record(rng)] for _ in range(6)] + [[] for _ in range(4)]
        cocotb.start_soon(bench.run(stream, {3: (1, 4)}, corrupt=(1, 1 << 5)))
        for _ in range(100):
            await FallingEdge(dut.clk_i)
            if int(dut.pair.value):
                getattr(dut, signal).value = 1
                await FallingEdge(dut.clk_i)
                getattr(dut, signal).value = 0
                break
        else:
            assert False, "the two closes never met"
        await ClockCycles(dut.clk_i, 20)
        assert bench.results == [] and bench.errors == [], (signal, bench.results, bench.errors)


@cocotb.test()
async def rollback_restarts_at_target(dut):
    """Leading closes left without a partner by a rollback raise no
    watchdog, and after the count load the epochs from the target close,
    pair and match with CRCs from the model."""
    rng = random.Random(20)
    bench = Bench(dut)
    await bench.start(watchdog=40)
    stream, boundaries, _ = make_stream(rng, 30, boundary_every=4)
    await bench.run(stream, boundaries, drop_trail_after=10)
    assert len(bench.lead_close_cycles) > len(bench.trail_close_cycles)

    # Rollback: flush, then the count load a few cycles later
    await FallingEdge(dut.clk_i)
    dut.flush_i.value = 1
    await FallingEdge(dut.clk_i)
    dut.flush_i.value = 0
    await ClockCycles(dut.clk_i, 3)
    await FallingEdge(dut.clk_i)
    start = 4000
    dut.target_i.value = TARGET.pack(count=start, epoch={"slot": 6})
    dut.count_load_i.value = 1
    await FallingEdge(dut.clk_i)
    dut.count_load_i.value = 0
    await ClockCycles(dut.clk_i, 80)
    assert bench.errors == [], bench.errors
    bench.results.clear()
    bench.closes.clear()

    # Re-execution from the target count
    stream = [[random_record(rng), random_record(rng)] for _ in range(10)] + [[] for _ in range(4)]
    boundaries, epochs, count = {}, [[]], start
    for index, lanes in enumerate(stream):
        for rec in lanes:
            epochs[-1].append(rec)
            count += 1
            if count in (start + 3, start + 8, start + 13) and index not in boundaries:
                boundaries[index] = ((6 + len(epochs)) % 8, count)
                epochs.append([])
    await bench.run(stream, boundaries)
    await ClockCycles(dut.clk_i, 10)
    assert bench.errors == [], bench.errors
    assert bench.closes == expected_crcs(epochs, len(boundaries))
    assert bench.results == [((6 + k) % 8, 1) for k in range(len(boundaries))], bench.results
    assert int(dut.lead_count_o.value) == count and int(dut.trail_count_o.value) == count


# -----------------------------------------------------------------------------
# Count order
# -----------------------------------------------------------------------------

def crc_errors(bench):
    return [(slot, cycle) for cause, slot, cycle in bench.error_cycles if cause == ERR_CRC]


@cocotb.test()
@cocotb.parametrize(skew=[1, 4])
async def trailing_count_ahead_reported_once(dut, skew):
    """The trailing count passing the leading one is a signature mismatch,
    reported once with the leading core's open epoch two cycles after the
    trailing count passes, although the counts stay apart."""
    bench = await lone_trailing_close(dut, watchdog=1000, skew=skew)
    await ClockCycles(dut.clk_i, 200)
    assert bench.ahead_cycles, "the trailing count never passed the leading one"
    assert bench.ahead_cycles[-1] - bench.ahead_cycles[0] > 100, bench.ahead_cycles[-1]
    assert crc_errors(bench) == [(5, bench.ahead_cycles[0] + 2)], bench.error_cycles
    assert bench.errors == [(ERR_CRC, 5)] and bench.results == [], (bench.errors, bench.results)


@cocotb.test()
async def count_order_quiet_in_split_mode(dut):
    """In split mode a leading core SKEW cycles behind the trailing one
    raises nothing."""
    rng = random.Random(23)
    bench = Bench(dut)
    await bench.start(mode=MODE_SPLIT)
    stream, boundaries, _ = make_stream(rng, 120, boundary_every=6)
    await bench.run(stream, boundaries, skew=3, swap=True)
    await ClockCycles(dut.clk_i, 20)
    assert bench.ahead_cycles, "the trailing count never ran ahead"
    assert bench.errors == [] and bench.results == [], (bench.errors, bench.results)


@cocotb.test()
@cocotb.parametrize(skew=[1, 2, 3, 4])
async def count_order_quiet_without_errors(dut, skew):
    """An error-free stream from a count just below the carry into bit 32,
    with multi-record instructions and idle cycles, raises nothing at any
    skew and verifies every epoch."""
    rng = random.Random(30 + skew)
    bench = Bench(dut)
    await bench.start(watchdog=200)
    start = (1 << 32) - 7
    await FallingEdge(dut.clk_i)
    dut.target_i.value = TARGET.pack(count=start, epoch={"slot": 0})
    dut.count_load_i.value = 1
    await FallingEdge(dut.clk_i)
    dut.count_load_i.value = 0
    stream, boundaries, epochs = make_stream(rng, 200, boundary_every=5)
    boundaries = {index: (slot, (count + start) & MASK)
                  for index, (slot, count) in boundaries.items()}
    await bench.run(stream, boundaries, skew=skew)
    await ClockCycles(dut.clk_i, 10)
    assert bench.errors == [], bench.errors
    assert bench.ahead_cycles == [], bench.ahead_cycles
    assert len(bench.results) == len(boundaries) and all(match for _, match in bench.results)
    assert bench.closes == expected_crcs(epochs, len(boundaries))
    assert int(dut.lead_count_o.value) == int(dut.trail_count_o.value)


@cocotb.test()
@cocotb.parametrize(signal=["flush_i", "count_load_i"], point=["part", "ahead"])
async def discard_before_count_order_error(dut, signal, point):
    """A flush or count load in the cycle after the trailing count passes,
    or in the first cycle that the registered difference shows it ahead,
    keeps the error back. The leading core's last record lost its last
    bit, so no record follows the discard."""
    bench = await lone_trailing_close(dut, watchdog=1000, cleared=4)
    for _ in range(100):
        await FallingEdge(dut.clk_i)
        if point == "part" and int(dut.trail_count_o.value) > int(dut.lead_count_o.value):
            break
        if point == "ahead" and int(dut.trail_ahead.value):
            break
    else:
        assert False, "the trailing count never passed the leading one"
    getattr(dut, signal).value = 1
    await FallingEdge(dut.clk_i)
    getattr(dut, signal).value = 0
    await ClockCycles(dut.clk_i, 100)
    assert crc_errors(bench) == [], (signal, point, bench.error_cycles)
    if signal == "flush_i":
        # The counts stay apart until a count load
        assert int(dut.trail_count_o.value) > int(dut.lead_count_o.value)
    else:
        assert int(dut.trail_count_o.value) == int(dut.lead_count_o.value)
