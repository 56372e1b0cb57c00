# =============================================================================
# io_model.py
# Drain-point expectations and layouts for io tests
# =============================================================================

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2]))
from tb.kun_types import (  # noqa: E402
    CAUSE,
    DOP_AMO,
    DOP_FENCE,
    DOP_FENCE_I,
    DOP_LOAD,
    DOP_LR,
    DOP_SC,
    Array,
    Struct,
)

# -----------------------------------------------------------------------------
# Layouts
# -----------------------------------------------------------------------------

MODE_SPLIT = 0
MODE_DETECT = 1
MODE_ROLLBACK = 2

SBW_NONE = 0
SBW_ALL = 1
SBW_DEVICE = 2
SBW_WORD = 3

CHK_DEV_LOAD = 0
CHK_AMO = 1
CHK_LR = 2
CHK_SC = 3

ERR_REPLAY = 5

NUM_DEV = 8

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

REC = Struct("kun_rec_t", [
    ("valid",      1),
    ("last",       1),
    ("store",      1),
    ("device",     1),
    ("pc",         64),
    ("next_pc",    64),
    ("insn",       32),
    ("dest",       2),
    ("dest_idx",   12),
    ("shadow_hit", 1),
    ("shadow_idx", 7),
    ("wdata",      64),
    ("trap",       1),
    ("cause",      CAUSE),
])

REC_LANES = Array("kun_rec_lanes_t", REC, 2)
EPOCH = Struct("kun_epoch_t", [("wrap", 1), ("slot", 3)])
VERIFIED = Struct("kun_verified_t", [("valid", 1), ("epoch", EPOCH)])
SB_WAIT = Struct("kun_sb_wait_t", [("kind", 2), ("addr", 40)])
CHK_REQ = Struct("kun_chk_req_t", [("op", 2), ("addr", 40), ("size", 2), ("data", 64),
                                   ("amo", 4)])
CHK_RSP = Struct("kun_chk_rsp_t", [("valid", 1), ("data", 64), ("err", 1), ("wrote", 1)])
ERR = Struct("kun_err_t", [("valid", 1), ("cause", 4), ("field", 4), ("epoch", EPOCH),
                           ("addr", 40)])

# -----------------------------------------------------------------------------
# Device ranges
# -----------------------------------------------------------------------------

DEV_RANGES = [
    (1, 0x00_1000_0000, 0x00_1000_0FFF),
    (1, 0x00_2000_0000, 0x00_2000_00FF),
] + [(0, 0, 0)] * 6


def make_cfg(mode=MODE_DETECT, skew=2):
    return CFG.pack(
        mode_req=mode,
        skew=skew,
        dev_enable=sum(enable << n for n, (enable, _, _) in enumerate(DEV_RANGES)),
        dev_base=[base for _, base, _ in DEV_RANGES],
        dev_limit=[limit for _, _, limit in DEV_RANGES],
        ack_timeout=1000,
    )


def in_device(addr):
    return any(enable and base <= addr <= limit for enable, base, limit in DEV_RANGES)

# -----------------------------------------------------------------------------
# Expected drain-point behaviour
# -----------------------------------------------------------------------------


def store_wait(req, device):
    """Older stores a drain point must follow: (kind, addr or None when unused)."""
    op = req["op"]
    if op in (DOP_AMO, DOP_LR, DOP_SC):
        return (SBW_ALL, None) if req["rl"] else (SBW_WORD, req["addr"])
    if op == DOP_FENCE:
        pred = req["pred"]
        return (SBW_ALL, None) if pred["w"] or pred["o"] else (SBW_NONE, None)
    if op == DOP_FENCE_I:
        return SBW_ALL, None
    if op == DOP_LOAD and device:
        return SBW_DEVICE, None
    raise ValueError(f"op {op} is not a drain point")


def checked_access(req, device):
    """kun_chk_req_t fields the access must carry, or None for a fence."""
    op = req["op"]
    code = {DOP_LOAD: CHK_DEV_LOAD, DOP_AMO: CHK_AMO, DOP_LR: CHK_LR, DOP_SC: CHK_SC}.get(op)
    if code is None:
        return None
    return {"op": code, "addr": req["addr"], "size": req["size"], "data": req["data"],
            "amo": req["amo"]}


def next_epoch(epoch):
    """kun_epoch_t as a number: slot in bits [2:0], wrap in bit 3."""
    return (epoch + 1) % 16


def epoch_fields(epoch):
    return {"wrap": epoch >> 3, "slot": epoch & 7}


def same_access(a, b):
    """A re-executed access matches its entry on every field but the identifier."""
    return {k: v for k, v in a.items() if k != "id"} == {k: v for k, v in b.items() if k != "id"}


def keeps_result(req, wrote):
    """Loads and LR keep every result, an AMO or SC only when its write went through."""
    return req["op"] not in (DOP_AMO, DOP_SC) or bool(wrote)


class ReplayEntry:
    """The replay buffer: one kept result with its epoch, pending after a rollback."""

    def __init__(self):
        self.req = None
        self.result = None
        self.epoch = None
        self.pending = False
        self.hits = 0

    def reset(self):
        self.__init__()

    @property
    def valid(self):
        return self.req is not None

    def access_done(self, req, result, wrote, epoch):
        if keeps_result(req, wrote):
            self.req = dict(req)
            self.result = result
            self.epoch = epoch

    def verified(self, epoch):
        if self.valid and epoch == self.epoch:
            self.req = None
            self.pending = False

    def squash(self):
        self.pending = self.valid

    def lookup(self, req):
        """None (issue normally), ('hit', result) or ('miss', None) for a drain point."""
        if not self.pending:
            return None
        if same_access(req, self.req):
            self.pending = False
            self.hits += 1
            return "hit", self.result
        return "miss", None
