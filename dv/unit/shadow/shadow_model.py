# =============================================================================
# shadow_model.py
# Reference model of the shadow state and undo writes
# =============================================================================

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "lib"))
sys.path.insert(0, str(Path(__file__).resolve().parents[2]))

from ecc_model import SECDED72  # noqa: E402,F401
from tb.kun_types import Array, Struct  # noqa: E402

# -----------------------------------------------------------------------------
# Sizes and layouts
# -----------------------------------------------------------------------------

NUM_SHADOW = 95
NUM_INT = 31
NUM_FP = 32
CSR_BASE = NUM_INT + NUM_FP
MODE_SPLIT, MODE_DETECT, MODE_ROLLBACK = 0, 1, 2
ERR_SHADOW_ECC = 9

# Listed CSR reset values, index 0 (privilege) to 31 (fcsr)
CSR_RESET = [0] * 32
CSR_RESET[0] = 0x3
CSR_RESET[21] = 0x8000_0000_0014_112D
CSR_RESET[22] = 0x0000_000A_0000_0000

EPOCH = Struct("kun_epoch_t", [("wrap", 1), ("slot", 3)])
CAUSE = Struct("kun_cause_t", [("intr", 1), ("code", 5)])
REC = Struct("kun_rec_t", [
    ("valid", 1), ("last", 1), ("store", 1), ("device", 1), ("pc", 64), ("next_pc", 64),
    ("insn", 32), ("dest", 2), ("dest_idx", 12), ("shadow_hit", 1), ("shadow_idx", 7),
    ("wdata", 64), ("trap", 1), ("cause", CAUSE)])
REC_LANES = Array("kun_rec_lanes_t", REC, 2)
EPOCH_LANES = Array("kun_epoch_lanes", EPOCH, 2)
UNDO_WR = Struct("kun_undo_wr_t", [("valid", 1), ("epoch", EPOCH), ("idx", 7), ("code", 72)])
UNDO_LANES = Array("kun_undo_wr_lanes_t", UNDO_WR, 2)
REST_WR = Struct("kun_rest_wr_t", [("valid", 1), ("idx", 7), ("data", 64)])
REST_LANES = Array("kun_rest_wr_lanes_t", REST_WR, 2)
ERR = Struct("kun_err_t", [("valid", 1), ("cause", 4), ("field", 4), ("epoch", EPOCH),
                           ("addr", 40)])
IDX_LANES = Array("idx_lanes", 7, 2)
CODE_LANES = Array("code_lanes", 72, 2)


def encode(data):
    return SECDED72.encode(data)


def entry_state():
    """Code words of every entry at lockstep entry."""
    return [encode(CSR_RESET[i - CSR_BASE] if i >= CSR_BASE else 0) for i in range(NUM_SHADOW)]


def epoch_key(epoch):
    return (epoch["wrap"], epoch["slot"])


# -----------------------------------------------------------------------------
# Model
# -----------------------------------------------------------------------------

class ShadowModel:
    """Entries in program order, with the written set of the current epoch.

    Epoch identifiers come back after the slots wrap, so a set belongs to the
    epoch of the latest write and starts empty whenever the epoch changes.
    """

    def __init__(self):
        self.entries = [0] * NUM_SHADOW
        self.written = set()
        self.current = None
        self.pc = 0

    def init(self, entry_pc):
        self.entries = entry_state()
        self.written = set()
        self.current = None
        self.pc = entry_pc

    def reopen(self):
        """A rollback reopens the target epoch with nothing written."""
        self.written = set()
        self.current = None

    def restore(self, idx, data):
        self.entries[idx] = encode(data)
        self.reopen()

    def cycle(self, recs, epochs, mode):
        """Apply one cycle of records, lane 0 first. Return the undo writes."""
        undo = [None, None]
        for lane in range(2):
            rec = recs[lane]
            if not rec.get("valid"):
                continue
            if rec.get("shadow_hit"):
                idx = rec["shadow_idx"]
                key = epoch_key(epochs[lane])
                if key != self.current:
                    self.current = key
                    self.written = set()
                if idx not in self.written:
                    self.written.add(idx)
                    if mode == MODE_ROLLBACK:
                        undo[lane] = {"epoch": key, "idx": idx, "code": self.entries[idx]}
                self.entries[idx] = encode(rec["wdata"])
            if rec.get("last"):
                self.pc = rec["next_pc"]
        return undo
