# =============================================================================
# seq_model.py
# Core restore ports and sequencer layouts for tests
# =============================================================================

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2]))
from tb.kun_types import (  # noqa: E402
    CSR_LIST,
    CSR_RESET,
    DEST_CSR,
    DEST_FP,
    DEST_INT,
    RESTORE,
    Array,
    Struct,
)

# -----------------------------------------------------------------------------
# Layouts
# -----------------------------------------------------------------------------

MODE_SPLIT = 0
MODE_DETECT = 1
MODE_ROLLBACK = 2

ERR_NONE = 0
ERR_REQ_FETCH = 1
ERR_REQ_DATA = 2
ERR_CRC = 3
ERR_WATCHDOG = 4
ERR_REPLAY = 5
ERR_SELFTEST = 6
ERR_SB_ECC = 7
ERR_UNDO_ECC = 8
ERR_SHADOW_ECC = 9
ERR_BUS_WRITE = 10
ERR_ACK_TIMEOUT = 11
ERR_RETRY_LIMIT = 12
ERR_FETCH_DEVICE = 13

MISMATCH_CAUSES = (ERR_REQ_FETCH, ERR_REQ_DATA, ERR_CRC, ERR_WATCHDOG, ERR_REPLAY)
FATAL_CAUSES = (ERR_SB_ECC, ERR_UNDO_ECC, ERR_SHADOW_ECC, ERR_BUS_WRITE, ERR_RETRY_LIMIT)

# Error source reporting each cause (compare, signature, shadow, checkpoint,
# store buffer, io, bus)
CAUSE_SOURCE = {
    ERR_REQ_FETCH: 0,
    ERR_REQ_DATA: 0,
    ERR_SELFTEST: 0,
    ERR_CRC: 1,
    ERR_WATCHDOG: 1,
    ERR_SHADOW_ECC: 2,
    ERR_UNDO_ECC: 3,
    ERR_RETRY_LIMIT: 3,
    ERR_SB_ECC: 4,
    ERR_REPLAY: 5,
    ERR_BUS_WRITE: 6,
    ERR_FETCH_DEVICE: 6,
}

NUM_ERR_IN = 7
NUM_DEV = 8
NUM_SHADOW = 95

CFG = Struct("kun_cfg_t", [
    ("mode_req",        2),
    ("skew",            3),
    ("lock_entry_pc",   64),
    ("split_entry_pc",  Array("split_pc", 64, 2)),
    ("dist_min",        32),
    ("dist_max",        32),
    ("mark1",           32),
    ("mark2",           32),
    ("cb_util_mark",    4),
    ("sb_util_mark",    7),
    ("store_thresh",    6),
    ("store_age_limit", 16),
    ("retry_limit",     8),
    ("crc_watchdog",    16),
    ("ack_timeout",     16),
    ("dev_enable",      8),
    ("dev_base",        Array("dev_base", 40, NUM_DEV)),
    ("dev_limit",       Array("dev_limit", 40, NUM_DEV)),
    ("irq_bus_err_en",  1),
])

EPOCH = Struct("kun_epoch_t", [("wrap", 1), ("slot", 3)])
ERR = Struct("kun_err_t", [("valid", 1), ("cause", 4), ("field", 4), ("epoch", EPOCH),
                           ("addr", 40)])
ERR_IN = Array("err_in", ERR, NUM_ERR_IN)
RESTORE_CORES = Array("core_restore", RESTORE, 2)
TARGET = Struct("kun_target_t", [("valid", 1), ("logged", 1), ("epoch", EPOCH), ("count", 64),
                                 ("start_pc", 64), ("store_seq", 32)])
VERIFIED = Struct("kun_verified_t", [("valid", 1), ("epoch", EPOCH)])
REST_WR = Struct("kun_rest_wr_t", [("valid", 1), ("idx", 7), ("data", 64)])
REST_WR_LANES = Array("kun_rest_wr_lanes_t", REST_WR, 2)

LOCK_PC = 0x0000_0000_8000_0100
SPLIT_PC = (0x0000_0000_8001_0000, 0x0000_0000_8002_0000)
SHADOW_PC = 0x0000_0000_8000_4444


def make_cfg(mode=MODE_SPLIT, skew=2, ack_timeout=400, retry_limit=3):
    return CFG.pack(
        mode_req=mode,
        skew=skew,
        lock_entry_pc=LOCK_PC,
        split_entry_pc=list(SPLIT_PC),
        dist_min=64,
        dist_max=1024,
        mark1=4,
        mark2=16,
        store_thresh=16,
        store_age_limit=200,
        retry_limit=retry_limit,
        crc_watchdog=500,
        ack_timeout=ack_timeout,
    )

# -----------------------------------------------------------------------------
# Entry state
# -----------------------------------------------------------------------------


def shadow_dest(idx):
    """Restore-port destination of a shadow entry."""
    if idx < 31:
        return DEST_INT, idx + 1
    if idx < 63:
        return DEST_FP, idx - 31
    return DEST_CSR, CSR_LIST[idx - 63]


def entry_state():
    """Shadow entries at lockstep entry, by shadow index."""
    return [0] * 63 + list(CSR_RESET)


def entry_writes():
    """(dest, idx) -> data the cores must receive at lockstep entry."""
    return {shadow_dest(k): value for k, value in enumerate(entry_state())}

# -----------------------------------------------------------------------------
# Environment models
# -----------------------------------------------------------------------------


class CoreModel:
    """Restore-port side of one core: halt and invalidate acknowledges."""

    def __init__(self, rng, halt_delay=(2, 6), inv_delay=(2, 8)):
        self.rng = rng
        self.halt_delay = halt_delay
        self.inv_delay = inv_delay
        self.ack = 0
        self.ack_at = None
        self.inv_at = None
        self.never_ack_halt = False
        self.never_ack_inv = False
        self.inv_pulses = []

    def drive(self, t):
        halt_ack = int(self.ack_at is not None and t >= self.ack_at and not self.never_ack_halt)
        inv_ack = int(self.inv_at == t and not self.never_ack_inv)
        if inv_ack:
            self.inv_pulses.append(t)
        return halt_ack, inv_ack

    def update(self, t, restore):
        if restore["halt_req"]:
            if self.ack_at is None:
                self.ack_at = t + self.rng.randint(*self.halt_delay)
        else:
            self.ack_at = None
        if restore["inv_req"]:
            self.inv_at = t + self.rng.randint(*self.inv_delay)


class WalkModel:
    """Checkpoint restore walk: after a start, source selection, an optional
    bank wake, then every shadow entry once, two per cycle or one when both
    sit in one RAM. The done pulse comes with the last write."""

    SELECT_CYCLES = 2
    PIPE_CYCLES = 3

    def __init__(self, rng=None, wake=0, single=0.0):
        self.rng = rng
        self.wake = wake
        self.single = single
        self.shadow = entry_state()
        self.plan = {}

    def init(self):
        self.shadow = entry_state()

    def load(self, values):
        self.shadow = list(values)

    def start(self, t):
        cycle = t + 1 + self.SELECT_CYCLES + self.wake + self.PIPE_CYCLES
        self.plan = {}
        idx = 0
        while idx < NUM_SHADOW:
            count = 2
            if idx == NUM_SHADOW - 1 or (self.rng is not None and self.rng.random() < self.single):
                count = 1
            self.plan[cycle] = list(range(idx, idx + count))
            idx += count
            cycle += 1
        self.last = cycle - 1

    def drive(self, t):
        lanes = [{}, {}]
        entries = self.plan.get(t, [])
        for lane, idx in enumerate(entries):
            lanes[lane] = {"valid": 1, "idx": idx, "data": self.shadow[idx]}
        done = int(bool(entries) and t == self.last)
        return REST_WR_LANES.pack(lanes), done
