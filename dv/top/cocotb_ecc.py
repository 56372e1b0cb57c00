# =============================================================================
# cocotb_ecc.py
# Upsets and escalations in lockstep with rollback
# =============================================================================

import os

import cocotb
import pyuvm
from cocotb.triggers import FallingEdge, RisingEdge

from cocotb_cover import (MASK64, PROMPT_CYCLES, SB_CODE_BITS, SB_ENTRIES, SB_ENTRY_BITS,
                          RollbackStart, SHADOW_CSR_BASE, CSR_MSECCFG, InjectionTest,
                          ShadowPoison, StoreBufferEcc, internal, shadow_words)
from cocotb_lockstep import DEVICE_RANGES, ERR_INFO_CHECKED, PROGRAM_CYCLES, env_int
from cocotb_policy import FaultPlan, PolicyTest, RecordFault
from cocotb_rollback import TEST_CYCLES
from dv.tb import kun_types as kt
from dv.tb.env import CLOCK_PERIOD_PS
from dv.tb.lockstep import (FLD_NONE, RESTORE_DRAIN, RESTORE_HALT, axi_store_beats,
                            compare_stream, in_ranges, plain_stores)
from dv.tb.policy_ref import INSTRUCTION, PolicyModel, PolicyRegs
from dv.tb.ref_model import (CTRL_ERR_CLR, ERR_BUS_WRITE, ERR_INFO_VALID, FAULT_ESCALATED,
                             STATUS_BUS_ERR, STATUS_ESCALATED, STATUS_MODE)
from dv.tb.rollback_corners import resolve

MODE_ROLLBACK = 2

# Undo word of slot s and retirement lane l (Verification Plan, Injection
# Sites)
UNDO_WORDS = "u_checkpoint.u_banks.g_slot[{bank}].g_lane[{lane}].u_ram.g_flop.mem_q"
UNDO_BANKS = 8
UNDO_LANES = 2
UNDO_CODE_BITS = 72

# Paths from the environment for sites the verification plan does not list
# yet, with the layouts given by the tests that use them
# Injection sites of the verification plan, overridable for another build
ADDRESS_PATH = os.environ.get("KUN_SB_ADDR_PATH", "u_store_buffer.addr_code_q")
STROBE_PATH = os.environ.get("KUN_SB_STROBE_PATH", "u_store_buffer.strb_q")
STROBE_COPIES = 3
SB_ADDRESS_BITS = 44
SB_LANES = 8

ERR_SB_ECC = 7
ERR_UNDO_ECC = 8
ERR_ACK_TIMEOUT = 11
SRC_CHECKPOINT = 3
SRC_STORE_BUFFER = 4
SRC_SEQUENCER = 7

# Shadow index of integer register x<n> is n - 1
ENTRY_S0 = 7
ENTRY_A1 = 10
ENTRY_MSECCFG = SHADOW_CSR_BASE + kt.CSR_LIST.index(CSR_MSECCFG)

SCRUB_CYCLES = 4_000
SINGLE = 1 << 3
DOUBLE = 1 << 3 | 1 << 17


def ecc_test(cls):
    """Registers a test with a simulation-time watchdog of TEST_CYCLES."""
    return pyuvm.test(timeout_time=TEST_CYCLES * CLOCK_PERIOD_PS, timeout_unit="ps")(cls)


def flip_word(handle, index, width, mask):
    """XORs mask into word index of an array that is either unpacked or
    one packed vector with word 0 in the low bits."""
    try:
        word = handle[index]
        word.value = int(word.value) ^ mask
    except (TypeError, IndexError, AttributeError):
        handle.value = int(handle.value) ^ mask << (index * width)


def flip_undo_entry(entry, mask):
    """The saved code word of one shadow entry in every slot and lane. The
    restore reads it only from the oldest unverified slot that saved it,
    so exactly one of the changed words is read."""
    top = cocotb.top
    for bank in range(UNDO_BANKS):
        for lane in range(UNDO_LANES):
            handle = resolve(top, UNDO_WORDS.format(bank=bank, lane=lane))
            flip_word(handle, entry, UNDO_CODE_BITS, mask)


def epoch_middle(trace, policy, step):
    """Middle step of the epoch that the policy model places around step,
    for a program with no drain point or device store before it."""
    epoch = PolicyModel(trace, PolicyRegs.from_writes(policy)).epoch_of(step)
    return (epoch.start + epoch.end) // 2


async def rollback_halt(test):
    """Waits for the leading core's halt_req to rise with halt_drain clear
    after the lockstep entry, and returns at the falling edge after it."""
    dut = cocotb.top
    restore = dut.core0_restore_o
    previous = 1
    for _ in range(PROGRAM_CYCLES):
        await FallingEdge(dut.clk_i)
        word = int(restore.value)
        halt = word >> RESTORE_HALT & 1
        if halt and not previous and not word >> RESTORE_DRAIN & 1:
            return True
        previous = halt
    test.errors.append(f"no rollback halt within {PROGRAM_CYCLES} cycles")
    return False


async def store_entry(test, symbol):
    """Store buffer entry that the store at symbol takes: the one whose
    byte code words change first after the leading core presents it."""
    dut = cocotb.top
    pc = test.env.cores[0].symbols[symbol]
    valid, request = dut.core0_dreq_valid_i, dut.core0_dreq_i
    for _ in range(PROGRAM_CYCLES):
        await FallingEdge(dut.clk_i)
        if int(valid.value) and int(request.value) & MASK64 == pc:
            break
    else:
        test.errors.append(f"the store at {pc:#x} was never presented")
        return None
    codes = internal("store buffer byte code words")
    before = int(codes.value)
    for _ in range(PROMPT_CYCLES):
        await FallingEdge(dut.clk_i)
        difference = int(codes.value) ^ before
        changed = [entry for entry in range(SB_ENTRIES)
                   if difference >> (entry * SB_ENTRY_BITS) & ((1 << SB_ENTRY_BITS) - 1)]
        if changed:
            break
    if len(changed) != 1:
        test.errors.append(f"store buffer entries {changed} changed after the store at {pc:#x}, "
                           f"expected exactly one")
        return None
    return changed[0]


# -----------------------------------------------------------------------------
# Corrected upsets
# -----------------------------------------------------------------------------


class CorrectedTest(PolicyTest):
    """A single upset in mode 2 that the block corrects: CNT_ECC counts it,
    it is not logged (ERR_INFO holds no error, or only the mismatch of a
    rollback the test makes), the fault pair stays 01 and the program ends
    with Spike's memory image, load values and restored registers."""

    injected = None

    def arm(self):
        self.expected_rollbacks = 0
        self.plans = []
        self.injection = cocotb.start_soon(self.inject())
        return True

    async def inject(self):
        pass

    async def rollback_checks(self, finished, stores):
        await super().rollback_checks(finished, stores)
        errors = self.errors
        if self.injected is None:
            errors.append("the upset was never injected")
        values = await self.counters()
        if values["CNT_ECC"] < 1:
            errors.append(f"CNT_ECC {values['CNT_ECC']} after a single upset ({self.injected})")
        if not self.plans:
            info = await self.read("ERR_INFO")
            count = await self.read("ERR_COUNT")
            if info & ERR_INFO_VALID or count:
                errors.append(f"ERR_INFO {info:#010x} ERR_COUNT {count} after a corrected upset, "
                              f"which is not logged")
        errors += self.rollback_errors(self.plans)

    async def until_position(self, position):
        dut = cocotb.top
        for _ in range(PROGRAM_CYCLES):
            if self.lead.position >= position:
                return True
            await RisingEdge(dut.clk_i)
        self.errors.append(f"core0 never reached step {position}")
        return False


@ecc_test
class EccShadowSingle(CorrectedTest):
    """One bit of the shadow entry of s0, which the loop never writes, a
    fifth into the run. A record fault later rolls back an epoch, and the
    restore writes s0 with Spike's value, so the upset is corrected by the
    scrub or by the restore walk. The rollback's ERR_INFO must show the
    signature mismatch only."""

    def arm(self):
        super().arm()
        step = epoch_middle(self.trace, self.policy, len(self.trace.steps) // 2)
        return self.arm_plans([FaultPlan(step, INSTRUCTION)])

    async def inject(self):
        if not await self.until_position(len(self.trace.steps) // 5):
            return
        await FallingEdge(cocotb.top.clk_i)
        shadow_words().flip(ENTRY_S0, SINGLE)
        self.injected = f"bit 3 of shadow entry {ENTRY_S0} (s0) at cycle {self.now()}"
        self.env.logger.info(f"flipped {self.injected}")


@ecc_test
class EccScrub(CorrectedTest):
    """One bit of the shadow entry of mseccfg, which no program writes, then
    the scrub is awaited through CNT_ECC and the word read back repaired,
    and only then a second bit of the same word. A scrub that had not
    repaired the first upset would leave a double error, which escalates
    with cause 9. The second upset must be corrected as well."""

    async def inject(self):
        if not await self.until_position(len(self.trace.steps) // 10):
            return
        dut = cocotb.top
        words = shadow_words()
        await FallingEdge(dut.clk_i)
        original = words.read(ENTRY_MSECCFG)
        for number, bit in enumerate((2, 40)):
            await FallingEdge(dut.clk_i)
            words.flip(ENTRY_MSECCFG, 1 << bit)
            flipped = self.now()
            self.env.logger.info(f"bit {bit} of shadow entry {ENTRY_MSECCFG} flipped at cycle "
                                 f"{flipped}")
            for _ in range(SCRUB_CYCLES // 3):
                if await self.read("CNT_ECC") > number:
                    break
            else:
                self.errors.append(f"CNT_ECC never reached {number + 1} within {SCRUB_CYCLES} "
                                   f"cycles of upset {number + 1}")
                return
            repaired = words.read(ENTRY_MSECCFG)
            self.env.logger.info(f"CNT_ECC {number + 1} at cycle {self.now()}, "
                                 f"{self.now() - flipped} cycles after the upset, word "
                                 f"{'repaired' if repaired == original else 'not repaired'}")
            if repaired != original:
                self.errors.append(f"shadow entry {ENTRY_MSECCFG} reads {repaired:#x} after "
                                   f"CNT_ECC counted upset {number + 1}, expected {original:#x}")
                return
        self.injected = "bits 2 and 40 of the mseccfg shadow entry, one after the other"
        self.env.cover.hit("ecc.scrub_repair", MODE_ROLLBACK)

    async def rollback_checks(self, finished, stores):
        await self.injection
        await super().rollback_checks(finished, stores)


@ecc_test
class EccBufferSingle(CorrectedTest):
    """One bit of byte 0 of the store buffer entry that the cover program's
    ecc_store takes. The load at ecc_load, eight stores later, takes the
    byte from the buffer, and the store drains with Spike's value."""

    default_program = "cover"

    async def inject(self):
        entry = await store_entry(self, "ecc_store")
        if entry is None:
            return
        codes = internal("store buffer byte code words")
        codes.value = int(codes.value) ^ 1 << (entry * SB_ENTRY_BITS + 4)
        self.injected = f"bit 4 of byte 0 of store buffer entry {entry} at cycle {self.now()}"
        self.env.logger.info(f"flipped {self.injected}")


class ListedSiteTest(CorrectedTest):
    """Upsets in store buffer state that the verification plan does not yet
    list among the injection sites. The test fails at once unless the path
    is given."""

    path = None
    site = None

    def arm(self):
        if self.path is None:
            self.errors.append(f"the {self.site} has no injection path in the testbench, "
                               f"so no upset can be injected")
            return False
        return super().arm()

    async def inject(self):
        await self.upset()


@ecc_test
class EccAddressSingle(ListedSiteTest):
    """One bit of the address code word of the entry that ecc_store takes.
    KUN_SB_ADDR_PATH names a packed array of 64 (44,37) words, entry 0 in
    the low bits. The load at ecc_load must still be forwarded from it."""

    default_program = "cover"
    path = ADDRESS_PATH
    site = "store buffer address code word"
    bits = 1 << 5

    async def upset(self):
        entry = await store_entry(self, "ecc_store")
        if entry is None:
            return
        flip_word(resolve(cocotb.top, self.path), entry, SB_ADDRESS_BITS, self.bits)
        self.injected = f"address bits {self.bits:#x} of store buffer entry {entry}"


@ecc_test
class EccStrobeSingle(ListedSiteTest):
    """One copy of the strobe of byte 0 of the entry that ecc_store takes,
    each copy in turn on KUN_COPY. KUN_SB_STROBE_PATH names either one packed
    array of 64 entries of three copies of eight strobes, or the copies with
    {copy} for 0 to 2, each a packed array of 64 entries of eight strobes,
    entry 0 in the low bits."""

    default_program = "cover"
    path = STROBE_PATH
    site = "triplicated store buffer strobe"

    async def upset(self):
        copy = int(os.environ.get("KUN_COPY", 0))
        entry = await store_entry(self, "ecc_store")
        if entry is None:
            return
        if "{copy}" in self.path:
            flip_word(resolve(cocotb.top, self.path.format(copy=copy)), entry, SB_LANES, 1)
        else:
            # One array with the copies of an entry side by side, copy 0 low
            flip_word(resolve(cocotb.top, self.path), entry * STROBE_COPIES + copy, SB_LANES, 1)
        self.injected = f"strobe copy {copy} of byte 0 of store buffer entry {entry}"

    async def rollback_checks(self, finished, stores):
        """A voted strobe is not an ECC correction, so CNT_ECC is not
        required to count it."""
        await PolicyTest.rollback_checks(self, finished, stores)
        if self.injected is None:
            self.errors.append("the upset was never injected")


# -----------------------------------------------------------------------------
# Undo words at a rollback
# -----------------------------------------------------------------------------


class UndoTest(CorrectedTest):
    """A record fault in the register-only loop rolls back an epoch in which
    a1 is written, so the restore reads a1's saved word from that epoch's
    undo RAM. The word of a1 is changed in every slot and lane in the
    cycle after the leading core's halt_req rises, ahead of the restore,
    which starts at least 12 cycles after detection."""

    mask = SINGLE

    def arm(self):
        super().arm()
        step = epoch_middle(self.trace, self.policy, len(self.trace.steps) // 2)
        return self.arm_plans([FaultPlan(step, INSTRUCTION)])

    async def inject(self):
        if not await rollback_halt(self):
            return
        flip_undo_entry(ENTRY_A1, self.mask)
        self.injected = (f"bits {self.mask:#x} of a1's undo word in every slot and lane at "
                         f"cycle {self.now()}")
        self.env.logger.info(f"flipped {self.injected}")


@ecc_test
class EccUndoSingle(UndoTest):
    """A single upset in the undo word that the restore reads is corrected,
    so the restored a1 is Spike's value and CNT_ECC counts the walk's
    correction."""


# -----------------------------------------------------------------------------
# Uncorrectable upsets
# -----------------------------------------------------------------------------


class Mode2Escalation(RollbackStart, InjectionTest):
    """An uncorrectable upset in mode 2 escalates as in mode 1: fault pair
    10, the cause and source in ERR_INFO, both cores held halted and never
    given a restore write, pc_load or resume after the escalation, no
    unverified store on AXI and CNT_ESCALATE 1."""

    rollbacks = 0

    async def escalation_checks(self):
        errors = self.errors
        values = await self.registers("STATUS", "ERR_INFO", "ERR_COUNT", "CNT_ESCALATE",
                                      "CNT_ROLLBACK", "CNT_ECC")
        info = values["ERR_INFO"]
        want = ERR_INFO_VALID | self.cause | FLD_NONE << 4 | (self.source or 0) << 12
        mask = ERR_INFO_CHECKED & ~(0xF << 12) if self.source is None else ERR_INFO_CHECKED
        if info & mask != want & mask:
            errors.append(f"ERR_INFO {info:#010x}: cause {info & 0xF} field {info >> 4 & 0xF} "
                          f"source {info >> 12 & 0xF}, expected cause {self.cause} field 0 "
                          f"source {self.source}")
        status = values["STATUS"]
        if not status & STATUS_ESCALATED or status & STATUS_MODE != MODE_ROLLBACK:
            errors.append(f"STATUS {status:#x}, expected ESCALATED in mode 2")
        for name, want in (("CNT_ESCALATE", 1), ("CNT_ROLLBACK", self.rollbacks)):
            if values[name] != want:
                errors.append(f"{name} {values[name]}, expected {want}")
        if values["ERR_COUNT"] < 1:
            errors.append("ERR_COUNT 0 after the escalation")
        errors += self.held_errors()
        errors += self.store_bound_errors()
        self.env.logger.info(f"fault pair 10 at cycle {self.monitor.escalation.cycle}, "
                             f"registers {values}")
        return values

    def held_errors(self):
        """No register write, pc_load or resume after the escalation."""
        monitor = self.monitor
        escalation = monitor.escalation.cycle
        errors = list(monitor.escalation.halt_drops)
        for core in range(2):
            late = [event for event in monitor.restore_events[core] if event[0] > escalation]
            if late:
                errors.append(f"core{core} got restore traffic at cycles "
                              f"{[event[0] for event in late[:4]]} after the escalation at "
                              f"cycle {escalation}")
            restore = kt.RESTORE.unpack(int(getattr(cocotb.top, f"core{core}_restore_o").value))
            if not restore["halt_req"]:
                errors.append(f"core{core} halt_req low at the end of an escalated run")
        return errors


@ecc_test
class EccBufferDouble(Mode2Escalation, StoreBufferEcc):
    """StoreBufferEcc in mode 2: a double error in a buffered byte, read by
    a later load, escalates with cause 7 and no rollback."""


@ecc_test
class EccShadowDouble(Mode2Escalation, ShadowPoison):
    """ShadowPoison in mode 2: a double error in the mseccfg shadow entry,
    found by the scrub, escalates with cause 9 and no rollback."""


@ecc_test
class EccAddressDouble(Mode2Escalation, InjectionTest):
    """A double error in the address code word of the entry that ecc_store
    takes escalates with cause 7. KUN_SB_ADDR_PATH as in EccAddressSingle."""

    default_program = "cover"
    cause = ERR_SB_ECC
    source = SRC_STORE_BUFFER

    async def inject(self):
        if ADDRESS_PATH is None:
            self.errors.append("the store buffer address code word is not listed among the "
                               "injection sites of the verification plan, so no upset can be "
                               "injected")
            return False
        entry = await store_entry(self, "ecc_store")
        if entry is None:
            return False
        pc = self.symbols["ecc_store"]
        self.fault_step = next(step.index for step in self.trace.steps if step.pc == pc)
        flip_word(resolve(cocotb.top, ADDRESS_PATH), entry, SB_ADDRESS_BITS, 0b11)
        return True


class DeviceStoreDouble(Mode2Escalation):
    """A double error in the first written byte lane of a device store of
    the device_drop program, made in the cycle its store buffer entry is
    written. The store is dropped without any AXI transaction and the error
    escalates with cause 7 from the store buffer (Interface, Loads and
    Forwarding). After the upset no AW or W reaches the device range and
    the device sees no access. The device load that reads the store back
    waits for the store's write response, which never comes, and is not
    issued after the escalation (Interface, Detection and Escalation, and
    Memory Accesses). Every older store is written in order and
    acknowledged, and no younger one is written."""

    default_program = "device_drop"
    cause = ERR_SB_ECC
    source = SRC_STORE_BUFFER
    target = None

    def setup(self):
        super().setup()
        self.injected = None
        self.addresses = []
        self.reads = []
        self.responses = []
        data = self.env.sets[0].data
        data.on_write_address.append(
            lambda write: self.addresses.append((self.monitor.cycle, write.awid, write.addr,
                                                 write.beats)))
        data.on_read_address.append(
            lambda read: self.reads.append((self.monitor.cycle, read.arid, read.addr)))
        data.on_write.append(
            lambda write: self.responses.append((self.monitor.cycle, write.addr, write.beats)))

    async def inject(self):
        pc = self.symbols[self.target]
        step = next(step for step in self.trace.steps if step.pc == pc)
        self.fault_step = step.index
        self.store_addr = step.access.addr
        self.lane = self.store_addr % SB_LANES
        entry = await store_entry(self, self.target)
        if entry is None:
            return False
        device = self.env.sets[0].device
        self.device_logs = (len(device.write_log), len(device.read_log))
        codes = internal("store buffer byte code words")
        codes.value = int(codes.value) ^ 0b11 << ((entry * SB_LANES + self.lane) * SB_CODE_BITS)
        self.injected = self.monitor.cycle
        self.env.logger.info(f"bits 0 and 1 of byte lane {self.lane} of store buffer entry "
                             f"{entry} flipped at cycle {self.injected}, device store "
                             f"{self.target} to {self.store_addr:#x}")
        return True

    def trail_cycle(self):
        """Cycle in which the trailing core presented the target store."""
        return next((entry[0] for entry in self.monitor.stores[1]
                     if entry[1] == self.store_addr), None)

    async def escalation_checks(self):
        values = await super().escalation_checks()
        errors = self.errors
        more = await self.registers("ERR_ADDR_LO", "ERR_ADDR_HI", "BUS_ERR_ADDR_LO")
        if values["STATUS"] & STATUS_BUS_ERR:
            errors.append(f"STATUS {values['STATUS']:#x} with BUS_ERR, but no write error "
                          f"response was given")
        fault = int(cocotb.top.fault_o.value)
        if fault != FAULT_ESCALATED:
            errors.append(f"fault_o {fault:02b} at the end, expected 10 held")
        trail = self.trail_cycle()
        if trail is not None and self.injected > trail:
            errors.append(f"the upset was made at cycle {self.injected}, after the trailing core "
                          f"presented the device store at cycle {trail}, so the drain may have "
                          f"read the store first")
        self.env.logger.info(f"upset at cycle {self.injected}, trailing core presented the store "
                             f"at cycle {trail}, ERR_INFO epoch {values['ERR_INFO'] >> 8 & 0xF}, "
                             f"ERR_ADDR {more['ERR_ADDR_HI'] & 0xFF:#04x}_"
                             f"{more['ERR_ADDR_LO']:08x} (not given by the specification for "
                             f"cause 7, so only logged)")
        errors += self.device_errors()
        return values

    def device_errors(self):
        """No transaction for the dropped store, and none on the device range
        after the upset."""
        errors = []
        lane = self.store_addr & ~7
        after = self.injected
        for cycle, awid, addr, beats in self.addresses:
            if cycle >= after and in_ranges(addr, DEVICE_RANGES):
                errors.append(f"AW at cycle {cycle}: ID {awid:04b} address {addr:#x} {beats} "
                              f"beats on the device range after the upset of the device store "
                              f"to {self.store_addr:#x}")
        beats = [record for record in self.env.sets[0].image.write_log
                 if record.addr & ~7 == lane]
        for record in beats[:2]:
            errors.append(f"W beat to {record.addr:#x} with strobes {record.strb:08b}, the lane "
                          f"of the dropped device store")
        for cycle, arid, addr in self.reads:
            if cycle >= after and in_ranges(addr, DEVICE_RANGES):
                errors.append(f"AR at cycle {cycle}: ID {arid:04b} address {addr:#x} on the "
                              f"device range after the upset, though the device store ahead "
                              f"of it never gets a write response")
        device = self.env.sets[0].device
        writes, reads = self.device_logs
        for _, addr, data, strb in device.write_log[writes:writes + 2]:
            errors.append(f"device written at {addr:#x} with data {data:#x} strobes {strb:08b} "
                          f"after the upset")
        for _, addr, length, _ in device.read_log[reads:reads + 2]:
            errors.append(f"device read at {addr:#x}, {length} bytes, after the upset")
        return errors

    def store_bound_errors(self):
        """The stores older than the device store, in order, and nothing
        else. Its device load is the only way past it, and that load is
        never answered."""
        stores = plain_stores(self.trace)
        older = [store[1:] for store in stores if store[0] < self.fault_step]
        observed = axi_store_beats(self.env.sets[0].image.write_log)
        errors, length = compare_stream(older, observed[:len(older)], "set 0 stores")
        if length < len(older):
            errors.append(f"{length} of the {len(older)} stores older than the device store "
                          f"written")
        for addr, count, value in observed[len(older):len(older) + 2]:
            errors.append(f"store [{addr:#x} {count}B {value:#x}] written after the stores "
                          f"older than the dropped device store")
        self.env.logger.info(f"stores on AXI: {len(observed)}, the {len(older)} older than the "
                             f"device store expected")
        return errors


@ecc_test
class DeviceStoreAlone(DeviceStoreDouble):
    """DeviceStoreDouble on the device store that follows a full fence, so
    no write is outstanding when it reaches the drain."""

    target = "device_alone"


@ecc_test
class DeviceStoreBehindBurst(DeviceStoreDouble):
    """DeviceStoreDouble on the device store that follows a burst of eight
    stores into one block of normal memory, with B responses KUN_B_LATENCY
    cycles late. The burst must be written as one burst of eight beats, and
    its write response must come after the trailing core presented the
    device store, so the burst is still in flight when the device store's
    epoch can verify."""

    target = "device_behind"

    def setup(self):
        super().setup()
        self.env.sets[0].data.write_latency = env_int("KUN_B_LATENCY", 200)

    async def escalation_checks(self):
        values = await super().escalation_checks()
        block = self.symbols["block"] + 3 * 64
        bursts = [entry for entry in self.addresses if entry[2] == block]
        responses = [entry[0] for entry in self.responses if entry[1] == block]
        trail = self.trail_cycle()
        self.env.logger.info(f"burst AW {bursts}, write response at cycles {responses}, device "
                             f"store presented by the trailing core at cycle {trail}, fault pair "
                             f"10 at cycle {self.monitor.escalation.cycle}")
        if [entry[3] for entry in bursts] != [8]:
            self.errors.append(f"the stores at {block:#x} were written as {bursts}, expected one "
                               f"burst of eight beats ahead of the device store")
        elif not responses or trail is None or responses[0] <= trail:
            self.errors.append(f"the burst's write response came at cycles {responses}, not after "
                               f"the trailing core presented the device store at cycle {trail}, "
                               f"so the burst was not in flight behind it")
        return values


@ecc_test
class EccUndoDouble(Mode2Escalation):
    """A double upset in the undo word of a1 that the restore reads: the
    rollback ends in an escalation with cause 8 from the checkpoint unit,
    which holds the undo banks. CNT_ROLLBACK counts the rollback. ERR_INFO
    keeps the first error reported, which is the signature mismatch, so
    the log is cleared in the rollback's halt, ahead of the restore."""

    default_program = "policy"
    cause = ERR_UNDO_ECC
    source = SRC_CHECKPOINT
    rollbacks = 1

    async def inject(self):
        self.fault_step = epoch_middle(self.trace, self.policy, len(self.trace.steps) // 2)
        RecordFault(self.trail, lambda: self.monitor.cycle, self.fault_step)
        if not await rollback_halt(self):
            return False
        flip_undo_entry(ENTRY_A1, DOUBLE)
        self.env.logger.info(f"bits {DOUBLE:#x} of a1's undo word flipped in every slot and "
                             f"lane at cycle {self.monitor.cycle}")
        await self.write("CTRL", CTRL_ERR_CLR)
        if self.monitor.restore_events[0] and self.monitor.restore_events[0][-1][0] > \
                self.monitor.halt_rises[0][-1]:
            self.errors.append("the restore started before ERR_CLR took effect, so the cause "
                               "of the escalation cannot be read")
        return True


# -----------------------------------------------------------------------------
# Other escalations of mode 2
# -----------------------------------------------------------------------------


@ecc_test
class WriteErrorRollback(Mode2Escalation):
    """SLVERR on the write that carries the fifth store of the policy_util
    burst in mode 2: the write error escalates with cause 10, with no
    rollback, and STATUS.BUS_ERR is set. The stores on AXI are the
    program's in order, those of the failed write answered with the error,
    and memory holds the others."""

    default_program = "policy_util"
    cause = ERR_BUS_WRITE
    source = SRC_STORE_BUFFER
    STORE = 5

    async def inject(self):
        self.fail_store(self.STORE)
        return True

    async def escalation_checks(self):
        values = await super().escalation_checks()
        status = values["STATUS"]
        if not status & STATUS_BUS_ERR:
            self.errors.append(f"STATUS {status:#x} without BUS_ERR after a write error")

    def store_bound_errors(self):
        if self.failed is None:
            return [f"store {self.STORE} was never written"]
        errors, beats, _ = self.stream()
        return errors + self.memory_errors(beats)


@ecc_test
class AckTimeoutRollback(Mode2Escalation):
    """A record fault in the register-only loop starts a rollback, and the
    trailing core never acknowledges its halt. After ACK_TIMEOUT (100)
    counted cycles the rollback escalates with cause 11 from the rollback
    sequencer and the cores get no restore write, pc_load or resume.
    ERR_CLR in the halt leaves cause 11 as the first error."""

    default_program = "policy"
    cause = ERR_ACK_TIMEOUT
    source = SRC_SEQUENCER
    rollbacks = 1
    policy = {"ACK_TIMEOUT": 100}

    async def inject(self):
        self.fault_step = epoch_middle(self.trace, self.policy, len(self.trace.steps) // 2)
        RecordFault(self.trail, lambda: self.monitor.cycle, self.fault_step)
        if not await rollback_halt(self):
            return False
        model = self.trail
        drive = model._drive

        def withheld(lanes):
            drive(lanes)
            model.halt_ack_i.value = 0
        model._drive = withheld
        await self.write("CTRL", CTRL_ERR_CLR)
        self.env.logger.info(f"core1 withholds its halt acknowledge from cycle "
                             f"{self.monitor.cycle}")
        return True
