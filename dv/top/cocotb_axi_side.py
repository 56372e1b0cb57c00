# =============================================================================
# cocotb_axi_side.py
# AXI errors, reordered responses and store write shape
# =============================================================================

import os

import cocotb
import pyuvm
from cocotb.triggers import RisingEdge

from cocotb_counterexamples import CounterexampleTest, device_loads
from cocotb_lockstep import env_int
from cocotb_programs import ProgramTest
from cocotb_rollback_corners import DeviceReadReplay
from dv.tb import kun_types as kt
from dv.tb.axi_mem import DEVICE_BASE, DEVICE_SIZE
from dv.tb.env import CLOCK_PERIOD_PS
from dv.tb.lockstep import in_ranges
from dv.tb.ref_model import (FAULT_HEALTHY, IRQ_BUS_ERR_BIT, RESP_DECERR, RESP_SLVERR,
                             STATUS_BUS_ERR, STATUS_ESCALATED)

TEST_CYCLES = 200_000
ATOMIC_ID = 0b1000
DEVICE_RANGES = [(DEVICE_BASE, DEVICE_BASE + DEVICE_SIZE - 1)]
RESP_NAMES = {2: "SLVERR", 3: "DECERR"}

# B latency of the store writes in the reorder runs, and of the atomic's
# write, so the atomic's B is ready while older stores still wait for theirs
STORE_B_LATENCY = 200
ATOMIC_B_LATENCY = 10


def axi_test(cls):
    """Registers a test with a simulation-time watchdog of TEST_CYCLES."""
    return pyuvm.test(timeout_time=TEST_CYCLES * CLOCK_PERIOD_PS, timeout_unit="ps")(cls)


def unchanging_amo(trace):
    """The first AMO to normal memory whose write stores the value it read,
    so that memory ends as Spike has it whether the write lands or not, and
    no earlier atomic wrote its word. Returns (step, address)."""
    written = set()
    for step in trace.steps:
        access = step.access
        if access is None or step.trap is not None or access.faults:
            continue
        if access.op in (kt.DOP_AMO, kt.DOP_SC):
            word = access.addr & ~7
            if access.op == kt.DOP_AMO and word not in written \
                    and not in_ranges(access.addr, DEVICE_RANGES):
                writes = [data for _, data, _ in step.mems if data is not None]
                mask = (1 << (8 << access.size)) - 1
                if writes and access.expected is not None \
                        and writes[0] & mask == access.expected & mask:
                    return step.index, access.addr
            written.add(word)
    raise AssertionError("no AMO in the program stores the value it reads")


def fail_atomic_write(image, addr, resp):
    """Answers resp to the first exclusive or plain write of ID 1000 to addr
    from now on."""
    write_burst = image.write_burst
    state = {"done": False}

    def wrapped(port, awid, addresses, size, beats, lock):
        if awid == ATOMIC_ID and addresses[0] == addr and not state["done"]:
            state["done"] = True
            image.fail_next_write(addr, resp=resp)
        return write_burst(port, awid, addresses, size, beats, lock)
    image.write_burst = wrapped


def fail_atomic_read(image, addr, resp):
    """Answers resp to the first exclusive read of ID 1000 at addr from now
    on."""
    read_burst = image.read_burst
    state = {"done": False}

    def wrapped(port, arid, addresses, size, lock, fetch=False):
        if arid == ATOMIC_ID and addresses[0] == addr and not state["done"]:
            state["done"] = True
            image.fail_next_read(addr, resp=resp)
        return read_burst(port, arid, addresses, size, lock, fetch=fetch)
    image.read_burst = wrapped


def fail_atomic(image, addr, resp, part):
    if part == "read":
        fail_atomic_read(image, addr, resp)
    else:
        fail_atomic_write(image, addr, resp)


def atomic_write_log(image, addr):
    return [record for record in image.write_log
            if record.awid == ATOMIC_ID and record.addr == addr]


class BusErrorWatch:
    """Records the first cycles in which either core's irq_o[3] is high."""

    def __init__(self, dut):
        self.dut = dut
        self.raised = []
        self.task = cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.dut
        cycle = 0
        while True:
            await RisingEdge(dut.clk_i)
            cycle += 1
            for core in range(2):
                value = getattr(dut, f"core{core}_irq_o").value
                if value.is_resolvable and int(value) >> IRQ_BUS_ERR_BIT & 1 \
                        and len(self.raised) < 4:
                    self.raised.append(f"core{core}_irq_o[3] high at cycle {cycle}")


async def no_bus_error_registers(read):
    """STATUS, BUS_ERR_ADDR, CNT_ESCALATE and the error log after an error
    that the interface makes the atomic's err flag alone (AXI4 Masters,
    Atomics)."""
    errors = []
    status = await read("STATUS")
    if status & (STATUS_BUS_ERR | STATUS_ESCALATED):
        errors.append(f"STATUS {status:#x}: BUS_ERR or ESCALATED set by an atomic's error")
    low = await read("BUS_ERR_ADDR_LO")
    high = await read("BUS_ERR_ADDR_HI")
    if low or high & 0xFF:
        errors.append(f"BUS_ERR_ADDR {high & 0xFF:#x}_{low:08x} written by an atomic's error")
    escalations = await read("CNT_ESCALATE")
    if escalations:
        errors.append(f"CNT_ESCALATE {escalations} after an atomic's error")
    info = await read("ERR_INFO")
    count = await read("ERR_COUNT")
    if info or count:
        errors.append(f"ERR_INFO {info:#010x} ERR_COUNT {count} after an atomic's error, "
                      f"which is not logged")
    return errors


def atomic_error_errors(image, addr, step, resp, models, part):
    """For a write error, one write of the AMO answered resp. For a read
    error, one read answered resp and no write, because the response is
    the err flag and the ALU result of a failed read is never stored. Every
    core sees err."""
    errors = []
    writes = atomic_write_log(image, addr)
    reads = [record for record in image.read_log
             if record.arid == ATOMIC_ID and record.addr == addr]
    if part == "read":
        if [record.resp for record in reads] != [resp] or writes:
            errors.append(f"ID 1000 reads of {addr:#x} answered {[r.resp for r in reads]} and "
                          f"writes {[r.resp for r in writes]}, expected one read answered "
                          f"{resp} and no write")
    elif [record.resp for record in writes] != [resp]:
        errors.append(f"ID 1000 writes to {addr:#x} answered {[r.resp for r in writes]}, "
                      f"expected one answered {resp}")
    for model in models:
        if step not in model.read_errors_seen:
            errors.append(f"{model.name}: the AMO of step {step} was never answered")
    return errors


# -----------------------------------------------------------------------------
# Atomic errors in split mode
# -----------------------------------------------------------------------------


@axi_test
class AtomicErrorSplit(ProgramTest):
    """The exclusive write (KUN_PART write) or read (read) of an AMO on
    core KUN_CORE's set answered SLVERR or DECERR in split mode. The AMO is
    answered with err and zero data, the failed access is not repeated, a
    failed read is followed by no write, and the error raises neither
    STATUS.BUS_ERR nor the bus-error interrupt, and writes no BUS_ERR_ADDR,
    ERR_INFO or ERR_COUNT (AXI4 Masters, Atomics). Both programs then run
    to their end against Spike. The AMO chosen stores the value it reads,
    so memory is Spike's either way."""

    async def body(self):
        self.resp = env_int("KUN_RESP", RESP_SLVERR)
        part = os.environ.get("KUN_PART", "write")
        target = env_int("KUN_CORE", 0)
        core = self.env.cores[target]
        step, addr = unchanging_amo(core.trace)
        image = self.env.sets[target].image
        self.env.logger.info(f"{RESP_NAMES[self.resp]} on the {part} of the AMO of step {step} "
                             f"at {addr:#x}, core {target}")
        fail_atomic(image, addr, self.resp, part)
        core.model.read_errors.add(step)
        self.env.boards[target].failed_steps = (step,)
        watch = BusErrorWatch(cocotb.top)
        cocotb.start_soon(self.watch_fault_pair(FAULT_HEALTHY))
        finished = await self.run_programs()
        watch.task.cancel()
        self.errors += watch.raised
        self.errors += await no_bus_error_registers(self.env.apb.read_reg)
        if finished:
            self.errors += atomic_error_errors(image, addr, step, self.resp, [core.model], part)


# -----------------------------------------------------------------------------
# Atomic errors in lockstep
# -----------------------------------------------------------------------------


@axi_test
class AtomicErrorLock(CounterexampleTest):
    """The same errors on set 0 in mode KUN_MODE. The leading core gets err
    with zero data and the trailing core the same SKEW cycles later, the
    fault pair stays 01 and nothing escalates, rolls back, is logged or
    raises the bus-error interrupt, because only a store's write error
    escalates (AXI4 Masters, Atomics and Error Responses)."""

    program = "atomics"
    mode = 1

    async def body(self):
        self.setup()
        self.resp = env_int("KUN_RESP", RESP_SLVERR)
        part = os.environ.get("KUN_PART", "write")
        step, addr = unchanging_amo(self.trace)
        image = self.env.sets[0].image
        self.env.logger.info(f"{RESP_NAMES[self.resp]} on the {part} of the AMO of step {step} "
                             f"at {addr:#x}, mode {self.mode}")
        fail_atomic(image, addr, self.resp, part)
        for model in (self.lead, self.trail):
            model.read_errors.add(step)
        watch = BusErrorWatch(cocotb.top)
        await self.start_lockstep()
        finished = await self.run_to_end()
        watch.task.cancel()
        errors = self.errors
        errors += watch.raised
        if self.monitor.fault_values != {FAULT_HEALTHY}:
            errors.append(f"fault_o took {sorted(self.monitor.fault_values)}, expected 01 only")
        errors += await no_bus_error_registers(self.read)
        for name in ("CNT_MISMATCH", "CNT_ROLLBACK"):
            value = await self.read(name)
            if value:
                errors.append(f"{name} {value} after an atomic's error")
        if not finished:
            errors.append("the program did not finish")
            return
        errors += atomic_error_errors(image, addr, step, self.resp, [self.lead, self.trail],
                                      part)
        errors += self.image_errors(self.trace, self.env.cores[0].segments, image)


# -----------------------------------------------------------------------------
# Responses reordered between IDs
# -----------------------------------------------------------------------------


def reorder_ports(axi_set, store_latency):
    """B of the atomic ID ahead of older store writes, and R beats of
    different IDs interleaved, on both masters of one set."""
    data = axi_set.data
    data.b_reorder = True
    data.write_latency_by_id = {0: store_latency, ATOMIC_ID: ATOMIC_B_LATENCY}
    data.interleave = True
    axi_set.fetch.interleave = True


def reorder_errors(axi_set, name, writes=True):
    """A run whose slave never reordered tests nothing, so it fails."""
    data, fetch = axi_set.data, axi_set.fetch
    errors = []
    if writes and not data.b_reordered:
        errors.append(f"{name}: no B response passed an older write of another ID")
    if not fetch.r_interleaved:
        errors.append(f"{name}: no fetch R beat interleaved with another burst")
    return errors


def reorder_note(axi_set, name):
    data, fetch = axi_set.data, axi_set.fetch
    return (f"{name}: {data.b_reordered} B responses ahead of an older write, "
            f"{data.r_interleaved} data and {fetch.r_interleaved} fetch R beats interleaved")


@axi_test
class ReorderedResponsesSplit(ProgramTest):
    """Both cores' programs in split mode, with each set's slave
    interleaving the R beats of reads of different IDs, as AXI4 allows
    between IDs, and set to return an atomic's B ahead of older store
    writes. Split mode issues an atomic only after every older write has
    its B and the core presents nothing younger until the atomic's
    response, so no B can be passed there, and only the interleaved fetch
    beats are required. Load values, memory, write order and device reads
    against Spike, and the split-mode ordering checks of the slave."""

    async def body(self):
        latency = env_int("KUN_B_LATENCY", STORE_B_LATENCY)
        for axi_set in self.env.sets:
            reorder_ports(axi_set, latency)
        cocotb.start_soon(self.watch_fault_pair(FAULT_HEALTHY))
        await self.run_programs()
        for index, axi_set in enumerate(self.env.sets):
            if self.cfg.programs[index] is None:
                continue
            self.env.logger.info(reorder_note(axi_set, f"set {index}"))
            self.errors += reorder_errors(axi_set, f"set {index}", writes=False)


@axi_test
class ReorderedResponsesLock(CounterexampleTest):
    """The same slave on set 0 in mode KUN_MODE with no fault. The program
    runs to its end against Spike with the fault pair at 01, and the
    responses reach the trailing core SKEW cycles after the leading core."""

    program = "atomics"
    mode = 1

    async def body(self):
        self.setup()
        reorder_ports(self.env.sets[0], env_int("KUN_B_LATENCY", STORE_B_LATENCY))
        await self.start_lockstep()
        finished = await self.run_to_end()
        errors = self.errors
        if self.monitor.fault_values != {FAULT_HEALTHY}:
            errors.append(f"fault_o took {sorted(self.monitor.fault_values)}, expected 01 only")
        errors += await self.register_errors()
        if not finished:
            errors.append("the program did not finish")
            return
        errors += self.image_errors(self.trace, self.env.cores[0].segments,
                                    self.env.sets[0].image)
        self.env.logger.info(reorder_note(self.env.sets[0], "set 0"))
        errors += reorder_errors(self.env.sets[0], "set 0")


# -----------------------------------------------------------------------------
# DECERR on fetches and loads outside every memory
# -----------------------------------------------------------------------------


def decerr_reads(image, name):
    """The DECERR reads of one set. A run that made none tests nothing."""
    reads = [record for record in image.read_log if record.resp == RESP_DECERR]
    if not reads:
        return [f"{name}: no read was answered DECERR"], reads
    return [], reads


@axi_test
class DecodeErrorSplit(ProgramTest):
    """Both cores' programs in split mode with every access outside RAM
    and the device range answered DECERR, the response a slave gives for
    an address it does not decode. Each fetch or load answered so must
    reach the core as err, which the core model checks against Spike's
    access faults (AXI4 Masters, Error Responses), and neither the fault
    pair nor STATUS.BUS_ERR may change."""

    async def body(self):
        for axi_set in self.env.sets:
            axi_set.image.decode_resp = RESP_DECERR
        cocotb.start_soon(self.watch_fault_pair(FAULT_HEALTHY))
        await self.run_programs()
        status = await self.env.apb.read_reg("STATUS")
        if status & (STATUS_BUS_ERR | STATUS_ESCALATED):
            self.errors.append(f"STATUS {status:#x} after read errors only")
        for index, axi_set in enumerate(self.env.sets):
            if self.cfg.programs[index] is None:
                continue
            found, reads = decerr_reads(axi_set.image, f"set {index}")
            self.errors += found
            self.env.logger.info(f"set {index}: DECERR reads "
                                 f"{[(r.port, hex(r.addr), r.beats) for r in reads]}")


@axi_test
class DecodeErrorLock(CounterexampleTest):
    """The program KUN_PROG on both cores in mode KUN_MODE with the same
    DECERR slave on set 0. The leading core gets err and the trailing core
    the same SKEW cycles later, both trap as Spike does, and the run stays
    healthy."""

    program = "traps"
    mode = 1

    def make_config(self):
        self.program = os.environ.get("KUN_PROG", self.program)
        return super().make_config()

    async def body(self):
        self.setup()
        self.env.sets[0].image.decode_resp = RESP_DECERR
        await self.start_lockstep()
        finished = await self.run_to_end()
        errors = self.errors
        if self.monitor.fault_values != {FAULT_HEALTHY}:
            errors.append(f"fault_o took {sorted(self.monitor.fault_values)}, expected 01 only")
        errors += await self.register_errors()
        if not finished:
            errors.append("the program did not finish")
            return
        errors += self.image_errors(self.trace, self.env.cores[0].segments,
                                    self.env.sets[0].image)
        found, reads = decerr_reads(self.env.sets[0].image, "set 0")
        errors += found
        self.env.logger.info(f"set 0: DECERR reads {[(r.port, hex(r.addr), r.beats) for r in reads]}")


# -----------------------------------------------------------------------------
# Shape of the lockstep store writes
# -----------------------------------------------------------------------------


def lane_strobe(addr, width):
    return ((1 << width) - 1) << (addr & 7)


def write_shape_errors(writes, stores, device):
    """AWID 0 writes of set 0 against the stores in program order (AXI4
    Masters, Transactions). A one-beat write carries one store with its
    own address and size. A longer burst starts at its first store's word
    with AWSIZE 3, stays in one 64-byte block, carries one store per
    ascending word with that store's strobes, and holds no device store.
    Returns the errors and the counts of single, device and burst writes."""
    errors = []
    counts = {"single": 0, "device": 0, "burst": 0}
    position = 0
    for write in writes:
        if len(errors) >= 6:
            break
        taken = stores[position:position + write.beats]
        position += write.beats
        if len(taken) < write.beats:
            errors.append(f"AW {write.addr:#x} of {write.beats} beats beyond the program's "
                          f"{len(stores)} stores")
            break
        shape = f"AW {write.addr:#x} LEN {write.beats - 1} SIZE {write.size}"
        in_device = [store for store in taken if device(store[1])]
        if in_device:
            counts["device"] += 1
        if write.beats == 1:
            counts["single"] += 1
            _, addr, width, _ = taken[0]
            strobe = write.data[0][1]
            if (write.addr, 1 << write.size, strobe) != (addr, width, lane_strobe(addr, width)):
                errors.append(f"{shape} WSTRB {strobe:08b} for the lone store of step "
                              f"{taken[0][0]} ({width} bytes at {addr:#x}), expected the "
                              f"store's own address and size")
            continue
        counts["burst"] += 1
        if in_device:
            errors.append(f"{shape} combines device stores of steps "
                          f"{[store[0] for store in in_device]}")
        if write.size != 3 or write.addr != taken[0][1] & ~7 \
                or (write.addr & 63) + 8 * write.beats > 64:
            errors.append(f"{shape} for stores at {[hex(s[1]) for s in taken]}, expected "
                          f"SIZE 3 from the first store's word within one 64-byte block")
        for beat, (store, (_, strobe)) in enumerate(zip(taken, write.data)):
            _, addr, width, _ = store
            if addr & ~7 != write.addr + 8 * beat or strobe != lane_strobe(addr, width):
                errors.append(f"{shape} beat {beat} WSTRB {strobe:08b} for the store of step "
                              f"{store[0]} ({width} bytes at {addr:#x})")
                break
    if position != len(stores) and not errors:
        errors.append(f"{position} beats written for {len(stores)} stores")
    return errors, counts


@axi_test
class WriteShapeLock(CounterexampleTest):
    """The program KUN_PROG in mode KUN_MODE with every AWID 0 write of set
    0 checked against the store it carries, as the Transactions section
    gives the lockstep store writes: a lone store with its own address and
    size, device stores never combined, and bursts of normal stores on
    ascending words of one 64-byte block with AWSIZE 3."""

    program = "device"
    mode = 1

    def make_config(self):
        self.program = os.environ.get("KUN_PROG", self.program)
        return super().make_config()

    async def body(self):
        self.setup()
        writes = []
        self.env.sets[0].data.on_write.append(
            lambda write: writes.append(write) if write.awid == 0 else None)
        await self.start_lockstep()
        finished = await self.run_to_end()
        errors = self.errors
        if self.monitor.fault_values != {FAULT_HEALTHY}:
            errors.append(f"fault_o took {sorted(self.monitor.fault_values)}, expected 01 only")
        errors += await self.register_errors()
        if not finished:
            errors.append("the program did not finish")
            return
        errors += self.image_errors(self.trace, self.env.cores[0].segments,
                                    self.env.sets[0].image)
        found, counts = write_shape_errors(writes, self.stores,
                                           lambda addr: in_ranges(addr, DEVICE_RANGES))
        errors += found
        self.env.logger.info(f"AWID 0 writes: {counts}")
        wanted = ["single", "burst"]
        if any(in_ranges(store[1], DEVICE_RANGES) for store in self.stores):
            wanted.append("device")
        missing = [kind for kind in wanted if not counts[kind]]
        if missing:
            errors.append(f"AWID 0 writes {counts}: none of kind {missing} to check")


# -----------------------------------------------------------------------------
# Device load with a read error, replayed after a rollback
# -----------------------------------------------------------------------------


@axi_test
class DeviceReadErrorReplay(DeviceReadReplay):
    """DeviceReadReplay with the device load's read answered KUN_RESP. Both
    cores get err with zero data on the first execution, the rollback
    restores the load's epoch, and the re-executed load is answered from
    the replay buffer with err again and no second read (Ordering and
    Conflicts, Rollback and Escalation). The interrupt raised in the
    restore is held until the replayed load completes."""

    async def body(self):
        dut = cocotb.top
        self.setup()
        self.resp = env_int("KUN_RESP", RESP_SLVERR)
        loads = device_loads(self.trace)
        load = loads[len(loads) // 2]
        addr = self.trace.steps[load].access.addr
        self.error_addr = addr
        self.fail_device_read(load, addr)
        for model in (self.lead, self.trail):
            model.read_errors.add(load)
        self.env.logger.info(f"{RESP_NAMES[self.resp]} on the device load of step {load} at "
                             f"{addr:#x}")
        self.inject(self.lead).record_flip(load)
        dut.irq0_i.value = 0
        self.irq_errors = []
        await self.start_lockstep()
        cocotb.start_soon(self.interrupt(load))
        finished = await self.run_to_end()
        await self.recovery_checks(finished, [self.fault], 1, target_limit=load)
        rollbacks = self.watch.rollbacks
        if rollbacks and rollbacks[-1].position != load:
            self.errors.append(f"the rollback resumed at step {rollbacks[-1].position}, but the "
                               f"device load of step {load} opens its own epoch")
        replays = await self.read("CNT_REPLAY")
        if replays != 1:
            self.errors.append(f"CNT_REPLAY {replays}, expected 1 for the device load")
        reads = [entry for entry in self.watch.atomic_reads if entry[1] == addr]
        expected = sum(1 for index in loads if self.trace.steps[index].access.addr == addr)
        if len(reads) != expected:
            self.errors.append(f"{len(reads)} device reads of {addr:#x}, Spike makes {expected}")
        for model in (self.lead, self.trail):
            seen = model.read_errors_seen.count(load)
            if seen != 2:
                self.errors.append(f"{model.name}: the device load of step {load} answered "
                                   f"{seen} times, expected twice (issue and replay), each "
                                   f"with err")
        self.errors += self.irq_errors

    def fail_device_read(self, load, addr):
        """Answers self.resp to the read of the device load of step load,
        counted among the reads of set 0 that touch addr."""
        earlier = 0
        for step in self.trace.steps[:load]:
            access = step.access
            if access is None or step.trap is not None or access.faults \
                    or access.op not in (kt.DOP_LOAD, kt.DOP_LR, kt.DOP_AMO):
                continue
            if access.addr <= addr < access.addr + (1 << access.size):
                earlier += 1
        self.env.sets[0].image.fail_next_read(addr, skip=earlier, resp=self.resp)

    def image_errors(self, trace, segments, image, since=0, full=True):
        """The device model counts only the reads that reached it, so the
        errored read is taken from Spike's count."""
        errors = [error for error in super().image_errors(trace, segments, image, since, full)
                  if not error.startswith("device reads expected")]
        if full:
            expected = dict(trace.device_reads())
            expected[self.error_addr] -= 1
            expected = {addr: count for addr, count in expected.items() if count}
            reads = dict(image.device.read_counts)
            if reads != expected:
                errors.append(f"device reads expected {expected} got {reads}")
        return errors
