# =============================================================================
# rollback_corners.py
# Undo-word upsets and bank-state polling for rollback tests
# =============================================================================

import os
import re

import cocotb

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
