# =============================================================================
# ref_model.py
# Transaction-level reference model of the subsystem
# =============================================================================

from collections import deque
from dataclasses import dataclass

# -----------------------------------------------------------------------------
# Constants from the specification
# -----------------------------------------------------------------------------

MODE_SPLIT = 0
MODE_DETECT = 1
MODE_ROLLBACK = 2

FAULT_HEALTHY = 0b01
FAULT_ESCALATED = 0b10

ERR_BUS_WRITE = 10
ERR_SRC_STORE_BUFFER = 4
ERR_SRC_BUS = 6

IRQ_BUS_ERR_BIT = 3

STATUS_MODE = 0x3
STATUS_MODE_BUSY = 1 << 2
STATUS_RUNNING = 1 << 3
STATUS_ESCALATED = 1 << 4
STATUS_SELFTEST_BUSY = 1 << 5
STATUS_SELFTEST_FAIL = 1 << 6
STATUS_BUS_ERR = 1 << 7

CTRL_START = 1 << 0
CTRL_SELFTEST = 1 << 1
CTRL_ERR_CLR = 1 << 2
CTRL_CNT_CLR = 1 << 3
CTRL_BUSERR_CLR = 1 << 4

ERR_INFO_VALID = 1 << 31

RESP_OKAY = 0
RESP_EXOKAY = 1
RESP_SLVERR = 2
RESP_DECERR = 3

# -----------------------------------------------------------------------------
# Register map
# -----------------------------------------------------------------------------


@dataclass(frozen=True)
class Register:
    name: str
    offset: int
    access: str
    reset: int
    mask: int
    volatile: bool = False


def _legal_range(low, high):
    return lambda value, regs: low <= value <= high


def _build_registers():
    regs = [
        Register("ID", 0x000, "RO", 0x4B55_0100, 0),
        Register("CTRL", 0x004, "WO", 0, 0x1F),
        Register("MODE", 0x008, "RW", 0, 0x3),
        Register("STATUS", 0x00C, "RO", 0, 0, volatile=True),
        Register("SKEW", 0x010, "RW", 2, 0x7),
        Register("IRQ_EN", 0x014, "RW", 1, 0x1),
        Register("LOCK_PC_LO", 0x018, "RW", 0x8000_0000, 0xFFFF_FFFF),
        Register("LOCK_PC_HI", 0x01C, "RW", 0, 0xFFFF_FFFF),
        Register("SPLIT_PC0_LO", 0x020, "RW", 0x8000_0000, 0xFFFF_FFFF),
        Register("SPLIT_PC0_HI", 0x024, "RW", 0, 0xFFFF_FFFF),
        Register("SPLIT_PC1_LO", 0x028, "RW", 0x8000_0000, 0xFFFF_FFFF),
        Register("SPLIT_PC1_HI", 0x02C, "RW", 0, 0xFFFF_FFFF),
        Register("DIST_MIN", 0x030, "RW", 128, 0xFFFF_FFFF),
        Register("DIST_MAX", 0x034, "RW", 1024, 0xFFFF_FFFF),
        Register("MARK1", 0x038, "RW", 8, 0xFFFF_FFFF),
        Register("MARK2", 0x03C, "RW", 32, 0xFFFF_FFFF),
        Register("UTIL_MARKS", 0x040, "RW", 0x0030_0006, 0x007F_000F),
        Register("STORE_THRESH", 0x044, "RW", 16, 0x3F),
        Register("STORE_AGE", 0x048, "RW", 256, 0xFFFF),
        Register("RETRY_LIMIT", 0x04C, "RW", 3, 0xFF),
        Register("CRC_WATCHDOG", 0x050, "RW", 512, 0xFFFF),
        Register("ACK_TIMEOUT", 0x054, "RW", 1024, 0xFFFF),
    ]
    for n in range(8):
        base = 0x080 + 16 * n
        regs += [
            Register(f"DEV{n}_BASE_LO", base + 0x0, "RW", 0, 0xFFFF_FFFF),
            Register(f"DEV{n}_BASE_HI", base + 0x4, "RW", 0, 0x8000_00FF),
            Register(f"DEV{n}_LIMIT_LO", base + 0x8, "RW", 0, 0xFFFF_FFFF),
            Register(f"DEV{n}_LIMIT_HI", base + 0xC, "RW", 0, 0xFF),
        ]
    regs += [
        Register("ERR_INFO", 0x100, "RO", 0, 0, volatile=True),
        Register("ERR_ADDR_LO", 0x104, "RO", 0, 0, volatile=True),
        Register("ERR_ADDR_HI", 0x108, "RO", 0, 0, volatile=True),
        Register("ERR_COUNT", 0x10C, "RO", 0, 0, volatile=True),
        Register("BUS_ERR_ADDR_LO", 0x110, "RO", 0, 0, volatile=True),
        Register("BUS_ERR_ADDR_HI", 0x114, "RO", 0, 0, volatile=True),
        Register("ROLLBACK_LOG", 0x118, "RO", 0, 0, volatile=True),
        Register("CNT_EPOCHS", 0x120, "RO", 0, 0, volatile=True),
        Register("CNT_MISMATCH", 0x124, "RO", 0, 0, volatile=True),
        Register("CNT_ROLLBACK", 0x128, "RO", 0, 0, volatile=True),
        Register("CNT_ESCALATE", 0x12C, "RO", 0, 0, volatile=True),
        Register("CNT_ECC", 0x130, "RO", 0, 0, volatile=True),
        Register("CNT_REPLAY", 0x134, "RO", 0, 0, volatile=True),
        Register("CNT_CYCLES", 0x138, "RO", 0, 0, volatile=True),
        Register("CNT_GATED", 0x13C, "RO", 0, 0, volatile=True),
    ]
    for k in range(7):
        regs.append(Register(f"CNT_STALL{k}", 0x140 + 4 * k, "RO", 0, 0, volatile=True))
    for s in range(8):
        regs.append(Register(f"CNT_BANK{s}", 0x160 + 4 * s, "RO", 0, 0, volatile=True))
    regs.append(Register("BANK_STATE", 0x180, "RO", 0, 0, volatile=True))
    return regs


REGISTERS = _build_registers()
REG_BY_NAME = {reg.name: reg for reg in REGISTERS}
REG_BY_OFFSET = {reg.offset: reg for reg in REGISTERS}

# Counters that run from reset on, so their reset value is not zero by the
# time software can read them
FREE_RUNNING = {"CNT_CYCLES", "CNT_GATED"}

# Offsets between and after the mapped registers, all word aligned
UNMAPPED_OFFSETS = sorted(set(range(0x058, 0x080, 4)) | {0x11C, 0x15C}
                          | set(range(0x184, 0x1000, 0x7C)) | {0xFFC})


def _illegal(name, value, regs):
    if name == "MODE":
        return value == 3
    if name == "SKEW":
        return not 1 <= value <= 4
    if name == "STORE_THRESH":
        return not 1 <= value <= 48
    if name == "DIST_MIN":
        return value == 0
    if name == "DIST_MAX":
        return value < regs["DIST_MIN"]
    if name == "UTIL_MARKS":
        return not (1 <= value & 0xF <= 8 and 1 <= value >> 16 & 0x7F <= 64)
    if name == "RETRY_LIMIT":
        return value == 0
    return False


class RegModel:
    """Values and access outcome of the APB registers.

    Volatile registers (status, error log, counters) are predicted only
    where the model knows them. read() returns None for an unknown value.
    """

    def __init__(self):
        self.reset()

    def reset(self):
        self.values = {reg.name: reg.reset for reg in REGISTERS if reg.access == "RW"}
        self.started = False
        self.mode = MODE_SPLIT
        self.mode_busy = False
        self.bus_err = False
        self.bus_err_addr = 0
        self.bus_err_epoch = 0
        self.err_info = 0
        self.err_epoch = 0
        self.err_addr = 0
        self.err_count = 0

    def status(self):
        value = self.mode
        value |= STATUS_MODE_BUSY if self.mode_busy else 0
        value |= STATUS_RUNNING if self.started and not self.mode_busy else 0
        value |= STATUS_BUS_ERR if self.bus_err else 0
        return value

    def read(self, offset):
        """Returns (value or None, pslverr)."""
        reg = REG_BY_OFFSET.get(offset)
        if reg is None:
            return 0, True
        if reg.access == "RW":
            return self.values[reg.name], False
        if reg.access == "WO":
            return 0, False
        if not reg.volatile:
            return reg.reset, False
        if reg.name == "STATUS":
            return self.status(), False
        if reg.name == "BUS_ERR_ADDR_LO":
            return self.bus_err_addr & 0xFFFF_FFFF, False
        if reg.name == "BUS_ERR_ADDR_HI":
            if self.bus_err_epoch is None:
                return None, False
            return (self.bus_err_addr >> 32) & 0xFF | self.bus_err_epoch << 8, False
        if reg.name == "ERR_INFO":
            if self.err_epoch is None:
                return None, False
            return self.err_info, False
        if reg.name == "ERR_ADDR_LO":
            return self.err_addr & 0xFFFF_FFFF, False
        if reg.name == "ERR_ADDR_HI":
            return (self.err_addr >> 32) & 0xFF, False
        if reg.name == "ERR_COUNT":
            return self.err_count, False
        return None, False

    def merge(self, name, data, strb):
        old = self.values[name]
        mask = 0
        for byte in range(4):
            if strb >> byte & 1:
                mask |= 0xFF << (8 * byte)
        return ((old & ~mask) | (data & mask)) & REG_BY_NAME[name].mask

    def write(self, offset, data, strb=0xF):
        """Applies a write and returns the expected PSLVERR."""
        reg = REG_BY_OFFSET.get(offset)
        if reg is None or reg.access == "RO":
            return True
        if reg.name == "CTRL":
            self._ctrl(data & strb_mask(strb))
            return False
        if reg.name in ("MODE", "SKEW") and self.mode_busy:
            return True
        value = self.merge(reg.name, data, strb)
        if _illegal(reg.name, value, self.values):
            return True
        self.values[reg.name] = value
        return False

    def _ctrl(self, bits):
        if bits & CTRL_START and not self.started:
            self.started = True
            self.mode = self.values["MODE"]
        if bits & CTRL_ERR_CLR:
            self.err_info = self.err_epoch = self.err_addr = self.err_count = 0
        if bits & CTRL_BUSERR_CLR:
            self.bus_err = False

    def write_error(self, awaddr, lockstep=False):
        """A B response with SLVERR on a store. In lockstep the store
        buffer logs it, and the model does not know the store's epoch, so
        ERR_INFO and BUS_ERR_ADDR_HI read as unknown."""
        self.bus_err = True
        self.bus_err_addr = awaddr
        self.bus_err_epoch = None if lockstep else 0
        if self.err_info & ERR_INFO_VALID == 0:
            source = ERR_SRC_STORE_BUFFER if lockstep else ERR_SRC_BUS
            self.err_info = ERR_INFO_VALID | ERR_BUS_WRITE | (source << 12)
            self.err_epoch = None if lockstep else 0
            self.err_addr = awaddr
        self.err_count = min(self.err_count + 1, 0xFFFF_FFFF)

    def irq_bus_err(self):
        return int(self.bus_err and self.values["IRQ_EN"] & 1)

    def fault_pair(self):
        return FAULT_HEALTHY

    def split_pc(self, core):
        lo = self.values[f"SPLIT_PC{core}_LO"]
        hi = self.values[f"SPLIT_PC{core}_HI"]
        return hi << 32 | lo


def strb_mask(strb):
    return sum(0xFF << (8 * byte) for byte in range(4) if strb >> byte & 1)


# -----------------------------------------------------------------------------
# Memory image and write order of one AXI set
# -----------------------------------------------------------------------------


def store_bytes(stores):
    """Expands (index, addr, size, data) stores into (addr, byte) in order."""
    result = []
    for _, addr, size, data in stores:
        for byte in range(1 << size):
            result.append((addr + byte, (data >> (8 * byte)) & 0xFF))
    return result


def performed_writes(write_log):
    """AXI writes that changed memory, as (addr, size, data) per beat."""
    result = []
    for record in write_log:
        if record.resp in (RESP_SLVERR, RESP_DECERR):
            continue
        if record.exclusive and record.resp != RESP_EXOKAY:
            continue
        strb = record.strb
        if strb == 0:
            continue
        low = (strb & -strb).bit_length() - 1
        count = bin(strb).count("1")
        value = int.from_bytes(record.data, "little")
        lane = record.addr & ~7
        result.append((lane + low, count, (value >> (8 * low)) & ((1 << (8 * count)) - 1)))
    return result


class SetModel:
    """Expected effect of one program on the memory of its AXI set."""

    def __init__(self, trace, initial_segments, ram_base, ram_size,
                 device_base, device_size, failed_writes=()):
        self.trace = trace
        self.ram_base = ram_base
        self.ram_size = ram_size
        self.device_base = device_base
        self.device_size = device_size
        self.initial = bytearray(ram_size)
        for addr, data in initial_segments:
            offset = addr - ram_base
            if 0 <= offset < ram_size:
                self.initial[offset:offset + len(data)] = data[:ram_size - offset]
        self.failed = set(failed_writes)
        self.stores = [store for store in trace.stores() if store[0] not in self.failed]

    def written_addresses(self):
        return {addr for addr, _ in store_bytes(self.stores)}

    def final_ram(self):
        image = bytearray(self.initial)
        for addr, value in store_bytes(self.stores):
            offset = addr - self.ram_base
            if 0 <= offset < self.ram_size:
                image[offset] = value
        return image

    def final_device(self):
        image = {}
        for addr, value in store_bytes(self.stores):
            if self.device_base <= addr < self.device_base + self.device_size:
                image[addr] = value
        return image

    def compare_ram(self, ram):
        """Mismatching bytes among those the program wrote, as strings."""
        expected = self.final_ram()
        errors = []
        for addr in sorted(self.written_addresses()):
            offset = addr - self.ram_base
            if 0 <= offset < self.ram_size and ram[offset] != expected[offset]:
                errors.append(f"{addr:#x}: expected {expected[offset]:#04x} got {ram[offset]:#04x}")
        return errors

    def compare_write_order(self, write_log):
        """Performed AXI writes against the program's stores, in order.

        Split mode writes one beat per store, so the two sequences must be
        equal element by element.
        """
        observed = performed_writes(write_log)
        expected = [(addr, 1 << size, data) for _, addr, size, data in self.stores]
        errors = []
        for position, (want, got) in enumerate(zip(expected, observed)):
            if want != got:
                errors.append(f"write {position}: expected {_fmt(want)} got {_fmt(got)}")
                break
        if len(expected) != len(observed):
            errors.append(f"{len(expected)} stores in the program, {len(observed)} AXI writes performed")
        return errors

    def unexpected_writes(self, write_log):
        allowed = self.written_addresses()
        errors = []
        for addr, count, _ in performed_writes(write_log):
            for byte in range(count):
                if addr + byte not in allowed:
                    errors.append(f"write to {addr + byte:#x} that the program never made")
                    break
        return errors

    def device_reads(self):
        return self.trace.device_reads()


def _fmt(write):
    addr, count, data = write
    return f"[{addr:#x} {count}B {data:#x}]"


# -----------------------------------------------------------------------------
# Store scoreboard
# -----------------------------------------------------------------------------


@dataclass
class RetiredStore:
    seq: int
    addr: int
    size: int
    data: int
    epoch: int = 0
    verified: bool = False


class StoreScoreboard:
    """Retired stores against AXI writes of one set.

    In split mode every write is checked against the next store in program
    order. With gating on (lockstep), a write is also an error unless its
    store's epoch has verified, and a store is never matched twice.
    """

    def __init__(self, name, gating=False):
        self.name = name
        self.gating = gating
        self.pending = deque()
        self.seq = 0
        self.matched = 0
        self.errors = []

    def reset(self):
        self.pending.clear()

    def retire(self, addr, size, data, epoch=0):
        self.pending.append(RetiredStore(self.seq, addr, size, data, epoch))
        self.seq += 1

    def verify_epoch(self, epoch):
        for store in self.pending:
            if store.epoch == epoch:
                store.verified = True

    def squash_unverified(self):
        self.pending = deque(store for store in self.pending if store.verified)

    def axi_write(self, addr, size, data):
        if not self.pending:
            self.errors.append(f"{self.name}: write {_fmt((addr, size, data))} with no store pending")
            return
        store = self.pending[0]
        want = (store.addr, 1 << store.size, store.data & ((1 << (8 << store.size)) - 1))
        if want != (addr, size, data):
            self.errors.append(f"{self.name}: store {store.seq} expected {_fmt(want)} got "
                               f"{_fmt((addr, size, data))}")
        if self.gating and not store.verified:
            self.errors.append(f"{self.name}: store {store.seq} on AXI before its epoch verified")
        self.pending.popleft()
        self.matched += 1

    def check_drained(self):
        if self.pending:
            return [f"{self.name}: {len(self.pending)} stores never written, first "
                    f"{_fmt((self.pending[0].addr, 1 << self.pending[0].size, self.pending[0].data))}"]
        return []


# -----------------------------------------------------------------------------
# Rollback restore
# -----------------------------------------------------------------------------

# Register writes of one restore: 31 integer, 32 FP and 32 CSR entries
RESTORE_WRITES = 95

CSR_MCYCLE = 0xB00
CSR_MINSTRET = 0xB02
DEST_CSR = 3


def instret_mirror(trace, start=0):
    """Value of the block's instret mirror before each step from start on,
    as a list indexed by step (entries before start are None).

    The mirror is zero at lockstep entry (step start), loaded with the
    value of a record that writes minstret without the writing
    instruction's own increment, and otherwise incremented by every
    instruction that completes without a trap. It is not the retirement
    count, which also counts traps.
    """
    values = [None] * start
    value = 0
    for step in trace.steps[start:]:
        values.append(value)
        loads = [rec.wdata for rec in step.records
                 if rec.dest == DEST_CSR and rec.dest_idx == CSR_MINSTRET]
        if loads:
            value = loads[-1]
        elif step.trap is None:
            value += 1
    values.append(value)
    return values


def mcycle_written(trace, first, end):
    """Steps in [first, end) that write mcycle."""
    return [step.index for step in trace.steps[first:end]
            if any(rec.dest == DEST_CSR and rec.dest_idx == CSR_MCYCLE for rec in step.records)]


def restore_state(trace, index, mirror):
    """Every register a restore to step index must write, with its value,
    except mcycle, whose value follows the clock. minstret comes from the
    instret mirror, everything else from Spike's state before the step."""
    state = trace.state_at(index)
    state[(DEST_CSR, CSR_MINSTRET)] = mirror[index]
    del state[(DEST_CSR, CSR_MCYCLE)]
    return state


# -----------------------------------------------------------------------------
# Stall causes
# -----------------------------------------------------------------------------

STALL_CAUSES = ("SB_FULL", "DRAIN", "NO_SLOT", "BANK_WAKE", "ROLLBACK", "MODE", "BUS")
STALL_SB_FULL, STALL_DRAIN, STALL_NO_SLOT, STALL_BANK_WAKE = 0, 1, 2, 3
STALL_ROLLBACK, STALL_MODE, STALL_BUS = 4, 5, 6

# A cycle that the counters may or may not have counted yet (next to a clear
# or a read) carries this extra bit.
UNCOUNTED = 7
ANY_CAUSE = (1 << len(STALL_CAUSES)) - 1

DOP_STORE = 1
DRAIN_OPS = frozenset((2, 3, 4, 5, 6))
REQUEST_QUEUE_DEPTH = 2

# A B response frees its entries within this many cycles, and the cause
# table gives no cycle for it
FREE_SLACK = 4

# Cycles on either side of a window edge, a clear or a read that the model
# leaves to either side, because the specification names the event but the
# ports show it a cycle or two apart
EDGE = 2
RESUME_TAIL = 6

# Counter timing at a clear and a read (Interface, Counters). A stall in
# cycle t is in the count from t + COUNT_LAG, a read returns the stall cycles
# up to the first cycle of its access phase less COUNT_LAG, and a clear drops
# those up to its first access cycle less CLEAR_LAG. Without exact timing,
# the cycles next to a clear or a read may fall on either side.
EXACT_TIMING = True
COUNT_LAG = 4
CLEAR_LAG = 2

# Every APB transfer has one wait state, so its access phase starts in the
# cycle before PREADY
ACCESS_WAIT = 1

# The first cycle after the release of rst_ni is not counted. The monitor
# samples the release at one of the two edges after it, so both may hold it.
RELEASE_EDGES = 2

REG_CTRL, REG_MODE, REG_STATUS = 0x004, 0x008, 0x00C
REG_CNT_STALL0 = 0x140


def bits(*causes):
    mask = 0
    for cause in causes:
        mask |= 1 << cause
    return mask


def cause_names(mask):
    names = [str(k) for k in range(len(STALL_CAUSES)) if mask >> k & 1]
    if mask >> UNCOUNTED & 1:
        names.append("uncounted")
    return "{" + ",".join(names) + "}"


def hall_excess(counts, masks):
    """The first set of causes to which counts give more cycles than the
    masks allow it, as (set, claimed, allowed), or None when one allowed
    cause per cycle can give exactly counts (Hall's condition)."""
    width = len(counts)
    for subset in range(1, 1 << width):
        claimed = sum(counts[k] for k in range(width) if subset >> k & 1)
        allowed = sum(1 for mask in masks if mask & subset)
        if claimed > allowed:
            return subset, claimed, allowed
    return None


@dataclass
class PortSample:
    """Ports of one cycle, as seen at the rising edge that ends it."""
    rst_n: int = 1
    dreq_valid: int = 0
    dreq_ready: int = 0
    dreq_op: int = 0
    dreq_addr: int = 0
    halt_req: int = 0
    halt_drain: int = 0
    fault: int = FAULT_HEALTHY
    aw_valid: int = 0
    aw_ready: int = 0
    aw_id: int = 0
    aw_len: int = 0
    w_valid: int = 0
    w_ready: int = 0
    w_last: int = 0
    b_valid: int = 0
    b_ready: int = 0
    b_id: int = 0
    apb_done: int = 0
    apb_write: int = 0
    apb_addr: int = 0
    apb_wdata: int = 0
    apb_strb: int = 0xF
    apb_rdata: int = 0
    apb_error: int = 0


@dataclass
class StallRecord:
    cycle: int
    mask: int
    tag: str


@dataclass
class ModeWindow:
    """A start or mode change from the register write until it is over."""
    opened: int
    source: int
    target: int
    halted: bool = False
    closing: int = None


class StallModel:
    """Cause of every leading-core stall cycle from the ports, as the set of
    causes that the counter table allows for it, checked against each read
    of CNT_STALL0 to CNT_STALL6.

    The queue head is the older of the last two requests taken, because
    ready is low only while the two-entry queue is full, and it leaves in a
    stall cycle exactly when ready is high in the next cycle. The store
    buffer holds the stores taken, less those in the queue, less the beats
    of AWID 0 writes whose B response has been taken. After a rollback the
    squashed stores are not seen, so the count is then an upper bound only.
    """

    def __init__(self, sb_entries=64, axi_outstanding=16, exact_timing=EXACT_TIMING):
        self.sb_entries = sb_entries
        self.axi_outstanding = axi_outstanding
        self.exact_timing = exact_timing
        self.errors = []
        self.checks = []
        self.reset()

    def reset(self):
        self.cycle = 0
        self.records = []
        self.pending = None
        self.clear_cycle = None
        self.started = False
        self.mode_reg = MODE_SPLIT
        self.mode = MODE_SPLIT
        self.window = None
        self.window_tail = None
        self.rollback = None
        self.rollback_tail = None
        self.rolled_back = False
        self.escalated = False
        self.last_halt = 1
        self.queue = deque(maxlen=REQUEST_QUEUE_DEPTH)
        self.stores = 0
        self.freed = 0
        self.freed_history = deque([0] * (FREE_SLACK + 1), maxlen=FREE_SLACK + 1)
        self.write_bursts = deque()
        self.w_owners = deque()
        self.outstanding = 0
        self.unacked_beats = 0
        self.devices = {}
        self.reads = {}

    # Register writes and reads seen on APB

    def device_ranges(self):
        ranges = []
        for n in range(8):
            base_hi = self.devices.get((n, 1), 0)
            if not base_hi >> 31 & 1:
                continue
            base = (base_hi & 0xFF) << 32 | self.devices.get((n, 0), 0)
            limit = (self.devices.get((n, 3), 0) & 0xFF) << 32 | self.devices.get((n, 2), 0)
            ranges.append((base, limit))
        return ranges

    def in_device(self, addr):
        return any(base <= addr <= limit for base, limit in self.device_ranges())

    def apb(self, s):
        addr = s.apb_addr & 0xFFC
        if s.apb_write:
            if s.apb_error:
                return
            # MODE and CTRL sit in byte 0, which an unstrobed write leaves alone
            wdata = s.apb_wdata & strb_mask(s.apb_strb)
            if 0x080 <= addr < 0x100:
                key = ((addr - 0x080) // 16, (addr & 0xF) // 4)
                mask = strb_mask(s.apb_strb)
                old = self.devices.get(key, 0)
                self.devices[key] = (old & ~mask) | (s.apb_wdata & mask)
            elif addr == REG_MODE:
                if not s.apb_strb & 1:
                    return
                value = wdata & 0x3
                if not self.started:
                    self.mode_reg = value
                elif self.window is None:
                    self.open_window(self.mode, value)
            elif addr == REG_CTRL:
                if wdata & CTRL_START and not self.started:
                    self.started = True
                    self.open_window(None, self.mode_reg)
                if wdata & CTRL_CNT_CLR:
                    self.clear()
            return
        if addr == REG_STATUS:
            busy = s.apb_rdata & STATUS_MODE_BUSY
            window = self.window
            if window is not None and not busy and self.cycle > window.opened + EDGE:
                self.mode = s.apb_rdata & STATUS_MODE
                self.close_window()
            elif window is None and self.started:
                self.mode = s.apb_rdata & STATUS_MODE
        elif REG_CNT_STALL0 <= addr < REG_CNT_STALL0 + 4 * len(STALL_CAUSES):
            self.reads[(addr - REG_CNT_STALL0) // 4] = (self.cycle, s.apb_rdata)
            if len(self.reads) == len(STALL_CAUSES):
                self.check(self.reads)
                self.reads = {}

    def open_window(self, source, target):
        self.window = ModeWindow(self.cycle, source, target, halted=bool(self.last_halt))
        self.widen(self.cycle - EDGE, bits(STALL_MODE))

    def close_window(self):
        window = self.window
        self.window = None
        if window.target != MODE_SPLIT and window.source in (None, MODE_SPLIT):
            self.sync_store_buffer()
        self.mode = window.target
        self.window_tail = self.cycle + RESUME_TAIL

    def clear(self):
        """CTRL.CNT_CLR: cycles before the clear leave the count, and those
        next to it may fall on either side."""
        if self.exact_timing:
            last = self.cycle - ACCESS_WAIT - CLEAR_LAG
            self.records = [record for record in self.records if record.cycle > last]
            self.reads = {}
            return
        first = self.cycle - EDGE
        self.records = [record for record in self.records if record.cycle >= first]
        for record in self.records:
            record.mask |= 1 << UNCOUNTED
        self.clear_cycle = self.cycle
        self.reads = {}

    def sync_store_buffer(self):
        """Lockstep entry waits for every AXI transaction, so the store
        buffer starts empty."""
        self.stores = 0
        self.freed = 0
        self.freed_history = deque([0] * (FREE_SLACK + 1), maxlen=FREE_SLACK + 1)
        self.rolled_back = False

    def widen(self, first, mask):
        for record in reversed(self.records):
            if record.cycle < first:
                break
            record.mask |= mask
        if self.pending is not None and self.pending[0] >= first:
            self.pending = (self.pending[0], self.pending[1] | mask, self.pending[2],
                            self.pending[3])

    # Cause of one stall cycle

    def lockstep(self):
        return self.mode != MODE_SPLIT

    def rollback_mode(self):
        window = self.window
        return self.mode == MODE_ROLLBACK or (window is not None and MODE_ROLLBACK in
                                              (window.source, window.target))

    def store_causes(self, s, device):
        hold = bits(STALL_NO_SLOT) | (bits(STALL_BANK_WAKE) if self.rollback_mode() else 0)
        if device:
            hold |= bits(STALL_DRAIN)
        queued = sum(1 for op, _ in self.queue if op == DOP_STORE)
        least = self.stores - queued - self.freed
        most = self.stores - queued - self.freed_history[0]
        if most < self.sb_entries:
            return hold, f"store at the head, buffer below full ({least} to {most} entries)"
        full = least >= self.sb_entries and not self.rolled_back

        # What holds the drain in this cycle
        aw_held = s.aw_valid and not s.aw_ready
        w_held = s.w_valid and not s.w_ready
        w_owner = self.w_owners[0][0] if self.w_owners else (s.aw_id if s.aw_valid else None)
        unwritten = most > self.unacked_beats
        at_limit = self.outstanding >= self.axi_outstanding - 1 and not s.aw_valid and unwritten
        if (aw_held and s.aw_id == 0) or (w_held and w_owner == 0):
            drain, what = bits(STALL_BUS), "drain held by the SoC"
        elif aw_held or w_held or at_limit:
            drain, what = bits(STALL_SB_FULL, STALL_BUS), "drain held by an atomic or the write limit"
        else:
            drain, what = bits(STALL_SB_FULL), "drain not held by the SoC"
        detail = (f"AWVALID {s.aw_valid} AWREADY {s.aw_ready} AWID {s.aw_id} WVALID {s.w_valid} "
                  f"WREADY {s.w_ready}, {self.outstanding} writes outstanding")
        if full:
            return drain, f"store at the head, buffer full, {what} ({detail})"
        return drain | hold, f"store at the head, buffer {least} to {most} of {self.sb_entries}, {what} ({detail})"

    def head_causes(self, s):
        if not self.lockstep():
            return bits(STALL_BUS), "split mode"
        if len(self.queue) < REQUEST_QUEUE_DEPTH:
            return ANY_CAUSE, "fewer than two requests taken since the queue emptied"
        op, addr = self.queue[0]
        device = self.in_device(addr)
        if op == DOP_STORE:
            return self.store_causes(s, device)
        if op in DRAIN_OPS or device:
            mask = bits(STALL_DRAIN, STALL_NO_SLOT)
            if self.rollback_mode():
                mask |= bits(STALL_BANK_WAKE)
            return mask, f"drain point (op {op}) at the head"
        return bits(STALL_BUS), f"request (op {op}) at the head"

    def classify(self, s):
        """Causes allowed for a stall cycle, and whether the leave rule of
        the head applies to it."""
        if self.escalated:
            return ANY_CAUSE, False, "after an escalation"
        head, tag = self.head_causes(s)
        cycle = self.cycle
        if self.rollback is not None:
            if cycle > self.rollback + EDGE - 1:
                return bits(STALL_ROLLBACK), False, "rollback"
            return bits(STALL_ROLLBACK) | head, True, f"rollback start, {tag}"
        window = self.window
        if window is not None:
            strict = bits(STALL_MODE)
            if window.source == MODE_ROLLBACK:
                strict |= bits(STALL_ROLLBACK)
            if s.halt_req and window.halted and cycle > window.opened + EDGE:
                return strict, False, "mode change, leading core halted"
            return strict | head, True, f"mode change, {tag}"
        if self.rollback_tail is not None and cycle <= self.rollback_tail:
            return bits(STALL_ROLLBACK) | head, True, f"rollback end, {tag}"
        if self.window_tail is not None and cycle <= self.window_tail:
            return bits(STALL_MODE) | head, True, f"mode change end, {tag}"
        return head, True, tag

    # One cycle

    def sample(self, s):
        if not s.rst_n:
            self.reset()
            return
        self.cycle += 1
        cycle = self.cycle

        # The previous stall cycle, now that ready tells whether the head left
        if self.pending is not None:
            when, mask, leave_rule, tag = self.pending
            if leave_rule and s.dreq_ready and mask != ANY_CAUSE:
                mask = mask & bits(STALL_ROLLBACK, STALL_MODE) | bits(STALL_BUS)
                tag = "head leaves the queue"
            if self.clear_cycle is not None and when <= self.clear_cycle + 1:
                mask |= 1 << UNCOUNTED
            if when <= RELEASE_EDGES:
                mask |= 1 << UNCOUNTED
            self.records.append(StallRecord(when, mask, tag))
            self.pending = None

        # Halts of the leading core and the fault pair
        if s.fault != FAULT_HEALTHY and not self.escalated:
            self.escalated = True
            first = self.rollback if self.rollback is not None else cycle - 8
            self.widen(first - EDGE, ANY_CAUSE)
        if s.halt_req and not self.last_halt:
            if not s.halt_drain and self.lockstep():
                self.rollback = cycle
                self.rolled_back = True
                self.widen(cycle - EDGE, bits(STALL_ROLLBACK))
            elif self.window is not None:
                self.window.halted = True
            else:
                self.open_window(self.mode, self.mode)
                self.window.halted = True
            self.queue.clear()
        if not s.halt_req and self.last_halt:
            self.queue.clear()
            if self.rollback is not None:
                self.rollback = None
                self.rollback_tail = cycle + EDGE
            elif self.window is not None and self.window.halted:
                self.close_window()
        self.last_halt = s.halt_req

        # This cycle's stall
        if s.dreq_valid and not s.dreq_ready:
            mask, leave_rule, tag = self.classify(s)
            self.pending = (cycle, mask, leave_rule, tag)

        # Queue, store buffer and write channel after this edge
        if s.dreq_valid and s.dreq_ready and not (s.halt_req and not s.halt_drain):
            self.queue.append((s.dreq_op, s.dreq_addr))
            if self.lockstep() and s.dreq_op == DOP_STORE:
                self.stores += 1
        if s.aw_valid and s.aw_ready:
            self.outstanding += 1
            self.write_bursts.append((s.aw_id, s.aw_len + 1))
            self.w_owners.append([s.aw_id, s.aw_len + 1])
            if s.aw_id == 0:
                self.unacked_beats += s.aw_len + 1
        if s.w_valid and s.w_ready and self.w_owners:
            self.w_owners[0][1] -= 1
            if self.w_owners[0][1] == 0:
                self.w_owners.popleft()
        if s.b_valid and s.b_ready and self.write_bursts:
            self.outstanding -= 1
            ident, beats = self.write_bursts.popleft()
            if ident == 0:
                self.freed += beats
                self.unacked_beats -= beats
        self.freed_history.append(self.freed)

        if s.apb_done:
            self.apb(s)

    # Counter reads

    def check(self, reads):
        """Every stall cycle up to the reads must have one cause that the
        table allows it, and the counters must add up to such a choice. By
        Hall's theorem a choice exists exactly when, for every set of causes,
        the cycles that the counters put in the set are no more than the
        cycles allowed at least one cause of it."""
        first = min(cycle for cycle, _ in reads.values())
        last = max(cycle for cycle, _ in reads.values())
        counters = [reads[k][1] for k in range(len(STALL_CAUSES))]
        if self.exact_timing:
            records, masks = self.counted_records(reads)
        else:
            records, masks = self.edge_records(first, last)
        counts = list(counters) + [len(masks) - sum(counters)]
        self.checks.append(self.bounds(masks, counters, first))
        if counts[UNCOUNTED] < 0:
            self.errors.append(f"CNT_STALL0-6 read at cycles {first} to {last} sum to "
                               f"{sum(counters)}, but the leading core's request was held "
                               f"for {len(masks)} cycles")
            return
        excess = hall_excess(counts, masks)
        if excess is not None:
            self.errors.append(self.explain(*excess, counters, records, masks, first))

    def edge_records(self, first, last):
        """Stall cycles up to the last read, those near the first read
        allowed to be left out."""
        records = [record for record in self.records if record.cycle <= last]
        if self.pending is not None and self.pending[0] <= last:
            when, mask, _, tag = self.pending
            records.append(StallRecord(when, mask | bits(STALL_BUS) | 1 << UNCOUNTED, tag))
        masks = []
        for record in records:
            mask = record.mask
            if record.cycle > first - EDGE - 2:
                mask |= 1 << UNCOUNTED
            masks.append(mask)
        return records, masks

    def counted_records(self, reads):
        """Stall cycles that some counter read already counts. A cycle
        counted by only some of the reads may fall only in their causes,
        or in none."""
        cutoffs = [reads[k][0] - ACCESS_WAIT - COUNT_LAG for k in range(len(STALL_CAUSES))]
        records, masks = [], []
        for record in self.records:
            counted = bits(*(k for k, cutoff in enumerate(cutoffs) if record.cycle <= cutoff))
            if not counted:
                continue
            mask = record.mask & (counted | 1 << UNCOUNTED)
            if counted != ANY_CAUSE:
                mask |= 1 << UNCOUNTED
            records.append(record)
            masks.append(mask)
        return records, masks

    def bounds(self, masks, counters, first):
        low = [sum(1 for mask in masks if mask == 1 << k) for k in range(len(STALL_CAUSES))]
        high = [sum(1 for mask in masks if mask >> k & 1) for k in range(len(STALL_CAUSES))]
        return {"cycle": first, "counters": counters, "low": low, "high": high,
                "stall_cycles": len(masks)}

    def explain(self, subset, claimed, allowed, counters, records, masks, first):
        names = cause_names(subset)
        outside = [record for record, mask in zip(records, masks) if not mask & subset]
        cases = "; ".join(f"cycle {record.cycle}: {record.tag}, allowed {cause_names(record.mask)}"
                          for record in outside[:3])
        return (f"stall counters read at cycle {first}: CNT_STALL0-6 {counters} put {claimed} "
                f"cycles in causes {names}, but only {allowed} of the {len(masks)} stall cycles "
                f"may fall there. First of the {len(outside)} cycles that may not: {cases}")


# -----------------------------------------------------------------------------
# Lockstep load path
# -----------------------------------------------------------------------------

DOP_LOAD = 0
LOAD_IDS = 8


@dataclass
class LoadSample:
    """Leading-core data port, halt and AXI set 0 data master in one cycle,
    as seen at the rising edge that ends it."""
    rst_n: int = 1
    dreq_valid: int = 0
    dreq_ready: int = 0
    dreq: dict = None
    drsp: dict = None
    halt_req: int = 0
    halt_drain: int = 0
    ar: tuple = None
    r: tuple = None
    aw: tuple = None
    b: int = None


@dataclass
class BufferedStore:
    number: int
    addr: int
    width: int
    data: int
    written: bool = False


@dataclass
class LoadRecord:
    ident: int
    addr: int
    width: int
    pc: int
    taken: int
    forwarded: dict = None
    ar: int = None
    arid: int = None
    r: int = None
    rdata: int = 0
    rresp: int = RESP_OKAY
    response: int = None
    abandoned: bool = False

    @property
    def full(self):
        return self.forwarded is not None and len(self.forwarded) == self.width

    def describe(self):
        share = "untracked" if self.forwarded is None else \
            f"{len(self.forwarded)} of {self.width} bytes buffered"
        return (f"load id {self.ident} at {self.addr:#x} (pc {self.pc:#x}, taken at cycle "
                f"{self.taken}, {share})")


class LoadPathModel:
    """Lockstep normal loads of the leading core against the interface,
    Loads and Forwarding.

    Every normal load is read once on the data master with its own address
    and size, even when every byte is buffered, and keeps its ID until its R
    returns. Its ARID is {0, n} for a read slot n that no read in flight
    holds. The response comes no earlier than the R.
    A read error gives err with zero data. Otherwise each byte comes from
    the youngest store taken before the load that has no B response at the
    load's handshake, and the rest from the R data.

    The store buffer is followed from the stores taken and the AWID 0
    beats and B responses, one store per beat in order. A rollback drops
    an unknown tail of it, so from a rollback to the next sync() only the
    AR, R and response rules are checked.
    """

    def __init__(self, in_device):
        self.in_device = in_device
        self.active = False
        self.errors = []
        self.loads = []
        self.rollbacks = []
        self.unread = []
        self.reset()

    def reset(self):
        self.cycle = 0
        self.tracking = True
        self.buffer = []
        self.stores = 0
        self.write_groups = deque()
        self.pending = {}
        self.unissued = []
        self.reads = {}
        self.halted = None
        self.last_halt = 1

    def sync(self):
        """The store buffer is empty (lockstep entry waits for every AXI
        transaction)."""
        self.tracking = True
        self.buffer = []
        self.write_groups.clear()

    def error(self, text):
        if len(self.errors) < 40:
            self.errors.append(f"cycle {self.cycle}: {text}")

    # One cycle

    def sample(self, s):
        if not s.rst_n:
            self.reset()
            return
        self.cycle += 1
        if not self.active:
            self.last_halt = s.halt_req
            return
        self.halt(s)
        if s.b is not None:
            self.write_response(s.b)
        if s.aw is not None:
            self.write_address(*s.aw)
        if s.dreq_valid and s.dreq_ready and not (s.halt_req and not s.halt_drain):
            self.request(s.dreq)
        if s.ar is not None:
            self.read_address(*s.ar)
        if s.r is not None:
            self.read_data(*s.r)
        if s.drsp is not None and s.drsp["valid"]:
            self.response(s.drsp)

    def halt(self, s):
        """A halt without drain is a rollback. Every load the core had out
        is abandoned, and the reads already issued complete unanswered."""
        if s.halt_req and not self.last_halt and not s.halt_drain:
            self.halted = self.cycle
            self.rollbacks.append(self.cycle)
            self.tracking = False
            self.buffer = []
            self.write_groups.clear()
            for load in self.pending.values():
                if load is not None:
                    load.abandoned = True
            self.pending = {}
        if not s.halt_req and self.last_halt and self.halted is not None:
            self.halted = None
            self.unissued = [load for load in self.unissued if not load.abandoned]
        self.last_halt = s.halt_req

    # Store buffer

    def write_address(self, ident, length):
        if ident != 0 or not self.tracking:
            return
        group = [store for store in self.buffer if not store.written][:length]
        if len(group) < length:
            self.error(f"AWID 0 burst of {length} beats with {len(group)} unwritten stores "
                       f"buffered")
        for store in group:
            store.written = True
        self.write_groups.append(group)

    def write_response(self, ident):
        if ident != 0 or not self.tracking or not self.write_groups:
            return
        for store in self.write_groups.popleft():
            self.buffer.remove(store)

    def forwarded_bytes(self, addr, width):
        youngest = {}
        for store in self.buffer:
            for offset in range(store.width):
                byte = store.addr + offset
                if addr <= byte < addr + width:
                    youngest[byte] = (store.data >> (8 * offset)) & 0xFF
        return youngest

    # Data port

    def request(self, fields):
        op = fields["op"]
        if op == 1:
            if self.tracking:
                width = 1 << fields["size"]
                self.buffer.append(BufferedStore(self.stores, fields["addr"], width,
                                                 fields["data"] & ((1 << (8 * width)) - 1)))
            self.stores += 1
            return
        ident = fields["id"]
        if op != DOP_LOAD or self.in_device(fields["addr"]):
            self.pending[ident] = None
            return
        width = 1 << fields["size"]
        forwarded = self.forwarded_bytes(fields["addr"], width) if self.tracking else None
        load = LoadRecord(ident, fields["addr"], width, fields["pc"], self.cycle, forwarded)
        self.pending[ident] = load
        self.unissued.append(load)
        self.loads.append(load)

    def read_address(self, ident, addr, size, length):
        """Pairs an AR with the oldest load of its address that has no
        read. Its ARID must not be held by a read in flight."""
        if ident >= LOAD_IDS:
            return
        if self.reads.get(ident):
            self.error(f"AR of ARID {ident} at {addr:#x} while a read of that ARID is in flight")
        waiting = [load for load in self.unissued if load.addr == addr]
        load = waiting[0] if waiting else None
        if load is None:
            self.error(f"AR of ARID {ident} at {addr:#x} with no load of that address waiting "
                       f"for its read")
            return
        self.unissued.remove(load)
        if length != 0 or 1 << size != load.width:
            self.error(f"{load.describe()}: AR with LEN {length} SIZE {size}, expected LEN 0 "
                       f"SIZE {load.width.bit_length() - 1}")
        load.ar = self.cycle
        load.arid = ident
        self.reads.setdefault(ident, deque()).append(load)

    def read_data(self, ident, data, resp, last):
        if ident >= LOAD_IDS:
            return
        queue = self.reads.get(ident)
        if not queue:
            self.error(f"R of RID {ident} with no read of that ID outstanding")
            return
        load = queue.popleft()
        load.r = self.cycle
        load.rdata = data
        load.rresp = resp
        if not last:
            self.error(f"{load.describe()}: R without RLAST on a single-beat read")

    def response(self, drsp):
        ident = drsp["id"]
        if self.halted is not None and self.cycle > self.halted:
            self.error(f"response of ID {ident} while the leading core is halted for a rollback")
            return
        if ident not in self.pending:
            self.error(f"response of ID {ident} with no request of that ID outstanding")
            return
        load = self.pending.pop(ident)
        if load is None:
            return
        load.response = self.cycle
        if load.ar is None:
            self.unread.append((self.cycle, load))
            return
        if load.r is None:
            self.error(f"{load.describe()}: answered before its read data (AR at cycle "
                       f"{load.ar})")
            return
        error = load.rresp in (RESP_SLVERR, RESP_DECERR)
        if error:
            if not drsp["err"] or drsp["data"]:
                self.error(f"{load.describe()}: read answered with resp {load.rresp}, response "
                           f"err {drsp['err']} data {drsp['data']:#x}, expected err 1 and zero "
                           f"data")
            return
        if drsp["err"]:
            self.error(f"{load.describe()}: response err set after an OKAY read")
            return
        if load.forwarded is None:
            return
        expected = 0
        for offset in range(load.width):
            byte = load.addr + offset
            if byte in load.forwarded:
                value = load.forwarded[byte]
            else:
                value = (load.rdata >> (8 * (byte & 7))) & 0xFF
            expected |= value << (8 * offset)
        if drsp["data"] != expected:
            self.error(f"{load.describe()}: response data {drsp['data']:#x}, expected "
                       f"{expected:#x} (R data {load.rdata:#x})")

    def check_done(self, finished=True):
        """Summary of the loads answered without a read, and every load of a finished run that was
        taken and neither abandoned nor answered."""
        if finished:
            for load in self.pending.values():
                if load is not None:
                    self.error(f"{load.describe()}: never answered")
        if self.unread:
            cycle, load = self.unread[0]
            full = sum(1 for _, entry in self.unread if entry.full)
            self.errors.append(f"{len(self.unread)} loads ({full} of them with every byte "
                               f"buffered) answered without an AXI read, the first at cycle "
                               f"{cycle}: {load.describe()}")
        return self.errors
