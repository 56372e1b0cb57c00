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
        Register("STORE_THRESH", 0x044, "RW", 32, 0x3F),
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
        self.err_info = 0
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
        if reg.name == "ERR_INFO":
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
            self.err_info = self.err_addr = self.err_count = 0
        if bits & CTRL_BUSERR_CLR:
            self.bus_err = False

    def write_error(self, awaddr, lockstep=False):
        """A B response with SLVERR on a store."""
        self.bus_err = True
        self.bus_err_addr = awaddr
        if self.err_info & ERR_INFO_VALID == 0:
            self.err_info = ERR_INFO_VALID | ERR_BUS_WRITE | (ERR_SRC_BUS << 12)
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
