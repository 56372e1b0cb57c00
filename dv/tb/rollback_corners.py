# =============================================================================
# rollback_corners.py
# Undo-word upsets and bank-state checks for rollback tests
# =============================================================================

import os
import re
from bisect import bisect_left, bisect_right

import cocotb
from cocotb.triggers import RisingEdge

from . import kun_types as kt

# -----------------------------------------------------------------------------
# Undo words
# -----------------------------------------------------------------------------

# Path of one undo RAM's words below the top level, with {bank} and {lane}
# standing for the slot and the retirement lane, as the verification plan
# lists it. The RAM is one packed vector of UNDO_DEPTH code words, word k in
# bits [72k+71:72k]. KUN_UNDO_PATH overrides the path.
UNDO_WORDS = "u_checkpoint.u_banks.g_slot[{bank}].g_lane[{lane}].u_ram.g_flop.mem_q"

UNDO_BANKS = 8
UNDO_LANES = 2
UNDO_DEPTH = 96
UNDO_CODE_BITS = 72

BANK_OFF = 0
BANK_RETENTION = 1
BANK_ACTIVE = 2


def undo_path():
    return os.environ.get("KUN_UNDO_PATH", UNDO_WORDS)


def resolve(top, path):
    """Handle of a dotted path whose parts may carry an index, as in
    u_checkpoint.g_bank[3].u_ram.mem_q."""
    handle = top
    for part in path.split("."):
        match = re.fullmatch(r"(\w+)((?:\[\d+\])*)", part)
        if match is None:
            raise LookupError(f"cannot read path part {part!r} of {path}")
        handle = getattr(handle, match.group(1))
        for index in re.findall(r"\[(\d+)\]", match.group(2)):
            handle = handle[int(index)]
    return handle


def flip_undo_words(top, mask):
    """XORs mask into every undo word of every bank and lane. Returns the
    number of words changed."""
    path = undo_path()
    changed = 0
    for bank in range(UNDO_BANKS):
        for lane in range(UNDO_LANES):
            handle = resolve(top, path.format(bank=bank, lane=lane))
            if len(handle) != UNDO_DEPTH * UNDO_CODE_BITS:
                raise ValueError(f"{path} has {len(handle)} bits, not {UNDO_DEPTH} words")
            value = int(handle.value)
            for index in range(UNDO_DEPTH):
                value ^= mask << (index * UNDO_CODE_BITS)
            handle.value = value
            changed += UNDO_DEPTH
    return changed


# -----------------------------------------------------------------------------
# Bank power states
# -----------------------------------------------------------------------------


def bank_states(value):
    """kun_pwr_e of each undo bank from a BANK_STATE read."""
    return [value >> (2 * slot) & 3 for slot in range(UNDO_BANKS)]


class BankPoll:
    """Reads BANK_STATE back to back and keeps (cycle, states) of each
    read, with the cycle of its setup phase."""

    def __init__(self, apb, now):
        self.apb = apb
        self.now = now
        self.samples = []
        self.running = False
        self.task = None

    def start(self):
        self.running = True
        self.task = cocotb.start_soon(self._run())

    async def stop(self):
        """Ends after the read in progress, so no APB transfer is cut."""
        self.running = False
        if self.task is not None:
            await self.task
            self.task = None

    async def _run(self):
        while self.running:
            cycle = self.now()
            value = await self.apb.read_reg("BANK_STATE")
            self.samples.append((cycle, bank_states(value)))

    def before(self, cycle):
        """The last states read before cycle."""
        earlier = [states for read, states in self.samples if read < cycle]
        return earlier[-1] if earlier else None

    def between(self, first, last):
        return [(read, states) for read, states in self.samples if first <= read <= last]


# Fewest cycles the supply of a bank is at retention, after a rise from off,
# before it is raised to active: the wake from off less the cycle in which the
# supply leads it (Interface, section 2.1)
SUPPLY_LEAD_FROM_OFF = 7

# A BANK_STATE read of BankPoll is known only by the cycle in which it was
# asked for, and it waits for other transfers on the APB port. Its value is
# looked for in undo_pwr_o from that cycle to the next read's, or to
# LAST_READ_CYCLES later for the last one, with one cycle of slack on either
# side for the order in which coroutines wake at an edge.
LAST_READ_CYCLES = 32


class UndoPowerWatch:
    """Samples undo_pwr_o at every clock edge and keeps (cycle, levels).
    The supply of a bank may be raised only one level at a time, and to
    active only SUPPLY_LEAD_FROM_OFF cycles or more after a rise from off.
    Every bank's state in a BANK_STATE read must be at or below the highest
    supply that the port showed for it while the read was pending."""

    def __init__(self, dut, now):
        self.dut = dut
        self.now = now
        self.samples = []
        cocotb.start_soon(self._run())

    async def _run(self):
        while True:
            await RisingEdge(self.dut.clk_i)
            if int(self.dut.rst_ni.value):
                self.samples.append((self.now(), bank_states(int(self.dut.undo_pwr_o.value))))

    def errors(self, reads=()):
        found = []
        since = [0] * UNDO_BANKS
        from_off = [False] * UNDO_BANKS
        for index in range(1, len(self.samples)):
            cycle, levels = self.samples[index]
            previous = self.samples[index - 1][1]
            for slot in range(UNDO_BANKS):
                old, new = previous[slot], levels[slot]
                since[slot] += 1
                if new not in (BANK_OFF, BANK_RETENTION, BANK_ACTIVE):
                    found.append(f"cycle {cycle}: undo_pwr_o slot {slot} is {new}")
                elif new > old and (new != old + 1 or (
                        new == BANK_ACTIVE and from_off[slot]
                        and since[slot] < SUPPLY_LEAD_FROM_OFF)):
                    found.append(f"cycle {cycle}: undo_pwr_o slot {slot} rose from {old} to "
                                 f"{new} after {since[slot]} cycles")
                if new != old:
                    since[slot] = 0
                    from_off[slot] = old == BANK_OFF
        reads = list(reads)
        cycles = [at for at, _ in self.samples]
        for index, (cycle, states) in enumerate(reads):
            end = reads[index + 1][0] if index + 1 < len(reads) else cycle + LAST_READ_CYCLES
            shown = [seen for _, seen in self.samples[bisect_left(cycles, cycle - 1):
                                                      bisect_right(cycles, end + 1)]]
            if not shown:
                continue
            for slot in range(UNDO_BANKS):
                highest = max(levels[slot] for levels in shown)
                if states[slot] > highest:
                    found.append(f"BANK_STATE slot {slot} read {states[slot]} from cycle "
                                 f"{cycle} to {end}, above every supply level on undo_pwr_o "
                                 f"({highest})")
        if not self.samples:
            found.append("undo_pwr_o never sampled out of reset")
        return found[:10]


# -----------------------------------------------------------------------------
# Fault after every resume
# -----------------------------------------------------------------------------


class RepeatedFault:
    """A spurious fetch request of one core model, first in the first cycle
    in which first() holds and then delay cycles after each of its resumes.
    It meets every re-execution before an instruction completes, so no epoch
    after the restore point can verify."""

    def __init__(self, model, now, first, delay):
        self.model = model
        self.now = now
        self.first = first
        self.delay = delay
        self.cycles = []
        self.description = None
        self.resumed_at = None
        self.running = False
        self._drive = model._drive
        model._drive = self._drive_with_fault

    @property
    def fired_cycle(self):
        return self.cycles[0] if self.cycles else None

    def _drive_with_fault(self, lanes):
        self._drive(lanes)
        model = self.model
        running = model.state == 0
        if running and not self.running:
            self.resumed_at = model.cycles
        self.running = running
        if self.cycles:
            due = self.resumed_at is not None and model.cycles >= self.resumed_at + self.delay
        else:
            due = self.first()
        if not due or not running or model.fetch_req is not None:
            return
        busy = set(model.fetch_out)
        free = [ident for ident in range(kt.MAX_FETCHES) if ident not in busy]
        if not free:
            return
        line = model.trace.pc_at(min(model.position, len(model.trace.steps) - 1)) \
            & ~(kt.LINE_BYTES - 1)
        model.freq_valid_i.value = 1
        model.freq_i.value = kt.FREQ.pack({"id": free[-1], "addr": line})
        self.cycles.append(self.now())
        self.resumed_at = None
        if self.description is None:
            self.description = f"spurious fetch of line {line:#x} at step {model.position}"
