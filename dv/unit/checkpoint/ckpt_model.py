# =============================================================================
# ckpt_model.py
# Reference model of the checkpoint slots and restore
# =============================================================================

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "lib"))
sys.path.insert(0, str(Path(__file__).resolve().parents[2]))

from ecc_model import SECDED72  # noqa: E402
from tb.kun_types import Array, Struct  # noqa: E402

# -----------------------------------------------------------------------------
# Sizes and layouts
# -----------------------------------------------------------------------------

NUM_SLOTS = 8
NUM_SHADOW = 95
MODE_SPLIT, MODE_DETECT, MODE_ROLLBACK = 0, 1, 2
PWR_OFF, PWR_RETENTION, PWR_ACTIVE = 0, 1, 2
ERR_UNDO_ECC, ERR_SHADOW_ECC = 8, 9
FREE, OPEN, CLOSED = "free", "open", "closed"
DEST_CSR = 3
CSR_MCYCLE, CSR_MINSTRET = 0xB00, 0xB02
MINSTRET_ENTRY, MCYCLE_ENTRY = 64, 65
MASK64 = (1 << 64) - 1

EPOCH = Struct("kun_epoch_t", [("wrap", 1), ("slot", 3)])
BOUNDARY = Struct("kun_boundary_t", [("valid", 1), ("trigger", 3), ("epoch", EPOCH),
                                     ("count", 64), ("start_pc", 64), ("store_seq", 32)])
UNDO_WR = Struct("kun_undo_wr_t", [("valid", 1), ("epoch", EPOCH), ("idx", 7), ("code", 72)])
UNDO_LANES = Array("kun_undo_wr_lanes_t", UNDO_WR, 2)
SIG_RESULT = Struct("kun_sig_result_t", [("valid", 1), ("epoch", EPOCH), ("match", 1)])
VERIFIED = Struct("kun_verified_t", [("valid", 1), ("epoch", EPOCH)])
TARGET = Struct("kun_target_t", [("valid", 1), ("logged", 1), ("epoch", EPOCH), ("count", 64),
                                 ("start_pc", 64), ("store_seq", 32)])
CAUSE = Struct("kun_cause_t", [("intr", 1), ("code", 5)])
REC = Struct("kun_rec_t", [("valid", 1), ("last", 1), ("store", 1), ("device", 1), ("pc", 64),
                           ("next_pc", 64), ("insn", 32), ("dest", 2), ("dest_idx", 12),
                           ("shadow_hit", 1), ("shadow_idx", 7), ("wdata", 64), ("trap", 1),
                           ("cause", CAUSE)])
REC_LANES = Array("kun_rec_lanes_t", REC, 2)
EPOCH_LANES = Array("rec_epoch", EPOCH, 2)
REST_WR = Struct("kun_rest_wr_t", [("valid", 1), ("idx", 7), ("data", 64)])
REST_LANES = Array("kun_rest_wr_lanes_t", REST_WR, 2)
ERR = Struct("kun_err_t", [("valid", 1), ("cause", 4), ("field", 4), ("epoch", EPOCH),
                           ("addr", 40)])
IDX_LANES = Array("idx_lanes", 7, 2)
CODE_LANES = Array("code_lanes", 72, 2)
PWR = Array("bank_pwr", 2, NUM_SLOTS)
CFG = Struct("kun_cfg_t", [
    ("mode_req", 2), ("skew", 3), ("lock_entry_pc", 64), ("split_entry_pc", 128),
    ("dist_min", 32), ("dist_max", 32), ("mark1", 32), ("mark2", 32), ("cb_util_mark", 4),
    ("sb_util_mark", 7), ("store_thresh", 6), ("store_age_limit", 16), ("retry_limit", 8),
    ("crc_watchdog", 16), ("ack_timeout", 16), ("dev_enable", 8), ("dev_base", 320),
    ("dev_limit", 320), ("irq_bus_err_en", 1)])


def encode(data):
    return SECDED72.encode(data)


def decode(code):
    """Return corrected data and whether the word is uncorrectable."""
    data, _, _, double = SECDED72.decode(code)
    return data, double


def next_epoch(epoch):
    wrap, slot = epoch
    return (wrap ^ 1, 0) if slot == NUM_SLOTS - 1 else (wrap, slot + 1)


# -----------------------------------------------------------------------------
# Model
# -----------------------------------------------------------------------------

class Slot:
    def __init__(self):
        self.state = FREE
        self.epoch = None
        self.start = {}
        self.matched = False
        self.dirty = {}
        self.logged = False


class CheckpointModel:
    """Slots in an in-order buffer, verified from the head in epoch order."""

    def __init__(self):
        self.reset()

    def reset(self):
        self.slots = [Slot() for _ in range(NUM_SLOTS)]
        self.running = False
        self.head = 0
        self.open = 0
        self.store_seq = 0
        self.taken_seq = 0

    # Occupancy -------------------------------------------------------------

    @property
    def used(self):
        return sum(slot.state != FREE for slot in self.slots)

    def live(self):
        """Slot indices from the oldest unverified to the open one."""
        if not self.running:
            return []
        return [(self.head + age) % NUM_SLOTS for age in range(self.used)]

    def next_slot(self):
        return (self.open + 1) % NUM_SLOTS if self.running else 0

    def free_slots(self):
        """Every free slot, in the order they open."""
        order = ((self.next_slot() + step) % NUM_SLOTS for step in range(NUM_SLOTS))
        return [slot for slot in order if self.slots[slot].state == FREE]

    def has_room(self):
        return self.running and self.used < NUM_SLOTS

    def all_verified(self):
        return not any(slot.state == CLOSED for slot in self.slots)

    def target(self):
        if not self.running:
            return None
        slot = self.slots[self.head]
        return {"epoch": slot.epoch, "logged": int(all(self.slots[i].logged for i in self.live())),
                **slot.start}

    def epoch_of(self, index):
        return self.slots[index].epoch

    # Events ----------------------------------------------------------------

    def entry(self, pc, logged=False):
        self.slots = [Slot() for _ in range(NUM_SLOTS)]
        self.running = True
        self.head = self.open = 0
        slot = self.slots[0]
        slot.state = OPEN
        slot.logged = logged
        slot.epoch = (0, 0)
        slot.start = {"count": 0, "start_pc": pc, "store_seq": 0}

    def boundary(self, epoch, count, pc, seq, logged=False):
        assert self.has_room()
        assert epoch == next_epoch(self.slots[self.open].epoch)
        self.slots[self.open].state = CLOSED
        self.open = self.next_slot()
        slot = self.slots[self.open]
        slot.state = OPEN
        slot.epoch = epoch
        slot.start = {"count": count, "start_pc": pc, "store_seq": seq}
        slot.matched = False
        slot.dirty = {}
        slot.logged = logged

    def undo(self, lane, epoch, idx, code):
        slot = self.slots[epoch[1]]
        assert slot.state != FREE and slot.epoch == epoch, "undo write for a dead epoch"
        assert idx not in slot.dirty, "second first write"
        slot.dirty[idx] = (lane, code)

    def sig_result(self, epoch):
        for slot in self.slots:
            if slot.state != FREE and slot.epoch == epoch:
                slot.matched = True

    def eligible(self):
        """The head epoch may verify on what has been seen so far."""
        if not self.running:
            return False
        head = self.slots[self.head]
        if head.state != CLOSED or not head.matched:
            return False
        after = self.slots[(self.head + 1) % NUM_SLOTS]
        end = after.start["store_seq"]
        return all(((count - end) & 0xFFFF_FFFF) < 0x8000_0000
                   for count in (self.store_seq, self.taken_seq))

    def commit(self):
        slot = self.slots[self.head]
        epoch = slot.epoch
        slot.state = FREE
        slot.dirty = {}
        slot.matched = False
        self.head = (self.head + 1) % NUM_SLOTS
        return epoch

    # Restore ---------------------------------------------------------------

    def restore_sources(self):
        """Per entry, the (slot, lane, code) of its oldest saved copy, or None."""
        sources = []
        for idx in range(NUM_SHADOW):
            source = None
            for index in self.live():
                if idx in self.slots[index].dirty:
                    lane, code = self.slots[index].dirty[idx]
                    source = (index, lane, code)
                    break
            sources.append(source)
        return sources

    @staticmethod
    def walk_cycles(sources):
        """Cycles to issue every entry two at a time, one per RAM per cycle."""
        cycles = 0
        idx = 0
        while idx < NUM_SHADOW:
            first = sources[idx]
            second = sources[idx + 1] if idx + 1 < NUM_SHADOW else None
            pair = idx + 1 < NUM_SHADOW and not (
                first and second and first[:2] == second[:2])
            idx += 2 if pair else 1
            cycles += 1
        return cycles

    def reopen(self):
        """After the walk the target reopens and every younger slot is freed."""
        for index, slot in enumerate(self.slots):
            slot.dirty = {}
            slot.matched = False
            if index != self.head:
                slot.state = FREE
        self.slots[self.head].state = OPEN
        self.open = self.head


# -----------------------------------------------------------------------------
# Mode switch
# -----------------------------------------------------------------------------

def mode_switch(mode, mode_req, next_bank):
    """New mode taken at a boundary, or None. A switch to rollback mode needs
    the new slot's bank out of the off state, a switch back needs nothing."""
    if mode == MODE_DETECT and mode_req == MODE_ROLLBACK and next_bank != PWR_OFF:
        return MODE_ROLLBACK
    if mode == MODE_ROLLBACK and mode_req == MODE_DETECT:
        return MODE_DETECT
    return None


# -----------------------------------------------------------------------------
# Counter mirrors
# -----------------------------------------------------------------------------

class MirrorModel:
    """instret and mcycle on the leading core's records, per the interface
    specification's counter-mirror table, one cycle at a time."""

    def __init__(self):
        self.reset()

    def reset(self):
        self.instret = 0
        self.mcycle = 0
        self.free = 0
        self.free_run = False
        self.wrote = False
        self.saved = {}

    def entry(self):
        self.instret = 0
        self.mcycle = 0
        self.free = 0
        self.free_run = False
        self.wrote = False
        self.saved = {0: (0, 0)}

    def cycle(self, recs, epochs, lead_run, boundary=None):
        """Records of one cycle in lane order. boundary is (slot, epoch) of a
        slot opened in this cycle: it keeps the mirrors as they stand after
        the lanes of the epoch it closes."""
        at_boundary = None
        loaded = False
        for lane in range(2):
            rec = recs[lane]
            if boundary and at_boundary is None and epochs[lane] == boundary[1]:
                at_boundary = (self.instret, self.mcycle)
            if not rec.get("valid"):
                continue
            csr = rec.get("dest") == DEST_CSR
            if csr and rec.get("dest_idx") == CSR_MINSTRET:
                self.instret = rec["wdata"]
                self.wrote = True
            if csr and rec.get("dest_idx") == CSR_MCYCLE:
                self.mcycle = rec["wdata"]
                loaded = True
            if rec.get("last"):
                if not rec.get("trap") and not self.wrote:
                    self.instret = (self.instret + 1) & MASK64
                self.wrote = False
        if boundary:
            if at_boundary is None:
                at_boundary = (self.instret, self.mcycle)
            self.saved[boundary[0]] = (at_boundary[0], (at_boundary[1] - self.free) & MASK64)
        if not loaded and lead_run:
            self.mcycle = (self.mcycle + 1) & MASK64
        # The free-running count starts when the leading core first runs
        if self.free_run or lead_run:
            self.free = (self.free + 1) & MASK64
            self.free_run = True

    def restore(self, slot):
        """Values sent for minstret and mcycle by a restore started in this
        cycle, before the cycle's own step."""
        instret, offset = self.saved[slot]
        mcycle = (offset + self.free) & MASK64
        self.instret = instret
        self.wrote = False
        return instret, mcycle

    def sent(self, value):
        """The mcycle mirror takes the value the walk writes to the cores."""
        self.mcycle = value
