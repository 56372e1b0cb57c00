# =============================================================================
# tb_store_buffer.py
# Cocotb tests of the store buffer
# =============================================================================

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly, Timer

from sb_bench import (DOP_LOAD, DREQ, ERR_SB_ECC, LD_REQ, SBW_ALL, SBW_DEVICE, SBW_NONE,
                      SBW_WORD, Bench, pack, unpack)
from sb_model import BLOCK, EPOCH_MOD, MAX_LIVE_EPOCHS, SIZE_BYTES

NORMAL_BASE = 0x10_0000_0000
DEVICE_BASE = 0x40_0000_0000

# -----------------------------------------------------------------------------
# Epoch bookkeeping of the stimulus
# -----------------------------------------------------------------------------


class Epochs:
    """Live epochs as (number, start) in order, the newest one open."""

    def __init__(self, bench: Bench, number: int = 0, start: int = 0):
        self.bench = bench
        self.live = [(number, start)]
        self.last_start = start
        self.opened = -100

    @property
    def current(self) -> int:
        return self.live[-1][0]

    def can_open(self) -> bool:
        return len(self.live) < MAX_LIVE_EPOCHS

    def open(self, lead: int = 0):
        number = self.current + 1
        start = max(self.bench.model.count + lead, self.last_start)
        self.last_start = start
        self.opened = self.bench.now
        self.live.append((number, start))
        self.bench.boundary(number % EPOCH_MOD, start)

    def can_verify(self) -> bool:
        """The oldest epoch is closed, not in the cycle just after its
        boundary, all its stores are in, and no load in flight is older than
        one of its stores."""
        if len(self.live) < 2 or self.bench.now < self.opened + 2:
            return False
        end = self.live[1][1]
        if self.bench.model.count < end:
            return False
        return all(load.count >= end for load in self.bench.loads.values())

    def verify(self):
        number, _ = self.live.pop(0)
        self.bench.verify(number % EPOCH_MOD)

    def rollback(self):
        """Squash and reload the count at the oldest live epoch's start."""
        number, start = self.live[0]
        self.live = [(number, start)]
        self.last_start = start
        return number, start


def normal_addr(rng, size, blocks=6):
    block = NORMAL_BASE + BLOCK * rng.randrange(blocks)
    return block + SIZE_BYTES[size] * rng.randrange(BLOCK // SIZE_BYTES[size])


def device_addr(rng, size):
    block = DEVICE_BASE + BLOCK * rng.randrange(2)
    return block + SIZE_BYTES[size] * rng.randrange(BLOCK // SIZE_BYTES[size])


def greedy_bursts(stores):
    """Expected bursts when every store is verified at once and the bus never
    stalls: each store joins the previous one when both are normal memory and
    it is the next word of the same block."""
    bursts = []
    for addr, size, device in stores:
        word = addr >> 3
        if bursts:
            last = bursts[-1]
            if (not device and not last["device"] and word == last["word"] + 1
                    and word // 8 == last["word"] // 8):
                last["beats"] += 1
                last["word"] = word
                last["addr"] = last["first"] & ~7
                last["size"] = 3
                continue
        bursts.append({"first": addr, "addr": addr, "size": size, "device": device,
                       "word": word, "beats": 1})
    return [(burst["addr"], burst["beats"], burst["size"], burst["device"]) for burst in bursts]


# -----------------------------------------------------------------------------
# Random traffic
# -----------------------------------------------------------------------------


class Traffic:
    """Random stores, loads, boundaries, verification and rare rollbacks."""

    def __init__(self, bench: Bench, epochs: Epochs, store_rate=0.5, load_rate=0.3,
                 boundary_rate=0.06, verify_rate=0.15, squash_rate=0.0, device_rate=0.1):
        self.bench = bench
        self.epochs = epochs
        self.rng = bench.rng
        self.store_rate = store_rate
        self.load_rate = load_rate
        self.boundary_rate = boundary_rate
        self.verify_rate = verify_rate
        self.squash_rate = squash_rate
        self.device_rate = device_rate
        self.run_words = []
        self.quiet = 0
        self.pending_load = None

    def step(self):
        bench = self.bench
        rng = self.rng
        if self.pending_load is not None:
            bench.count_load(*self.pending_load)
            self.pending_load = None
            self.quiet = 3
            return
        if self.quiet:
            self.quiet -= 1
            return

        if len(bench.store_queue) < 2 and rng.random() < self.store_rate:
            if self.run_words:
                bench.store(self.run_words.pop(0), 3, rng.getrandbits(64))
            elif rng.random() < 0.05:
                block = NORMAL_BASE + BLOCK * rng.randrange(6)
                first = rng.randrange(4)
                self.run_words = [block + 8 * word for word in range(first, 8)]
            elif rng.random() < self.device_rate:
                size = rng.randrange(4)
                bench.store(device_addr(rng, size), size, rng.getrandbits(64), device=True)
            else:
                size = rng.randrange(4)
                bench.store(normal_addr(rng, size), size, rng.getrandbits(64))

        if len(bench.load_queue) < 2 and rng.random() < self.load_rate:
            size = rng.randrange(4)
            bench.load(normal_addr(rng, size), size)

        if rng.random() < self.boundary_rate and self.epochs.can_open():
            self.epochs.open(lead=rng.choice([0, 0, 0, 1, 2, -1, -2, -3]))
        elif rng.random() < self.verify_rate and self.epochs.can_verify():
            self.epochs.verify()

        if rng.random() < 0.02:
            kind = rng.randrange(4)
            bench.wait = (kind, normal_addr(rng, 3) if kind == SBW_WORD else 0)

        if rng.random() < self.squash_rate:
            bench.squash(flush=True)
            bench.store_queue.clear()
            bench.load_queue.clear()
            self.run_words = []
            number, start = self.epochs.rollback()
            self.pending_load = (start, number % EPOCH_MOD)
            self.quiet = 0


async def finish_traffic(bench: Bench, epochs: Epochs, limit: int = 4000):
    """Stop new requests, open a last boundary and verify every epoch."""
    await bench.settle()
    if not epochs.can_open():
        while epochs.can_verify():
            epochs.verify()
            await bench.tick()
    epochs.open()
    await bench.tick()
    for _ in range(limit):
        if epochs.can_verify():
            epochs.verify()
        elif all(entry.verified for entry in bench.model.entries):
            break
        elif len(epochs.live) == 1:
            epochs.open()
        await bench.tick()
    await bench.drain()


# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------


@cocotb.test()
async def forward_every_size_and_offset(dut):
    """Loads of every size and offset over bytes from several entries."""
    bench = Bench(dut, seed=11)
    rng = bench.rng
    await bench.start()
    bench.bus.ar_ready_rate = 1.0
    word = NORMAL_BASE + 0x200
    partial = NORMAL_BASE + 0x208

    bench.store(word, 3, rng.getrandbits(64))
    bench.store(word + 4, 2, rng.getrandbits(32))
    bench.store(word + 2, 1, rng.getrandbits(16))
    bench.store(word + 1, 0, rng.getrandbits(8))
    bench.store(word + 7, 0, rng.getrandbits(8))
    bench.store(partial + 2, 1, rng.getrandbits(16))
    bench.store(partial + 5, 0, rng.getrandbits(8))
    await bench.settle()

    reads = bench.bus_reads
    loads = 0
    for size in range(4):
        for offset in range(0, 8, SIZE_BYTES[size]):
            bench.load(word + offset, size)
            bench.load(partial + offset, size)
            loads += 2
    await bench.settle()
    assert bench.stats["forward_full"] >= 15, bench.stats
    assert bench.bus_reads - reads == loads, (bench.bus_reads - reads, loads)

    epochs = Epochs(bench)
    await finish_traffic(bench, epochs)
    for size in range(4):
        for offset in range(0, 8, SIZE_BYTES[size]):
            bench.load(word + offset, size)
    await bench.settle()
    bench.finish()


@cocotb.test()
async def forward_issued_not_acknowledged(dut):
    """Stores already written but waiting for their response still forward."""
    bench = Bench(dut, seed=12)
    rng = bench.rng
    await bench.start()
    bench.bus.hold_b = True
    bench.bus.aw_ready_rate = 1.0
    bench.bus.w_ready_rate = 1.0
    base = NORMAL_BASE + 0x400
    for index in range(6):
        bench.store(base + 8 * index, 3, rng.getrandbits(64))
    bench.store(base + 3, 0, rng.getrandbits(8))
    await bench.settle()
    epochs = Epochs(bench)
    epochs.open()
    await bench.tick()
    epochs.verify()
    await bench.run(40)
    assert bench.stats["beats"] == 7, bench.stats
    assert bench.model.used == 7, "responses were held, so every entry stays"

    reads = bench.bus_reads
    for index in range(6):
        bench.load(base + 8 * index, 3)
        bench.load(base + 8 * index + 2, 1)
    await bench.settle()
    assert bench.bus_reads == reads + 12, "every load is read, covered or not"

    bench.bus.hold_b = False
    await bench.drain()
    bench.finish()


@cocotb.test()
async def burst_combining(dut):
    """Sequential stores in one block combine, device stores never do."""
    bench = Bench(dut, seed=13)
    rng = bench.rng
    await bench.start()
    bench.bus.aw_ready_rate = 1.0
    bench.bus.w_ready_rate = 1.0
    block = NORMAL_BASE + 0x800
    stores = []
    for word in range(8):
        stores.append((block + 8 * word, 3, False))
    for word in range(4):
        stores.append((DEVICE_BASE + 8 * word, 3, True))
    stores.append((block + BLOCK + 3, 0, False))
    stores.append((block + BLOCK + 8, 3, False))
    stores.append((block + BLOCK + 20, 2, False))
    stores.append((block + BLOCK + 56, 3, False))
    stores.append((block + 2 * BLOCK, 3, False))
    stores.append((block + 2 * BLOCK + 8, 1, False))
    for word in range(3):
        stores.append((DEVICE_BASE + BLOCK + 8 * word, 0, True))
    stores.append((block + 3 * BLOCK + 40, 3, False))
    stores.append((block + 3 * BLOCK + 48, 3, False))
    stores.append((block + 3 * BLOCK + 56, 3, False))
    stores.append((block + 4 * BLOCK, 3, False))

    for addr, size, device in stores:
        bench.store(addr, size, rng.getrandbits(64), device=device)
    await bench.settle()
    epochs = Epochs(bench)
    epochs.open()
    await bench.tick()
    epochs.verify()
    await bench.drain()

    got = [(burst["addr"], burst["beats_m1"] + 1, burst["size"], bool(burst["device"]))
           for burst in bench.bus.aw_log]
    expected = greedy_bursts(stores)
    assert got == expected, f"bursts {got}\nexpected {expected}"
    assert bench.stats["max_beats"] == 8
    assert bench.stats["device_burst"] == 0
    bench.finish()


@cocotb.test()
async def burst_combining_under_w_backpressure(dut):
    """Runs of consecutive verified stores combine whole when W is slow and
    the beat queue fills, so the data of each store is read only as a beat
    leaves."""
    bench = Bench(dut, seed=21)
    rng = bench.rng
    await bench.start()
    bench.bus.aw_ready_rate = 1.0
    bench.bus.w_ready_rate = 0.3
    rows = NORMAL_BASE + 0x1000
    narrow = NORMAL_BASE + 0x4000
    stores = []
    for row in range(6):
        for word in range(8):
            stores.append((rows + BLOCK * row + 8 * word, 3, False))
        stores.append((narrow + 4 * row, 2, False))

    for addr, size, device in stores:
        bench.store(addr, size, rng.getrandbits(64), device=device)
    await bench.settle()
    epochs = Epochs(bench)
    epochs.open()
    await bench.tick()
    epochs.verify()
    await bench.drain()

    got = [(burst["addr"], burst["beats_m1"] + 1, burst["size"], bool(burst["device"]))
           for burst in bench.bus.aw_log]
    expected = greedy_bursts(stores)
    assert got == expected, f"bursts {got}\nexpected {expected}"
    bench.finish()


@cocotb.test()
async def full_buffer_backpressure(dut):
    """A full buffer holds ready low until write responses free entries."""
    bench = Bench(dut, seed=14)
    rng = bench.rng
    await bench.start()
    for _ in range(80):
        size = rng.randrange(4)
        bench.store(normal_addr(rng, size), size, rng.getrandbits(64))
    await bench.run(120)
    assert bench.model.used == 64, bench.model.used
    assert len(bench.store_queue) == 16
    assert int(dut.st_ready_o.value) == 0
    assert bench.stats["full"] > 30

    epochs = Epochs(bench)
    epochs.open()
    await bench.tick()
    epochs.verify()
    await bench.run(200)
    await finish_traffic(bench, epochs)
    assert bench.stats["store"] == 80
    assert len(bench.model.written) == 80
    bench.finish()


@cocotb.test()
async def squash_keeps_verified(dut):
    """A squash drops unverified stores while verified ones keep draining."""
    bench = Bench(dut, seed=15)
    rng = bench.rng
    await bench.start()
    bench.bus.b_latency = (30, 60)
    epochs = Epochs(bench)
    for group in range(3):
        for _ in range(10):
            size = rng.randrange(4)
            bench.store(normal_addr(rng, size), size, rng.getrandbits(64))
        await bench.settle()
        epochs.open()
        await bench.tick()
    epochs.verify()
    await bench.tick()
    epochs.verify()
    for _ in range(4):
        size = rng.randrange(4)
        bench.load(normal_addr(rng, size), size)
    await bench.run(12)
    assert any(entry.issued for entry in bench.model.entries), "nothing issued yet"

    bench.squash(flush=True)
    bench.load_queue.clear()
    number, start = epochs.rollback()
    await bench.tick()
    assert bench.model.dropped == 10
    bench.count_load(start, number % EPOCH_MOD)
    await bench.tick()
    await bench.tick()
    for _ in range(10):
        size = rng.randrange(4)
        bench.store(normal_addr(rng, size), size, rng.getrandbits(64))
    await bench.settle()
    await finish_traffic(bench, epochs)
    assert len(bench.model.written) == 30
    bench.finish()


@cocotb.test()
async def rollback_sequence(dut):
    """The buffer's part of a rollback, at several squash-to-count-load gaps:
    write responses and loads in flight across the squash, no store taken
    from the squash until the count load, and the re-executed stores numbered
    and tagged again from the target."""
    bench = Bench(dut, seed=16)
    rng = bench.rng
    await bench.start()
    bench.bus.b_latency = (20, 40)
    bench.bus.r_latency = (10, 30)
    epochs = Epochs(bench)
    total = 0
    for gap in (0, 1, 4, 9):
        verified = 0
        for group in range(3):
            for _ in range(8):
                size = rng.randrange(4)
                bench.store(normal_addr(rng, size), size, rng.getrandbits(64))
            await bench.settle()
            epochs.open()
            await bench.tick()
        epochs.verify()
        verified += 8
        await bench.run(10)
        for _ in range(4):
            size = rng.randrange(4)
            bench.load(normal_addr(rng, size), size)
        await bench.run(3)
        assert any(entry.issued for entry in bench.model.entries), "nothing issued yet"

        # From the cycle after the squash the leading core presents a store,
        # which waits for the count load
        dropped = bench.model.dropped
        bench.squash(flush=True)
        bench.load_queue.clear()
        number, start = epochs.rollback()
        if gap == 0:
            bench.count_load(start, number % EPOCH_MOD)
        await bench.tick()
        bench.store(normal_addr(rng, 3), 3, rng.getrandbits(64))
        for cycle in range(gap + 1):
            if int(dut.st_ready_o.value) and cycle < gap:
                bench.fail(f"store ready {cycle + 1} cycles after the squash, before the count "
                           "load")
            if cycle == gap:
                break
            if cycle == gap - 1:
                bench.count_load(start, number % EPOCH_MOD)
            await bench.tick()
        assert bench.model.dropped - dropped == 16, bench.model.dropped - dropped
        if int(dut.taken_seq_o.value) != start:
            bench.fail(f"taken_seq_o {int(dut.taken_seq_o.value)} after the count load, "
                       f"expected {start}")

        # Re-executed stores follow the held one
        for _ in range(7):
            size = rng.randrange(4)
            bench.store(normal_addr(rng, size), size, rng.getrandbits(64))
        await bench.settle()
        await bench.tick()
        if int(dut.taken_seq_o.value) != start + 8:
            bench.fail(f"taken_seq_o {int(dut.taken_seq_o.value)} after 8 re-executed stores "
                       f"from {start}")
        if any(entry.seq < start for entry in bench.model.entries if not entry.verified):
            bench.fail("an unverified entry kept from before the target")
        epochs.open()
        await bench.tick()
        epochs.verify()
        verified += 8
        await bench.drain()
        total += verified
        if len(bench.model.written) != total:
            bench.fail(f"{len(bench.model.written)} stores written, expected {total}")
    bench.finish()


@cocotb.test()
async def wait_kinds(dut):
    """Drain-point waits for all, device and same-word stores."""
    bench = Bench(dut, seed=16)
    rng = bench.rng
    await bench.start()
    bench.check_wait = True
    word = NORMAL_BASE + 0xC00
    other = NORMAL_BASE + 0xC40
    bench.store(word + 4, 2, rng.getrandbits(32))
    bench.store(DEVICE_BASE, 3, rng.getrandbits(64), device=True)
    bench.store(other + 8, 3, rng.getrandbits(64))
    await bench.settle()
    await bench.run(4)

    async def observe(kind, addr, cycles=6):
        bench.wait = (kind, addr)
        seen = []
        for _ in range(cycles):
            await bench.tick()
            seen.append(int(dut.wait_clear_o.value))
        return seen

    assert (await observe(SBW_NONE, 0))[-1] == 1
    assert not any(await observe(SBW_ALL, 0))
    assert not any(await observe(SBW_DEVICE, 0))
    assert not any(await observe(SBW_WORD, word))
    assert not any(await observe(SBW_WORD, word + 7))
    assert (await observe(SBW_WORD, word + 8))[-1] == 1
    assert (await observe(SBW_WORD, other))[-1] == 1

    epochs = Epochs(bench)
    epochs.open()
    await bench.tick()
    epochs.verify()
    bench.wait = (SBW_DEVICE, 0)
    for _ in range(300):
        await bench.tick()
        if not any(entry.device for entry in bench.model.entries):
            break
    await bench.tick()
    assert int(dut.wait_clear_o.value) == 1
    bench.wait = (SBW_ALL, 0)
    await bench.drain()
    await bench.tick()
    assert int(dut.wait_clear_o.value) == 1
    assert (await observe(SBW_WORD, word))[-1] == 1
    assert bench.stats["wait_hold"] > 20 and bench.stats["wait_clear"] > 5
    bench.finish()


@cocotb.test()
async def ecc_upsets(dut):
    """Single upsets are corrected without changing a forward, doubles report."""
    bench = Bench(dut, seed=17)
    rng = bench.rng
    await bench.start()
    a_addr = NORMAL_BASE + 0x1000
    c_addr = NORMAL_BASE + 0x1040
    d_addr = NORMAL_BASE + 0x1080
    b_addr = NORMAL_BASE + 0x10C0
    e_addr = NORMAL_BASE + 0x1100

    # Epoch 0 gets single upsets and will drain, epoch 1 double upsets. Each
    # byte store over the wide one has one strobe copy upset both ways.
    bench.store(a_addr, 3, rng.getrandbits(64))
    bench.store(c_addr, 3, rng.getrandbits(64))
    for copy in range(3):
        bench.store(c_addr + 2 * copy, 0, rng.getrandbits(8))
    bench.store(d_addr, 3, rng.getrandbits(64))
    await bench.settle()
    epochs = Epochs(bench)
    epochs.open()
    await bench.tick()
    bench.store(b_addr, 3, rng.getrandbits(64))
    bench.store(e_addr, 3, rng.getrandbits(64))
    await bench.settle()
    await bench.run(2)
    slots = [entry.slot for entry in bench.model.entries]
    a_slot, c_wide, d_slot, b_slot, e_slot = (slots[0], slots[1], slots[5], slots[6], slots[7])
    assert bench.model.entries[6].epoch == 1

    base_count = int(dut.corrected_count_q.value)
    before = int(dut.strb_q.value)
    bench.flip_lane(a_slot, 3, [5])
    for copy in range(3):
        bench.flip_strb(slots[2 + copy], copy, [2 * copy, 2 * copy + 1])
    bench.flip_strb(c_wide, 2, [7])
    bench.flip_addr(d_slot, [10])
    await bench.tick()
    await bench.tick()
    changed = before ^ int(dut.strb_q.value)
    assert bin(changed).count("1") == 7, "strobe upsets did not land"

    reads = bench.bus_reads
    bench.load(a_addr, 3)
    bench.load(a_addr + 3, 0)
    bench.load(c_addr, 3)
    for offset in range(6):
        bench.load(c_addr + offset, 0)
    bench.load(d_addr, 3)
    await bench.settle()
    assert bench.bus_reads == reads + 10, "every load is read, covered or not"
    # Memory still holds the background, so a lost or gained forward shows
    # in the data the bench checks.
    bench.load(d_addr + 8, 3)
    await bench.settle()
    assert int(dut.corrected_count_q.value) > base_count

    # Double upsets in a data lane and in an address
    bench.flip_lane(b_slot, 2, [1, 9])
    bench.flip_addr(e_slot, [3, 20])
    await bench.tick()
    bench.ecc_loads = {b_addr, e_addr}
    bench.load(b_addr, 3)
    await bench.settle()
    bench.load(e_addr, 3)
    await bench.settle()
    await bench.run(4)
    ecc = [(rep["cause"], rep["addr"]) for rep in bench.err_reports]
    assert (ERR_SB_ECC, b_addr) in ecc, ecc
    assert (ERR_SB_ECC, e_addr) in ecc, ecc

    # Epoch 0 drains through the decoders, epoch 1 is squashed
    epochs.verify()
    for _ in range(300):
        await bench.tick()
        if all(entry.epoch == 1 for entry in bench.model.entries):
            break
    bench.squash(flush=True)
    await bench.tick()
    await bench.drain()
    assert len(bench.model.written) == 6
    bench.finish()


@cocotb.test()
async def bus_errors(dut):
    """Write errors are reported with address and epoch, read errors reach the load."""
    bench = Bench(dut, seed=18)
    rng = bench.rng
    await bench.start()
    bench.bus.b_err_rate = 0.5
    epochs = Epochs(bench)
    for _ in range(20):
        size = rng.randrange(4)
        bench.store(normal_addr(rng, size), size, rng.getrandbits(64))
    await bench.settle()
    await finish_traffic(bench, epochs)
    assert bench.expected_errs, "no write error was injected"

    bench.bus.b_err_rate = 0.0
    bench.bus.r_err_rate = 1.0
    errors = 0
    for index in range(4):
        bench.load(NORMAL_BASE + 0x3000 + 8 * index, 3)
        await bench.settle()
        errors += 1
    assert bench.stats["rsp"] == errors
    bench.finish()


@cocotb.test()
async def epoch_tags(dut):
    """Empty epochs, starts ahead of the count and a count load."""
    bench = Bench(dut, seed=19)
    rng = bench.rng
    await bench.start()
    bench.bus.aw_ready_rate = 1.0
    epochs = Epochs(bench)
    for _ in range(3):
        bench.store(normal_addr(rng, 3), 3, rng.getrandbits(64))
    await bench.settle()
    epochs.open()
    await bench.tick()
    epochs.open()
    await bench.tick()
    bench.store(normal_addr(rng, 3), 3, rng.getrandbits(64))
    await bench.settle()
    epochs.open(lead=2)
    await bench.tick()
    for _ in range(4):
        bench.store(normal_addr(rng, 3), 3, rng.getrandbits(64))
    await bench.settle()
    epochs.open(lead=-1)
    await bench.tick()
    tags = [entry.epoch for entry in bench.model.entries]
    assert tags == [0, 0, 0, 2, 2, 2, 3, 4], tags
    bench.store(normal_addr(rng, 3), 3, rng.getrandbits(64))
    await bench.settle()

    for expected in (3, 3, 6, 7):
        epochs.verify()
        await bench.run(60)
        assert len(bench.model.written) == expected, (len(bench.model.written), expected)
    epochs.verify()
    await bench.drain()

    bench.count_load(100, 5)
    await bench.tick()
    epochs.live = [(5, 100)]
    epochs.last_start = 100
    bench.store(normal_addr(rng, 3), 3, rng.getrandbits(64))
    await bench.settle()
    epochs.open()
    await bench.tick()
    bench.store(normal_addr(rng, 3), 3, rng.getrandbits(64))
    await bench.settle()
    epochs.verify()
    await bench.run(60)
    assert len(bench.model.written) == 10
    await finish_traffic(bench, epochs)
    assert len(bench.model.written) == 11
    bench.finish()


async def random_run(dut, seed, cycles, squash_rate):
    bench = Bench(dut, seed=seed)
    await bench.start()
    bench.bus.b_err_rate = 0.02
    epochs = Epochs(bench)
    traffic = Traffic(bench, epochs, squash_rate=squash_rate)
    bench.check_wait = True
    await bench.run(cycles, hook=traffic.step)
    await finish_traffic(bench, epochs)
    assert bench.stats["max_beats"] >= 4, bench.stats
    assert bench.stats["forward_full"] > 10, bench.stats
    dut._log.info(f"seed {seed}: {bench.stats}, written {len(bench.model.written)}, "
                  f"dropped {bench.model.dropped}")
    bench.finish()


@cocotb.test()
async def random_traffic(dut):
    """Random stores, loads, epochs and bus timing, checked against the model."""
    await random_run(dut, seed=101, cycles=3000, squash_rate=0.0)


@cocotb.test()
async def random_traffic_with_rollbacks(dut):
    """Random traffic with squashes and count loads in between."""
    await random_run(dut, seed=102, cycles=3000, squash_rate=0.004)


@cocotb.test()
async def reset_in_traffic(dut):
    """Reset in mid-traffic, then a store and a load in the first cycle after it."""
    bench = Bench(dut, seed=103)
    rng = bench.rng
    await bench.start()
    epochs = Epochs(bench)
    traffic = Traffic(bench, epochs)
    await bench.run(400, hook=traffic.step)
    await bench.reset_now()

    addr = NORMAL_BASE + 0x2000
    bench.store(addr, 3, rng.getrandbits(64))
    bench.load(addr, 3)
    await bench.settle()
    assert bench.stats["forward_full"] == 1, bench.stats

    epochs = Epochs(bench)
    traffic = Traffic(bench, epochs)
    await bench.run(400, hook=traffic.step)
    await finish_traffic(bench, epochs)
    bench.finish()


@cocotb.test()
async def split_mode_idle(dut):
    """In split mode neither port takes a request."""
    bench = Bench(dut, seed=104)
    await bench.start()
    dut.mode_i.value = 0
    bench.store(NORMAL_BASE, 3, 1)
    bench.load(NORMAL_BASE, 3)
    for _ in range(10):
        await bench.tick()
        assert int(dut.st_ready_o.value) == 0 and int(dut.ld_ready_o.value) == 0
    assert bench.stats["store"] == 0 and bench.stats["load"] == 0
    bench.store_queue.clear()
    bench.load_queue.clear()
    dut.mode_i.value = 1
    await bench.run(4)
    bench.finish()


@cocotb.test()
async def free_during_lookup(dut):
    """A write response frees the entry a load is reading while new stores
    wait for room, at every offset around the load's compare."""
    bench = Bench(dut, seed=105)
    rng = bench.rng
    await bench.start()
    for delta in range(-1, 5):
        bench.bus.aw_ready_rate = 1.0
        bench.bus.w_ready_rate = 1.0
        bench.bus.b_latency = (1, 1)
        bench.bus.hold_b = True
        epochs = Epochs(bench)
        for index in range(64):
            addr = NORMAL_BASE + 0x4000 + BLOCK * (index % 2) + 8 * ((index // 2) % 8) + \
                2 * BLOCK * (index // 16)
            bench.store(addr, 3, rng.getrandbits(64))
        await bench.settle()
        epochs.open()
        await bench.tick()
        epochs.verify()
        # Sixteen single-beat bursts go out and wait for their responses.
        for _ in range(120):
            await bench.tick()
            if bench.stats["beats"] == 16:
                break
        await bench.run(4)
        assert bench.stats["beats"] == 16 and bench.model.used == 64
        for index in range(4):
            bench.store(NORMAL_BASE + 0x8000 + 8 * index, 3, rng.getrandbits(64))
        head = bench.model.entries[0]
        bench.load(head.addr, 3)
        for cycle in range(-1, 8):
            if cycle == delta:
                bench.bus.release = 1
            await bench.tick()
        bench.bus.hold_b = False
        await finish_traffic(bench, epochs)
        await bench.reset_now()
    bench.finish()


@cocotb.test()
async def error_responses_carry_zero_data(dut):
    """A load answered with err carries zero data, also when some of its bytes
    were forwarded from the buffer."""
    bench = Bench(dut, seed=106)
    rng = bench.rng
    await bench.start()
    base = NORMAL_BASE + 0x5000

    # Read errors under partly forwarded loads
    bench.store(base + 2, 1, 0xA5C3)
    bench.store(base + 9, 0, 0x7E)
    await bench.settle()
    bench.bus.r_err_rate = 1.0
    for addr, size in ((base, 3), (base + 8, 3), (base, 2), (base + 8, 1)):
        bench.load(addr, size)
        await bench.settle()
    bench.bus.r_err_rate = 0.0
    assert bench.stats["rsp"] == 4, bench.stats

    # An uncorrectable lane under a fully forwarded load
    bench.store(base + 16, 3, rng.getrandbits(64) | 1)
    await bench.settle()
    await bench.run(2)
    slot = bench.model.entries[-1].slot
    bench.flip_lane(slot, 0, [2, 6])
    await bench.tick()
    bench.ecc_loads = {base + 16}
    bench.load(base + 16, 3)
    await bench.settle()
    assert bench.stats["rsp"] == 5, bench.stats
    bench.squash(flush=True)
    await bench.tick()
    await bench.drain()
    bench.finish()


@cocotb.test()
async def uncorrectable_store_not_written(dut):
    """A verified store whose address has a double upset is reported and freed
    without a write. One whose written lane has a double upset is reported
    and written with every strobe low. The stores around them drain."""
    bench = Bench(dut, seed=107)
    rng = bench.rng
    await bench.start()
    bench.bus.hold_b = True
    bench.bus.release = 0
    base = NORMAL_BASE + 0x6000
    addrs = [base, base + 0x100, base + 0x200, base + 0x300, base + 0x400]
    bench.store(addrs[0], 3, rng.getrandbits(64))
    bench.store(addrs[1], 3, rng.getrandbits(64))
    bench.store(addrs[2], 2, rng.getrandbits(32))
    bench.store(addrs[3], 3, rng.getrandbits(64))
    bench.store(addrs[4], 3, rng.getrandbits(64))
    await bench.settle()
    await bench.run(2)
    entries = bench.model.entries
    bench.flip_addr(entries[1].slot, [4, 30])
    bench.flip_lane(entries[2].slot, 1, [0, 7])
    entries[1].corrupt = True
    entries[2].blank = True
    await bench.tick()
    epochs = Epochs(bench)
    epochs.open()
    await bench.tick()
    epochs.verify()
    await bench.run(30)
    # The first store is written, and the upset store behind it waits for
    # that write's response before it leaves.
    assert bench.stats["burst"] == 1, bench.stats
    bench.bus.hold_b = False
    await bench.drain()
    written = [entry.addr for entry in bench.model.written]
    assert written == [addrs[0], addrs[3], addrs[4]], [hex(a) for a in written]
    assert [entry.addr for entry in bench.model.discarded] == [addrs[1]]
    assert [entry.addr for entry in bench.model.blanked] == [addrs[2]]
    sent = [addrs[0], addrs[2], addrs[3], addrs[4]]
    assert [burst["addr"] for burst in bench.bus.aw_log] == sent, bench.bus.aw_log
    for offset in range(SIZE_BYTES[2]):
        byte = addrs[2] + offset
        assert bench.memory.read(byte) == bench.memory.background(byte), hex(byte)
    ecc = [rep for rep in bench.err_reports if rep["cause"] == ERR_SB_ECC]
    assert len(ecc) == 2 and ecc[1]["addr"] == addrs[2], ecc
    bench.ecc_loads = {rep["addr"] for rep in ecc}
    bench.finish()


@cocotb.test()
async def uncorrectable_store_in_burst(dut):
    """Two rows of eight consecutive stores drain under W backpressure, one
    with a double upset in a written lane of its fourth store and one with a
    double upset in the address of its sixth. The first row stays one burst,
    whose fourth beat has every strobe low. The second row is written around
    the dropped store as bursts of five and two beats. No byte of either
    upset store is written, and each is reported once."""
    bench = Bench(dut, seed=108)
    rng = bench.rng
    await bench.start()
    bench.bus.aw_ready_rate = 1.0
    bench.bus.w_ready_rate = 0.3
    first = NORMAL_BASE + 0x7000
    second = first + BLOCK
    for row in (first, second):
        for word in range(8):
            bench.store(row + 8 * word, 3, rng.getrandbits(64))
    await bench.settle()
    await bench.run(2)
    entries = bench.model.entries
    lane_bad = entries[3]
    addr_bad = entries[8 + 5]
    bench.flip_lane(lane_bad.slot, 6, [2, 11])
    bench.flip_addr(addr_bad.slot, [7, 25])
    lane_bad.blank = True
    addr_bad.corrupt = True
    await bench.tick()
    epochs = Epochs(bench)
    epochs.open()
    await bench.tick()
    epochs.verify()
    await bench.drain()

    got = [(burst["addr"], burst["beats_m1"] + 1, burst["size"]) for burst in bench.bus.aw_log]
    expected = [(first, 8, 3), (second, 5, 3), (second + 48, 2, 3)]
    assert got == expected, f"bursts {got}\nexpected {expected}"
    strobes = [beat["strb"] for beat in bench.bus.aw_log[0]["beats"]]
    assert strobes == [0xFF, 0xFF, 0xFF, 0, 0xFF, 0xFF, 0xFF, 0xFF], strobes
    for bad in (lane_bad, addr_bad):
        for byte in range(bad.addr, bad.addr + 8):
            assert bench.memory.read(byte) == bench.memory.background(byte), hex(byte)
    assert [entry.addr for entry in bench.model.blanked] == [lane_bad.addr]
    assert [entry.addr for entry in bench.model.discarded] == [addr_bad.addr]
    assert len(bench.model.written) == 14, len(bench.model.written)

    ecc = [rep for rep in bench.err_reports if rep["cause"] == ERR_SB_ECC]
    assert len(ecc) == 2, ecc
    assert {rep["epoch"] for rep in ecc} == {0}, ecc
    assert lane_bad.addr in [rep["addr"] for rep in ecc], ecc
    bench.ecc_loads = {rep["addr"] for rep in ecc}
    bench.finish()


async def drop_bad_device_store(bench: Bench, stores, bad: int, lane: int, bits):
    """Queue the stores in one epoch, give the written lane of store number
    bad a double upset and verify the epoch. Returns the upset store."""
    rng = bench.rng
    for addr, size, device in stores:
        bench.store(addr, size, rng.getrandbits(64), device=device)
    await bench.settle()
    await bench.run(2)
    entry = bench.model.entries[bad]
    assert entry.device and entry.addr == stores[bad][0]
    bench.flip_lane(entry.slot, lane, bits)
    entry.corrupt = True
    await bench.tick()
    epochs = Epochs(bench)
    epochs.open()
    await bench.tick()
    epochs.verify()
    return entry


def check_device_drop(bench: Bench, stores, bad):
    """No write of the upset device store, one report of it, and every other
    store written once and in order."""
    kept = [addr for index, (addr, _, _) in enumerate(stores) if index != bad.seq]
    written = [entry.addr for entry in bench.model.written]
    assert written == kept, [hex(addr) for addr in written]
    assert [entry.addr for entry in bench.model.discarded] == [bad.addr]
    assert not bench.model.blanked, [hex(entry.addr) for entry in bench.model.blanked]
    assert bad.addr not in [burst["addr"] for burst in bench.bus.aw_log], bench.bus.aw_log
    beats = sum(burst["beats_m1"] + 1 for burst in bench.bus.aw_log)
    assert bench.stats["beats"] == beats == len(kept), (bench.stats["beats"], beats)
    for byte in range(bad.addr, bad.addr + SIZE_BYTES[bad.size]):
        assert bench.memory.read(byte) == bench.memory.background(byte), hex(byte)
    ecc = [rep for rep in bench.err_reports if rep["cause"] == ERR_SB_ECC]
    assert [(rep["addr"], rep["epoch"]) for rep in ecc] == [(bad.addr, bad.epoch)], ecc
    assert int(bench.dut.used_o.value) == 0 and int(bench.dut.empty_o.value)
    bench.ecc_loads = {bad.addr}


@cocotb.test()
async def uncorrectable_device_store_dropped(dut):
    """A verified device store with a double upset in a written lane leaves
    without AW or W, is reported once and is freed. The normal and device
    stores behind it drain in order."""
    bench = Bench(dut, seed=109)
    await bench.start()
    bench.bus.aw_ready_rate = 1.0
    stores = [(DEVICE_BASE + 0x300, 2, True),
              (NORMAL_BASE + 0x8000, 3, False),
              (DEVICE_BASE + 0x308, 3, True),
              (NORMAL_BASE + 0x8008, 1, False),
              (DEVICE_BASE + 0x310, 0, True)]
    bad = await drop_bad_device_store(bench, stores, 0, 1, [3, 10])
    await bench.drain()
    check_device_drop(bench, stores, bad)
    assert [burst["addr"] for burst in bench.bus.aw_log] == [addr for addr, _, _ in stores[1:]]
    bench.finish()


@cocotb.test()
async def uncorrectable_device_store_behind_burst(dut):
    """A device store with a double upset in a written lane follows a burst
    of eight normal stores whose address is accepted while W is held. It
    gets no AW while the burst owes its beats, nor after, and the stores
    behind it drain in order once W moves."""
    bench = Bench(dut, seed=110)
    await bench.start()
    bench.bus.aw_ready_rate = 1.0
    bench.bus.w_ready_rate = 0.0
    block = NORMAL_BASE + 0x8400
    stores = [(block + 8 * word, 3, False) for word in range(8)]
    stores += [(DEVICE_BASE + 0x404, 2, True),
               (NORMAL_BASE + 0x8800, 3, False),
               (DEVICE_BASE + 0x408, 3, True),
               (block + 8, 3, False)]
    bad = await drop_bad_device_store(bench, stores, 8, 5, [0, 12])
    await bench.run(30)
    assert [(burst["addr"], burst["beats_m1"]) for burst in bench.bus.aw_log] == [(block, 7)], \
        bench.bus.aw_log
    assert bench.stats["beats"] == 0, bench.stats
    ecc = [rep for rep in bench.err_reports if rep["cause"] == ERR_SB_ECC]
    assert [rep["addr"] for rep in ecc] == [bad.addr], ecc

    bench.bus.w_ready_rate = 0.5
    await bench.drain()
    check_device_drop(bench, stores, bad)
    got = [(burst["addr"], burst["beats_m1"] + 1) for burst in bench.bus.aw_log]
    assert got == [(block, 8), (NORMAL_BASE + 0x8800, 1), (DEVICE_BASE + 0x408, 1),
                   (block + 8, 1)], got
    bench.finish()


# -----------------------------------------------------------------------------
# Drain latency
# -----------------------------------------------------------------------------

# Cycles from the verification broadcast to wr_burst_valid_o for a lone store
# with the drain idle (interface, Request Latency)
DRAIN_LATENCY = {"normal": 5, "device": 5}


async def verify_to_burst(bench: Bench, epochs: Epochs) -> int:
    start = bench.now
    epochs.verify()
    for _ in range(40):
        await bench.tick()
        if int(bench.dut.wr_burst_valid_o.value):
            return bench.now - start
    raise AssertionError("no burst address within 40 cycles of the verification")


@cocotb.test()
async def drain_latency(dut):
    """A lone normal store and a lone device store, each in its own epoch,
    reach the burst address output a fixed number of cycles after their
    epoch verifies."""
    bench = Bench(dut, seed=111)
    rng = bench.rng
    await bench.start()
    bench.bus.aw_ready_rate = 1.0
    bench.bus.w_ready_rate = 1.0
    epochs = Epochs(bench)
    latency = {}
    for kind, addr, device in (("normal", NORMAL_BASE + 0x9000, False),
                               ("device", DEVICE_BASE + 0x500, True)):
        bench.store(addr, 3, rng.getrandbits(64), device=device)
        await bench.settle()
        epochs.open()
        await bench.run(4)
        latency[kind] = await verify_to_burst(bench, epochs)
        await bench.run(40)
    dut._log.info(f"drain latency, verification to burst valid: {latency}")
    await bench.drain()
    assert latency == DRAIN_LATENCY, latency
    bench.finish()


# -----------------------------------------------------------------------------
# Reads stopped for a rollback
# -----------------------------------------------------------------------------


@cocotb.test()
async def read_stop_withdraws_loads(dut):
    """Loads that miss the buffer wait for the bus with its ready low. From
    the first cycle of read_stop_i no read is offered, including the one
    already offered, and every slot is freed without a read. Loads taken
    after read_stop_i falls are read as usual."""
    bench = Bench(dut, 91)
    await bench.start()
    dut.ld_valid_i.value = 0
    dut.bus_ld_ready_i.value = 0

    async def present(load_id, addr):
        dut.ld_valid_i.value = 1
        dut.ld_req_i.value = pack(DREQ, {"op": DOP_LOAD, "id": load_id, "addr": addr,
                                         "size": 3})
        await FallingEdge(dut.clk_i)
        dut.ld_valid_i.value = 0

    for _ in range(3):
        await FallingEdge(dut.clk_i)
    for load_id in range(4):
        dut.ld_req_i.value = pack(DREQ, {"op": DOP_LOAD, "id": load_id, "addr": NORMAL_BASE,
                                         "size": 3})
        await Timer(1, "ps")
        assert int(dut.ld_ready_o.value), "load slot not ready"
        await present(load_id, NORMAL_BASE + 0x100 * load_id)
    for _ in range(12):
        await FallingEdge(dut.clk_i)
    assert int(dut.bus_ld_valid_o.value), "no read offered before the stop"

    dut.read_stop_i.value = 1
    dut.bus_ld_ready_i.value = 1
    for cycle in range(12):
        await ReadOnly()
        assert not int(dut.bus_ld_valid_o.value), f"read offered {cycle} cycles into the stop"
        await FallingEdge(dut.clk_i)
    dut.read_stop_i.value = 0
    for cycle in range(12):
        await ReadOnly()
        assert not int(dut.bus_ld_valid_o.value), f"dropped load read {cycle} cycles after"
        await FallingEdge(dut.clk_i)

    # Every slot is free again, and a new load is read
    await present(5, NORMAL_BASE + 0x800)
    offered = None
    for cycle in range(12):
        await ReadOnly()
        if int(dut.bus_ld_valid_o.value):
            offered = unpack(LD_REQ, int(dut.bus_ld_req_o.value))
            break
        await FallingEdge(dut.clk_i)
    assert offered is not None and offered["addr"] == NORMAL_BASE + 0x800, offered
