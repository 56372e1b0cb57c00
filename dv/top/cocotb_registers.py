# =============================================================================
# cocotb_registers.py
# Register reset values, access types and refusals
# =============================================================================

import random

import pyuvm

from dv.tb.env import KunTest
from dv.tb.ref_model import (FREE_RUNNING, REG_BY_NAME, REGISTERS, STATUS_MODE_BUSY,
                             UNMAPPED_OFFSETS, strb_mask)

ILLEGAL = [
    ("MODE", 3),
    ("SKEW", 0),
    ("SKEW", 5),
    ("SKEW", 6),
    ("SKEW", 7),
    ("STORE_THRESH", 0),
    ("STORE_THRESH", 49),
    ("STORE_THRESH", 63),
    ("DIST_MIN", 0),
    ("DIST_MAX", 127),
    ("UTIL_MARKS", 0x0030_0000),
    ("UTIL_MARKS", 0x0030_0009),
    ("UTIL_MARKS", 0x0000_0006),
    ("UTIL_MARKS", 0x0041_0006),
    ("RETRY_LIMIT", 0),
]


class RegisterTest(KunTest):
    async def read_check(self, reg, expected=None):
        model = self.env.regs
        value, slverr, waits = await self.env.apb.transfer(reg.offset)
        want, want_err = model.read(reg.offset)
        if expected is not None:
            want = expected
        if slverr != want_err:
            self.errors.append(f"read {reg.name}: PSLVERR {int(slverr)}, expected {int(want_err)}")
        if want is not None and value != want:
            self.errors.append(f"read {reg.name}: {value:#010x}, expected {want:#010x}")
        if waits != 1:
            self.errors.append(f"read {reg.name}: {waits} wait states, expected 1")
        return value

    async def write_check(self, offset, data, strb=0xF, label=""):
        model = self.env.regs
        want_err = model.write(offset, data, strb)
        _, slverr, waits = await self.env.apb.transfer(offset, True, data, strb)
        if slverr != want_err:
            self.errors.append(f"write {label or hex(offset)} = {data:#x} strb {strb:04b}: "
                               f"PSLVERR {int(slverr)}, expected {int(want_err)}")
        if waits != 1:
            self.errors.append(f"write {label or hex(offset)}: {waits} wait states, expected 1")
        return slverr


@pyuvm.test()
class RegResetValues(RegisterTest):
    """Every register reads its reset value after reset."""

    async def body(self):
        for reg in REGISTERS:
            if reg.name in FREE_RUNNING:
                first = await self.read_check(reg)
                second = await self.read_check(reg)
                if second <= first:
                    self.errors.append(f"{reg.name} does not count: {first} then {second}")
                continue
            await self.read_check(reg, expected=reg.reset)


@pyuvm.test()
class RegReadWrite(RegisterTest):
    """Writes and reads back every writable register, including reserved
    bits, and checks that read-only registers refuse writes."""

    async def body(self):
        rng = random.Random(self.cfg.seed)
        await self.write_check(REG_BY_NAME["DIST_MAX"].offset, 0xFFFF_FFFF, label="DIST_MAX")
        for reg in REGISTERS:
            if reg.access != "RW":
                continue
            for value in (0xFFFF_FFFF, 0, rng.getrandbits(32), reg.reset):
                await self.write_check(reg.offset, value, label=reg.name)
                await self.read_check(reg)
        for reg in REGISTERS:
            if reg.access == "RO":
                before = await self.read_check(reg) if not reg.volatile else None
                await self.write_check(reg.offset, 0xFFFF_FFFF, label=reg.name)
                if before is not None:
                    await self.read_check(reg, expected=before)
        ctrl = REG_BY_NAME["CTRL"]
        await self.write_check(ctrl.offset, 0x1C, label="CTRL")
        await self.read_check(ctrl, expected=0)


@pyuvm.test()
class RegUnmapped(RegisterTest):
    """Unmapped offsets answer PSLVERR on reads and writes."""

    async def body(self):
        apb = self.env.apb
        for offset in UNMAPPED_OFFSETS:
            value, slverr, _ = await apb.transfer(offset)
            if not slverr:
                self.errors.append(f"read of unmapped {offset:#05x} without PSLVERR")
            _, slverr, _ = await apb.transfer(offset, True, 0xFFFF_FFFF, 0xF)
            if not slverr:
                self.errors.append(f"write of unmapped {offset:#05x} without PSLVERR")
        for reg in REGISTERS:
            if reg.access == "RW":
                await self.read_check(reg)


@pyuvm.test()
class RegIllegalValues(RegisterTest):
    """Each illegal value is refused with PSLVERR and leaves the register
    unchanged."""

    async def body(self):
        for name, value in ILLEGAL:
            reg = REG_BY_NAME[name]
            if name == "DIST_MAX":
                await self.write_check(REG_BY_NAME["DIST_MIN"].offset, 128, label="DIST_MIN")
            slverr = await self.write_check(reg.offset, value, label=name)
            if not slverr:
                self.errors.append(f"illegal {name} = {value:#x} accepted")
                self.env.regs.write(reg.offset, value)
            await self.read_check(reg)
        # Legal edges next to the illegal values
        for name, value in (("SKEW", 1), ("SKEW", 4), ("STORE_THRESH", 1), ("STORE_THRESH", 48),
                            ("DIST_MIN", 1), ("DIST_MAX", 1), ("RETRY_LIMIT", 255),
                            ("UTIL_MARKS", 0x0040_0008), ("UTIL_MARKS", 0x0001_0001)):
            reg = REG_BY_NAME[name]
            await self.write_check(reg.offset, value, label=name)
            await self.read_check(reg)


@pyuvm.test()
class RegByteStrobes(RegisterTest):
    """PSTRB selects the bytes written, and legality is judged on the
    merged value."""

    async def body(self):
        rng = random.Random(self.cfg.seed + 7)
        targets = ["LOCK_PC_LO", "SPLIT_PC1_HI", "DIST_MAX", "MARK1", "MARK2", "STORE_AGE",
                   "DEV3_BASE_LO", "DEV3_BASE_HI", "DEV5_LIMIT_LO", "CRC_WATCHDOG"]
        for name in targets:
            reg = REG_BY_NAME[name]
            for strb in range(16):
                data = rng.getrandbits(32)
                await self.write_check(reg.offset, data, strb, label=f"{name}")
                await self.read_check(reg)
        # A strobed write that makes DIST_MAX fall below DIST_MIN is refused
        await self.write_check(REG_BY_NAME["DIST_MIN"].offset, 0x100, label="DIST_MIN")
        await self.write_check(REG_BY_NAME["DIST_MAX"].offset, 0x1000, label="DIST_MAX")
        await self.write_check(REG_BY_NAME["DIST_MAX"].offset, 0x0000_0000, 0b0010,
                               label="DIST_MAX")
        await self.read_check(REG_BY_NAME["DIST_MAX"])
        # STORE_THRESH: the low byte alone decides
        await self.write_check(REG_BY_NAME["STORE_THRESH"].offset, 0xFFFF_FF10, 0b1110,
                               label="STORE_THRESH")
        await self.read_check(REG_BY_NAME["STORE_THRESH"])
        assert strb_mask(0b0101) == 0x00FF_00FF


@pyuvm.test()
class RegModeBusy(RegisterTest):
    """A write to MODE or SKEW while STATUS.MODE_BUSY is set is refused.
    The change from split to lockstep writes every shadow entry to both
    cores, which keeps MODE_BUSY set for far longer than one transfer."""

    async def body(self):
        regs = self.env.regs
        await self.start_split()
        await self.wait_running()
        await self.write_check(REG_BY_NAME["MODE"].offset, 1, label="MODE")
        regs.mode_busy = True
        await self.write_check(REG_BY_NAME["SKEW"].offset, 3, label="SKEW while busy")
        await self.write_check(REG_BY_NAME["MODE"].offset, 0, label="MODE while busy")
        await self.read_check(REG_BY_NAME["SKEW"])
        await self.read_check(REG_BY_NAME["MODE"])
        for _ in range(2000):
            status = await self.env.apb.read_reg("STATUS")
            if not status & STATUS_MODE_BUSY:
                break
        else:
            self.errors.append("MODE_BUSY still set 2000 reads after the change to lockstep")
            return
        regs.mode_busy = False
        regs.mode = 1
        if status & 3 != 1:
            self.errors.append(f"STATUS mode {status & 3} after the change, expected 1")
        await self.write_check(REG_BY_NAME["SKEW"].offset, 3, label="SKEW after the change")
        await self.read_check(REG_BY_NAME["SKEW"])
