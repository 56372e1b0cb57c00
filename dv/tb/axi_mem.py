# =============================================================================
# axi_mem.py
# AXI4 slave memory with latency, backpressure and errors
# =============================================================================

import random
import struct
from collections import deque
from dataclasses import dataclass, field

import cocotb
from cocotb.handle import Immediate
from cocotb.triggers import RisingEdge
from cocotb.utils import get_sim_time
from cocotbext.axi import AxiBurstType, AxiResp

# -----------------------------------------------------------------------------
# Memory map of the testbench
# -----------------------------------------------------------------------------

RAM_BASE = 0x8000_0000
RAM_SIZE = 0x0010_0000
DEVICE_BASE = 0x1000_0000
DEVICE_SIZE = 0x0000_1000

BEAT_BYTES = 8
LATENCY = 40
MAX_OUTSTANDING = 16


@dataclass
class WriteRecord:
    time: int
    port: str
    awid: int
    addr: int
    data: bytes
    strb: int
    resp: int
    exclusive: bool
    beat: int
    last: bool


@dataclass
class ReadRecord:
    time: int
    port: str
    arid: int
    addr: int
    beats: int
    size: int
    resp: int
    exclusive: bool


@dataclass
class _Read:
    arid: int
    addr: int
    beats: int
    size: int
    burst: int
    lock: bool
    ready_cycle: int
    data: list = field(default_factory=list)
    resp: int = AxiResp.OKAY


@dataclass
class _Write:
    awid: int
    addr: int
    beats: int
    size: int
    burst: int
    lock: bool
    accept_cycle: int
    data: list = field(default_factory=list)
    ready_cycle: int = 0
    resp: int = AxiResp.OKAY


@dataclass
class Race:
    """A read of one 8-byte word placed against the B response of the write
    that covers it. offset is the B handshake's cycle less the AR
    handshake's, so 0 lands both in one cycle and a positive offset puts
    the AR first."""
    word: int
    offset: int
    limit: int = 200
    armed_cycle: int = None
    ar_cycle: int = None
    b_cycle: int = None
    ar_release: int = None
    b_release: int = None
    missed: str = None

    @property
    def decided(self):
        return self.ar_release is not None

    @property
    def done(self):
        return self.missed is not None or (self.ar_cycle is not None and self.b_cycle is not None)


def elf_segments(path):
    """Loadable segments of a little-endian ELF64 file as (address, bytes)."""
    with open(path, "rb") as handle:
        image = handle.read()
    if image[:4] != b"\x7fELF" or image[4] != 2:
        raise ValueError(f"{path} is not an ELF64 file")
    phoff, = struct.unpack_from("<Q", image, 0x20)
    phentsize, phnum = struct.unpack_from("<HH", image, 0x36)
    segments = []
    for index in range(phnum):
        header = struct.unpack_from("<IIQQQQQQ", image, phoff + index * phentsize)
        kind, _, offset, _, paddr, filesz, memsz, _ = header
        if kind != 1 or memsz == 0:
            continue
        data = image[offset:offset + filesz] + bytes(memsz - filesz)
        segments.append((paddr, data))
    return segments


def beat_addresses(addr, beats, size, burst):
    step = 1 << size
    if burst == AxiBurstType.FIXED:
        return [addr] * beats
    if burst == AxiBurstType.WRAP:
        total = step * beats
        base = addr - (addr % total)
        return [base + (addr - base + i * step) % total for i in range(beats)]
    aligned = addr - (addr % step)
    return [addr] + [aligned + i * step for i in range(1, beats)]


# -----------------------------------------------------------------------------
# Memory image of one AXI set
# -----------------------------------------------------------------------------


class MemImage:
    """Memory shared by the fetch and data master of one AXI set.

    RAM is a flat byte array. The device model, when given, serves its own
    range. Every other address answers decode_resp, SLVERR unless a test
    sets DECERR. With exclusive_fail, that
    share of exclusive writes fail as if another master had written the
    word, which a program without SC can absorb.
    """

    def __init__(self, name="set0", ram_base=RAM_BASE, ram_size=RAM_SIZE,
                 device=None, exclusive_monitor=True, exclusive_fail=0.0, seed=1):
        self.name = name
        self.ram_base = ram_base
        self.ram_size = ram_size
        self.ram = bytearray(ram_size)
        self.device = device
        self.exclusive_monitor = exclusive_monitor
        self.exclusive_fail = exclusive_fail
        self.random = random.Random(seed)
        self.decode_resp = AxiResp.SLVERR
        self.read_error_ranges = []
        self.write_error_ranges = []
        self.pending_write_errors = []
        self.pending_read_errors = []
        self.write_log = []
        self.read_log = []
        self.reservations = {}

    # Loading and inspection

    def load(self, addr, data):
        offset = addr - self.ram_base
        if offset < 0 or offset + len(data) > self.ram_size:
            raise ValueError(f"{self.name}: load outside RAM at {addr:#x}")
        self.ram[offset:offset + len(data)] = data

    def load_elf(self, path):
        for addr, data in elf_segments(path):
            self.load(addr, data)

    def read_bytes(self, addr, length):
        offset = addr - self.ram_base
        return bytes(self.ram[offset:offset + length])

    def in_ram(self, addr, length=1):
        return self.ram_base <= addr and addr + length <= self.ram_base + self.ram_size

    def in_device(self, addr, length=1):
        return self.device is not None and self.device.contains(addr, length)

    # Error injection

    def add_error_range(self, low, high, reads=True, writes=True):
        """SLVERR for every access within [low, high]."""
        if reads:
            self.read_error_ranges.append((low, high))
        if writes:
            self.write_error_ranges.append((low, high))

    def fail_next_write(self, addr, count=1, skip=0, resp=AxiResp.SLVERR):
        """resp (SLVERR or DECERR) for count write bursts that touch addr,
        after skip others that touch it have passed."""
        self.pending_write_errors.append([addr, count, skip, resp])

    def fail_next_read(self, addr, count=1, skip=0, resp=AxiResp.SLVERR):
        """resp for count read bursts that touch addr, after skip."""
        self.pending_read_errors.append([addr, count, skip, resp])

    def _error_resp(self, addresses, length):
        """decode_resp when an address has no memory behind it, else SLVERR."""
        if any(not (self.in_ram(a, length) or self.in_device(a, length)) for a in addresses):
            return self.decode_resp
        return AxiResp.SLVERR

    def _decode_error(self, addr, length, ranges):
        if any(low <= addr + length - 1 and addr <= high for low, high in ranges):
            return True
        return not (self.in_ram(addr, length) or self.in_device(addr, length))

    @staticmethod
    def _take_pending(pending, low, high):
        """The error response of the first pending entry that matches, or
        None."""
        for entry in pending:
            if low <= entry[0] <= high and entry[1] > 0:
                if entry[2] > 0:
                    entry[2] -= 1
                    continue
                entry[1] -= 1
                return entry[3]
        return None

    # Transactions

    def read_burst(self, port, arid, addresses, size, lock, fetch=False):
        """Returns (list of 8-byte beats, resp). Reads see memory as it is
        when the address is accepted."""
        length = 1 << size
        low = min(addresses)
        high = max(addresses) + length - 1
        resp = AxiResp.OKAY
        error = self._take_pending(self.pending_read_errors, low, high)
        if error is None and (any(self._decode_error(a, length, self.read_error_ranges)
                                  for a in addresses)
                              or fetch and self.in_device(low, high - low + 1)):
            error = self._error_resp(addresses, length)
        beats = []
        if error is not None:
            resp = error
            beats = [0] * len(addresses)
        else:
            for addr in addresses:
                lane = addr & ~(BEAT_BYTES - 1)
                if self.in_device(addr, length):
                    word = self.device.read(addr, size)
                    beats.append(word << (8 * (addr - lane)))
                else:
                    beats.append(int.from_bytes(self.read_bytes(lane, BEAT_BYTES), "little"))
            if lock:
                if self.exclusive_monitor:
                    self.reservations[(port, arid)] = (addresses[0], length * len(addresses))
                    resp = AxiResp.EXOKAY
        self.read_log.append(ReadRecord(get_sim_time("ns"), port, arid, addresses[0],
                                        len(addresses), size, resp, lock))
        return beats, resp

    def write_burst(self, port, awid, addresses, size, beats, lock):
        """beats: list of (data, strb). Returns resp. The write takes effect
        when its response is sent."""
        length = 1 << size
        low = min(addresses)
        high = max(addresses) + length - 1
        now = get_sim_time("ns")
        resp = AxiResp.OKAY
        error = self._take_pending(self.pending_write_errors, low, high)
        if error is None and any(self._decode_error(a, length, self.write_error_ranges)
                                 for a in addresses):
            error = self._error_resp(addresses, length)
        perform = error is None
        if error is not None:
            resp = error
        elif lock:
            held = self.reservations.get((port, awid)) if self.exclusive_monitor else None
            lost = self.exclusive_fail and self.random.random() < self.exclusive_fail
            if lost:
                self.reservations.pop((port, awid), None)
            elif held is not None and held[0] == addresses[0] and held[1] == length * len(addresses):
                resp = AxiResp.EXOKAY
            if resp != AxiResp.EXOKAY:
                perform = False
        for index, (addr, (data, strb)) in enumerate(zip(addresses, beats)):
            lane = addr & ~(BEAT_BYTES - 1)
            self.write_log.append(WriteRecord(now, port, awid, addr, data.to_bytes(8, "little"),
                                              strb, resp, lock, index,
                                              index == len(addresses) - 1))
            if not perform:
                continue
            self._clear_reservations(lane, BEAT_BYTES, strb)
            if self.in_device(lane, 1):
                self.device.write(lane, data, strb)
                continue
            offset = lane - self.ram_base
            for byte in range(BEAT_BYTES):
                if strb >> byte & 1:
                    self.ram[offset + byte] = (data >> (8 * byte)) & 0xFF
        return resp

    def _clear_reservations(self, lane, length, strb):
        for key, (addr, size) in list(self.reservations.items()):
            for byte in range(length):
                if strb >> byte & 1 and addr <= lane + byte < addr + size:
                    del self.reservations[key]
                    break


# -----------------------------------------------------------------------------
# Slave on one master port
# -----------------------------------------------------------------------------


class AxiSlavePort:
    """AXI4 slave on the top level's signals <prefix>_axi_<name>_o/_i.

    Every channel gets random backpressure with probability stall (ready
    low for AR, AW and W, valid gaps on R and B), from its own seeded
    generator. Responses come no earlier than latency cycles after the
    address handshake, or write_latency cycles for B when it is set. Reads
    of different IDs can return out of order when reorder is set. While
    write_hold is set, AWREADY stays low, and while b_hold is set no B
    response starts.

    With stale_reads set, a read accepted up to and including the cycle of
    a write's B handshake returns the bytes from before that write, as AXI
    allows for a read that is not ordered after the B. Races queued with
    race() place a read's AR against the B of the write that covers its
    word. While a race waits, ARREADY is low in the first cycle of every
    ARVALID, so the AR of the race's word can be held until its write is
    ready for B, and no B of a write covering that word starts until the
    race places it. No R of a read whose word is in r_hold starts. A word
    in b_gate holds the B of every write that covers it until the cycle
    given there, which None leaves open, and b_cycles keeps the cycle of
    each such B handshake by word.

    With ar_pattern set, ARREADY follows that sequence of 0 and 1, repeated
    by cycle, instead of stall, and the other channels keep stall.

    Two settings reorder responses as AXI4 allows between IDs. With
    b_reorder set, the B of the oldest ready write of each ID can pass the
    writes of other IDs ahead of it, and write_latency_by_id gives an ID
    its own B latency. With interleave set, each R beat is taken from any
    ready read that is the oldest of its ID, so the beats of bursts of
    different IDs interleave. b_reordered and r_interleaved count the
    responses that went out so.
    """

    def __init__(self, dut, prefix, image, clock, seed=1, latency=LATENCY,
                 stall=0.3, write=True, fetch=False, max_outstanding=MAX_OUTSTANDING,
                 reorder=False):
        self.dut = dut
        self.prefix = prefix
        self.image = image
        self.clock = clock
        self.latency = latency
        self.write_latency = None
        self.write_latency_by_id = {}
        self.b_reorder = False
        self.interleave = False
        self.b_reordered = 0
        self.r_interleaved = 0
        self._b_write = None
        self._r_last = None
        self.write_hold = False
        self.b_hold = False
        self.stale_reads = False
        self.r_hold = set()
        self.b_gate = {}
        self.b_cycles = {}
        self.races = deque()
        self.finished_races = []
        self.undo = None
        self.stall = stall
        self.ar_pattern = None
        self.has_write = write
        self.fetch = fetch
        self.max_outstanding = max_outstanding
        self.reorder = reorder
        self.random = random.Random(seed)
        self.reset_n = dut.rst_ni
        self.cycle = 0
        self.reads = deque()
        self.current_read = None
        self.writes = deque()
        self.w_beats = deque()
        self.b_queue = deque()
        self.peak_reads = 0
        self.peak_writes = 0
        self.protocol_errors = []
        self.split = True
        self._reported_rready = False
        self._reported_bready = False
        self.on_write = []
        self.on_write_address = []
        self.on_read_address = []
        self.on_read_done = []
        self.open_words = {}
        self.open_device_writes = 0
        self.atomics_open = 0
        self._task = None

        sig = self._signal
        self.ar = {name: sig(name, "o") for name in
                   ("arid", "araddr", "arlen", "arsize", "arburst", "arlock", "arcache",
                    "arprot", "arqos", "arvalid")}
        self.arready = sig("arready", "i")
        self.r = {name: sig(name, "i") for name in ("rid", "rdata", "rresp", "rlast", "rvalid")}
        self.rready = sig("rready", "o")
        if write:
            self.aw = {name: sig(name, "o") for name in
                       ("awid", "awaddr", "awlen", "awsize", "awburst", "awlock", "awcache",
                        "awprot", "awqos", "awvalid")}
            self.awready = sig("awready", "i")
            self.w = {name: sig(name, "o") for name in ("wdata", "wstrb", "wlast", "wvalid")}
            self.wready = sig("wready", "i")
            self.b = {name: sig(name, "i") for name in ("bid", "bresp", "bvalid")}
            self.bready = sig("bready", "o")
        self.idle_outputs(immediate=True)

    def _signal(self, name, direction):
        return getattr(self.dut, f"{self.prefix}_axi_{name}_{direction}")

    def idle_outputs(self, immediate=False):
        outputs = [self.arready, self.r["rvalid"], self.r["rlast"], self.r["rid"], self.r["rdata"],
                   self.r["rresp"]]
        if self.has_write:
            outputs += [self.awready, self.wready, self.b["bvalid"], self.b["bid"],
                        self.b["bresp"]]
        for handle in outputs:
            handle.value = Immediate(0) if immediate else 0

    def start(self):
        if self._task is None:
            self._task = cocotb.start_soon(self._run())

    def stop(self):
        if self._task is not None:
            self._task.cancel()
            self._task = None
        self.idle_outputs()

    def reset(self):
        """Drops every transaction, as a slave does at a system reset."""
        self.reads.clear()
        self.current_read = None
        self.writes.clear()
        self.w_beats.clear()
        self.b_queue.clear()
        self._b_write = None
        self._r_last = None
        self.undo = None
        self.open_words.clear()
        self.open_device_writes = 0
        self.atomics_open = 0
        self.idle_outputs()
        self._ar_ready = self._aw_ready = self._w_ready = 0
        self._r_valid = self._b_valid = self._r_signal = self._b_signal = 0

    @property
    def outstanding_reads(self):
        return len(self.reads) + (1 if self.current_read else 0)

    @property
    def outstanding_writes(self):
        return len(self.writes) + len(self.b_queue)

    def _go(self):
        return self.random.random() >= self.stall

    async def _run(self):
        self._ar_ready = self._aw_ready = self._w_ready = 0
        self._r_valid = self._b_valid = self._r_signal = self._b_signal = 0
        edge = RisingEdge(self.clock)
        while True:
            await edge
            self.cycle += 1
            self._sample_ar()
            self._sample_r()
            if self.has_write:
                self._sample_aw()
                self._sample_w()
                self._sample_b()
                self._complete_writes()
            self._drive_ar()
            self._drive_r()
            if self.has_write:
                self._drive_aw_w()
                self._drive_b()

    # Read address and data

    def _sample_ar(self):
        if not (self._ar_ready and self.ar["arvalid"].value):
            return
        ar = self.ar
        addr = int(ar["araddr"].value)
        beats = int(ar["arlen"].value) + 1
        size = int(ar["arsize"].value)
        burst = int(ar["arburst"].value)
        lock = bool(ar["arlock"].value)
        arid = int(ar["arid"].value)
        if burst != AxiBurstType.INCR:
            self.protocol_errors.append(f"{self.prefix}: AR burst type {burst}")
        if size > 3:
            self.protocol_errors.append(f"{self.prefix}: AR size {size}")
        self._check_attributes("AR", arid, addr, beats, size, lock, int(ar["arcache"].value),
                               int(ar["arprot"].value), int(ar["arqos"].value))
        addresses = beat_addresses(addr, beats, size, burst)
        if (addr & 0xFFF) + beats * (1 << size) > 0x1000 and burst == AxiBurstType.INCR:
            self.protocol_errors.append(f"{self.prefix}: AR burst at {addr:#x} crosses 4 KiB")
        if not self.fetch:
            self._check_read_order(arid, addr, beats, size)
        data, resp = self.image.read_burst(self.prefix, arid, addresses, size, lock,
                                           fetch=self.fetch)
        if self.undo is not None and resp in (AxiResp.OKAY, AxiResp.EXOKAY):
            data = [self.undo.get(beat_addr & ~(BEAT_BYTES - 1), beat)
                    for beat_addr, beat in zip(addresses, data)]
        word = addr & ~(BEAT_BYTES - 1)
        for index, race in enumerate(self.races):
            if race.word != word or race.ar_cycle is not None:
                continue
            if index == 0 and race.decided:
                race.ar_cycle = self.cycle
                self._race_finish()
            elif index > 0:
                race.missed = "AR accepted while an earlier race was still waiting"
            break
        read = _Read(arid, addr, beats, size, burst, lock, self.cycle + self.latency, data,
                     resp)
        self.reads.append(read)
        for callback in self.on_read_address:
            callback(read)
        if self.outstanding_reads > self.max_outstanding:
            self.protocol_errors.append(f"{self.prefix}: {self.outstanding_reads} reads outstanding")
        self.peak_reads = max(self.peak_reads, self.outstanding_reads)

    def _check_attributes(self, channel, ident, addr, beats, size, lock, cache, prot, qos):
        """Transaction attributes against the specification's table of
        transactions (AXI4 Masters, Transactions)."""
        errors = []
        device = self.image.in_device(addr)
        if self.fetch:
            if (ident >> 2) != 0 or beats != 8 or size != 3 or lock or addr & 0x3F:
                errors.append("fetch must be ID {00,id}, LEN 7, SIZE 3, line aligned")
            if prot != 0b100:
                errors.append(f"fetch ARPROT {prot:03b}")
        else:
            atomic = ident == 0b1000
            if channel == "AR" and not atomic and ident > 7:
                errors.append(f"load ARID {ident:#x}")
            if channel == "AW" and ident not in (0, 0b1000):
                errors.append(f"AWID {ident:#x}")
            if lock and not atomic:
                errors.append("exclusive access outside ID 1000")
            if atomic and (beats != 1 or size not in (2, 3)):
                errors.append("atomic must be one beat of 4 or 8 bytes")
            if prot != 0:
                errors.append(f"data {channel}PROT {prot:03b}")
            if addr & ((1 << size) - 1):
                errors.append(f"address {addr:#x} not aligned to size {size}")
        expected_cache = 0b0000 if device else 0b0011
        if cache != expected_cache:
            errors.append(f"{channel}CACHE {cache:04b}, expected {expected_cache:04b}")
        if qos != 0:
            errors.append(f"{channel}QOS {qos}")
        for error in errors:
            self.protocol_errors.append(f"{self.prefix} {channel} {addr:#x}: {error}")

    def _check_read_order(self, arid, addr, beats, size):
        """Split-mode ordering of a read against writes still open on this
        master (Ordering and Conflicts, Memory Accesses). Every open write is
        older than the read, because a younger store cannot retire before
        the read returns."""
        if arid == 0b1000:
            self.atomics_open += 1
            if self.atomics_open > 1:
                self.protocol_errors.append(f"{self.prefix}: two atomics outstanding")
        if not self.split:
            return
        if beats != 1:
            self.protocol_errors.append(f"{self.prefix} AR {addr:#x}: split-mode read of {beats} beats")
        word = addr & ~7
        if self.open_words.get(word):
            kind = "atomic" if arid == 0b1000 else "load"
            self.protocol_errors.append(f"{self.prefix} AR {addr:#x}: {kind} issued while an older "
                                        f"write to its word has no B response")
        if self.image.in_device(addr) and self.open_device_writes:
            self.protocol_errors.append(f"{self.prefix} AR {addr:#x}: device load issued while an "
                                        f"older device write has no B response")

    def _ar_go(self):
        if self.ar_pattern is None:
            return self._go()
        return self.ar_pattern[self.cycle % len(self.ar_pattern)]

    def _drive_ar(self):
        ready = int(self.outstanding_reads < self.max_outstanding and self._ar_go())
        if self.races:
            ready = self._race_ar_ready() and ready
        if ready != self._ar_ready:
            self.arready.value = ready
            self._ar_ready = ready

    # Read against write response

    def race(self, addr, offset, limit=200):
        """Queues a race for the word of addr. Races are placed in the order
        queued, and one that finds no AR of its word within limit cycles of
        its write being ready for B is recorded as missed."""
        self.races.append(Race(addr & ~(BEAT_BYTES - 1), offset, limit))

    def _covers(self, write, word):
        return any(addr & ~(BEAT_BYTES - 1) == word
                   for addr in beat_addresses(write.addr, write.beats, write.size, write.burst))

    def _race_ar_ready(self):
        """ARREADY of the next cycle while a race waits. The head race is
        placed in the first cycle in which its AR is presented and its
        write heads the B queue."""
        race = self.races[0]
        presented = bool(self.ar["arvalid"].value)
        address = int(self.ar["araddr"].value) & ~(BEAT_BYTES - 1) if presented else None
        head = self.b_queue[0] if self.b_queue else None
        if not race.decided:
            if race.armed_cycle is None and head is not None and self._covers(head, race.word):
                race.armed_cycle = self.cycle
            if race.armed_cycle is not None and self.cycle - race.armed_cycle > race.limit:
                race.missed = (f"no AR of word {race.word:#x} within {race.limit} cycles of its "
                               f"write being ready for B")
                self._race_finish()
                return True
            # Another read goes one cycle late, so that an AR of the race's
            # word right behind it still finds ARREADY low
            if not presented or address != race.word:
                return presented and not self._ar_ready
            if race.armed_cycle is None or head is None or not self._covers(head, race.word):
                return False
            now = self.cycle
            race.ar_release = now + max(0, -race.offset)
            race.b_release = now + max(0, race.offset)
        if address == race.word and race.ar_cycle is None:
            return self.cycle >= race.ar_release
        return presented

    def _race_b_held(self, head):
        """Whether the race at the head holds the B of head, and whether
        this is the cycle in which the race starts that B."""
        race = self.races[0] if self.races else None
        if race is None or race.b_cycle is not None or not self._covers(head, race.word):
            return False, False
        if not race.decided:
            return True, False
        return self.cycle < race.b_release, self.cycle == race.b_release

    def _release_cycle(self, head):
        """None when no word of head is in b_gate, False while one is held
        open, and otherwise the cycle from which its B may start."""
        words = [word for word in self.b_gate if self._covers(head, word)]
        if not words:
            return None
        cycles = [self.b_gate[word] for word in words]
        return False if None in cycles else max(cycles)

    def _race_finish(self):
        while self.races and self.races[0].done:
            self.finished_races.append(self.races.popleft())

    def race_errors(self):
        errors = []
        for race in self.finished_races:
            if race.missed:
                errors.append(f"race at word {race.word:#x}: {race.missed}")
            elif race.b_cycle - race.ar_cycle != race.offset:
                errors.append(f"race at word {race.word:#x}: AR at cycle {race.ar_cycle}, B at "
                              f"{race.b_cycle}, placed {race.b_cycle - race.ar_cycle} apart "
                              f"rather than {race.offset}")
        errors += [f"race at word {race.word:#x} not placed" for race in self.races]
        return errors

    def _sample_r(self):
        if self._r_valid and not self.rready.value and not self._reported_rready \
                and self.reset_n.value:
            self._reported_rready = True
            self.protocol_errors.append(f"{self.prefix}: RREADY low outside reset")
        if self._r_valid and self.rready.value:
            read = self.current_read
            read.data.pop(0)
            self._r_valid = 0
            self._r_last = read
            if read.data and self.interleave:
                # Back to the head of the queue, still the oldest of its ID
                self.reads.appendleft(read)
                self.current_read = None
            if not read.data:
                self.current_read = None
                if read.arid == 0b1000:
                    self.atomics_open -= 1
                for callback in self.on_read_done:
                    callback(read)

    def _pick_read(self):
        if self.interleave:
            return self._pick_interleaved()
        for index, read in enumerate(self.reads):
            if read.ready_cycle > self.cycle or read.addr & ~(BEAT_BYTES - 1) in self.r_hold:
                if not self.reorder:
                    return None
                continue
            if any(older.arid == read.arid for older in list(self.reads)[:index]):
                continue
            del self.reads[index]
            return read
        return None

    def _pick_interleaved(self):
        candidates = []
        seen = set()
        for read in self.reads:
            if read.arid in seen:
                continue
            seen.add(read.arid)
            if read.ready_cycle <= self.cycle and read.addr & ~(BEAT_BYTES - 1) not in self.r_hold:
                candidates.append(read)
        if not candidates:
            return None
        read = self.random.choice(candidates)
        last = self._r_last
        if last is not None and last is not read and any(entry is last for entry in self.reads):
            self.r_interleaved += 1
        del self.reads[next(index for index, entry in enumerate(self.reads) if entry is read)]
        return read

    def _drive_r(self):
        if self._r_valid:
            return
        if self.current_read is None:
            self.current_read = self._pick_read()
        read = self.current_read
        if read is None or not self._go():
            if self._r_signal:
                self.r["rvalid"].value = 0
                self._r_signal = 0
            return
        self.r["rid"].value = read.arid
        self.r["rdata"].value = read.data[0]
        self.r["rresp"].value = int(read.resp)
        self.r["rlast"].value = int(len(read.data) == 1)
        self.r["rvalid"].value = 1
        self._r_valid = self._r_signal = 1

    # Write address, data and response

    def _sample_aw(self):
        if not (self._aw_ready and self.aw["awvalid"].value):
            return
        aw = self.aw
        write = _Write(int(aw["awid"].value), int(aw["awaddr"].value),
                       int(aw["awlen"].value) + 1, int(aw["awsize"].value),
                       int(aw["awburst"].value), bool(aw["awlock"].value), self.cycle)
        if write.burst != AxiBurstType.INCR:
            self.protocol_errors.append(f"{self.prefix}: AW burst type {write.burst}")
        self._check_attributes("AW", write.awid, write.addr, write.beats, write.size, write.lock,
                               int(aw["awcache"].value), int(aw["awprot"].value),
                               int(aw["awqos"].value))
        if (write.addr & 0xFFF) + write.beats * (1 << write.size) > 0x1000:
            self.protocol_errors.append(f"{self.prefix}: AW burst at {write.addr:#x} crosses 4 KiB")
        if self.split and write.beats != 1:
            self.protocol_errors.append(f"{self.prefix} AW {write.addr:#x}: split-mode write of "
                                        f"{write.beats} beats")
        if write.awid == 0b1000:
            self.atomics_open += 1
            if self.atomics_open > 1:
                self.protocol_errors.append(f"{self.prefix}: two atomics outstanding")
        self._open(write, 1)
        self.writes.append(write)
        for callback in self.on_write_address:
            callback(write)
        if self.outstanding_writes > self.max_outstanding:
            self.protocol_errors.append(f"{self.prefix}: {self.outstanding_writes} writes outstanding")
        self.peak_writes = max(self.peak_writes, self.outstanding_writes)

    def _open(self, write, delta):
        for addr in beat_addresses(write.addr, write.beats, write.size, write.burst):
            word = addr & ~7
            self.open_words[word] = self.open_words.get(word, 0) + delta
            if not self.open_words[word]:
                del self.open_words[word]
        if self.image.in_device(write.addr):
            self.open_device_writes += delta

    def _sample_w(self):
        if not (self._w_ready and self.w["wvalid"].value):
            return
        self.w_beats.append((int(self.w["wdata"].value), int(self.w["wstrb"].value),
                             bool(self.w["wlast"].value), self.cycle))

    def _complete_writes(self):
        while self.writes and len(self.w_beats) >= self.writes[0].beats:
            write = self.writes.popleft()
            beats = [self.w_beats.popleft() for _ in range(write.beats)]
            if not beats[-1][2] or any(beat[2] for beat in beats[:-1]):
                self.protocol_errors.append(f"{self.prefix}: WLAST wrong for burst at {write.addr:#x}")
            write.data = [(data, strb) for data, strb, _, _ in beats]
            if self.split and write.beats == 1:
                width = 1 << write.size
                expected = ((1 << width) - 1) << (write.addr & 7)
                if beats[0][1] != expected:
                    self.protocol_errors.append(f"{self.prefix} W {write.addr:#x}: WSTRB "
                                                f"{beats[0][1]:08b}, expected {expected:08b}")
            latency = self.latency if self.write_latency is None else self.write_latency
            latency = self.write_latency_by_id.get(write.awid, latency)
            write.ready_cycle = max(write.accept_cycle + latency, beats[-1][3] + 1)
            self.b_queue.append(write)

    def _drive_aw_w(self):
        aw_ready = int(self.outstanding_writes < self.max_outstanding and self._go()
                       and not self.write_hold)
        if aw_ready != self._aw_ready:
            self.awready.value = aw_ready
            self._aw_ready = aw_ready
        w_ready = int(len(self.w_beats) < 16 * 8 and self._go())
        if w_ready != self._w_ready:
            self.wready.value = w_ready
            self._w_ready = w_ready

    def _sample_b(self):
        if self._b_valid and self.bready.value:
            write = self._b_write
            if write is not self.b_queue[0]:
                self.b_reordered += 1
            del self.b_queue[next(index for index, entry in enumerate(self.b_queue)
                                  if entry is write)]
            self._b_write = None
            self._b_valid = 0
            self.undo = None
            for word in [word for word in self.b_gate if self._covers(write, word)]:
                del self.b_gate[word]
                self.b_cycles[word] = self.cycle
            race = self.races[0] if self.races else None
            if race is not None and race.decided and race.b_cycle is None \
                    and self._covers(write, race.word):
                race.b_cycle = self.cycle
                self._race_finish()
            self._open(write, -1)
            if write.awid == 0b1000:
                self.atomics_open -= 1
            for callback in self.on_write:
                callback(write)

    def _drive_b(self):
        if self._b_valid:
            if not self.bready.value and not self._reported_bready and self.reset_n.value:
                self._reported_bready = True
                self.protocol_errors.append(f"{self.prefix}: BREADY low outside reset")
            return
        head = self._next_b()
        held, placed = self._race_b_held(head) if head is not None else (False, False)
        release = self._release_cycle(head) if head is not None else None
        if release is not None:
            held, placed = release is False or self.cycle < release, release is not False
        if head is None or held or (not placed and (head.ready_cycle > self.cycle or self.b_hold
                                                    or not self._go())):
            if self._b_signal:
                self.b["bvalid"].value = 0
                self._b_signal = 0
            return
        addresses = beat_addresses(head.addr, head.beats, head.size, head.burst)
        if self.stale_reads:
            self.undo = {lane: int.from_bytes(self.image.read_bytes(lane, BEAT_BYTES), "little")
                         for lane in {addr & ~(BEAT_BYTES - 1) for addr in addresses}
                         if self.image.in_ram(lane, BEAT_BYTES)}
        head.resp = self.image.write_burst(self.prefix, head.awid, addresses, head.size,
                                           head.data, head.lock)
        self.b["bid"].value = head.awid
        self.b["bresp"].value = int(head.resp)
        self.b["bvalid"].value = 1
        self._b_valid = self._b_signal = 1
        self._b_write = head

    def _next_b(self):
        """The write whose B goes next: the head of the queue, or with
        b_reorder the first ready write that is the oldest of its ID."""
        if not self.b_queue:
            return None
        if self.b_reorder:
            seen = set()
            for write in self.b_queue:
                if write.awid in seen:
                    continue
                seen.add(write.awid)
                if write.ready_cycle <= self.cycle:
                    return write
        return self.b_queue[0]
