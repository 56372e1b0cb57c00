# =============================================================================
# ingress_model.py
# Routing, record format and layouts for ingress tests
# =============================================================================

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2]))
from tb.kun_types import (  # noqa: E402
    CAUSE,
    CSR_LIST,
    DEST_CSR,
    DEST_FP,
    DEST_INT,
    DOP_LOAD,
    DOP_STORE,
    DREQ,
    DRSP,
    FREQ,
    FRSP,
    RETIRE,
    Array,
    Struct,
)

# -----------------------------------------------------------------------------
# Layouts
# -----------------------------------------------------------------------------

MODE_SPLIT = 0
MODE_DETECT = 1
MODE_ROLLBACK = 2

NUM_DEV = 8
PADDR_MASK = (1 << 40) - 1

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
RETIRE_LANES = Array("kun_retire_lanes_t", RETIRE, 2)
RETIRE_CORES = Array("core_retire", RETIRE_LANES, 2)
DREQ_CORES = Array("core_dreq", DREQ, 2)
DRSP_CORES = Array("core_drsp", DRSP, 2)
FREQ_CORES = Array("core_freq", FREQ, 2)
FRSP_CORES = Array("core_frsp", FRSP, 2)
IRQ_CORES = Array("core_irq", 4, 2)
IRQ_SYNC = Array("irq_sync", 3, 2)

# -----------------------------------------------------------------------------
# Device ranges
# -----------------------------------------------------------------------------

# Range 2 is programmed but disabled, so addresses inside it are normal memory.
DEV_RANGES = [
    (1, 0x00_1000_0000, 0x00_1000_0FFF),
    (1, 0x00_2000_0000, 0x00_2000_0007),
    (0, 0x00_3000_0000, 0x00_3000_FFFF),
    (1, 0xFF_FFFF_F000, 0xFF_FFFF_FFFF),
    (0, 0, 0),
    (0, 0, 0),
    (0, 0, 0),
    (0, 0, 0),
]


def make_cfg(mode=MODE_DETECT, skew=1, ranges=DEV_RANGES):
    return CFG.pack(
        mode_req=mode,
        skew=skew,
        dev_enable=sum(enable << n for n, (enable, _, _) in enumerate(ranges)),
        dev_base=[base for _, base, _ in ranges],
        dev_limit=[limit for _, _, limit in ranges],
        ack_timeout=1000,
    )


def in_device(addr, ranges=DEV_RANGES):
    addr &= PADDR_MASK
    return any(enable and base <= addr <= limit for enable, base, limit in ranges)


def edge_addresses(ranges=DEV_RANGES):
    """Aligned addresses at and just outside every range bound."""
    out = []
    for _, base, limit in ranges:
        if base == limit == 0:
            continue
        out += [base, limit & ~7, (base - 8) & PADDR_MASK, (limit + 1) & PADDR_MASK]
    return out

# -----------------------------------------------------------------------------
# Lockstep routing
# -----------------------------------------------------------------------------


def route(req, ranges=DEV_RANGES):
    """Port a leading-core request goes to, and its device flag."""
    device = int(in_device(req["addr"], ranges))
    if req["op"] == DOP_STORE:
        return "st", device
    if req["op"] == DOP_LOAD and not device:
        return "ld", device
    return "chk", device

# -----------------------------------------------------------------------------
# Record format
# -----------------------------------------------------------------------------


def shadow_entry(dest, idx):
    if dest == DEST_INT and 1 <= idx <= 31:
        return idx - 1
    if dest == DEST_FP and 0 <= idx <= 31:
        return 31 + idx
    if dest == DEST_CSR and idx in CSR_LIST:
        return 63 + CSR_LIST.index(idx)
    return None


def format_record(retire, ranges=DEV_RANGES):
    """kun_rec_t fields expected for one retirement record."""
    entry = shadow_entry(retire["dest"], retire["dest_idx"])
    device = int(bool(retire["store"]) and in_device(retire["wdata"], ranges)
                 and retire["wdata"] >> 40 == 0)
    return {
        "valid": retire["valid"],
        "last": retire["last"],
        "store": retire["store"],
        "device": device,
        "pc": retire["pc"],
        "next_pc": retire["next_pc"],
        "insn": retire["insn"],
        "dest": retire["dest"],
        "dest_idx": retire["dest_idx"],
        "shadow_hit": int(entry is not None),
        "shadow_idx": entry,
        "wdata": retire["wdata"],
        "trap": retire["trap"],
        "cause": retire["cause"],
    }


def record_diff(expected, observed):
    """Fields that differ; shadow_idx only counts on a hit, nothing on an invalid record."""
    if not expected["valid"]:
        return [] if not observed["valid"] else ["valid"]
    diff = []
    for name, value in expected.items():
        if name == "shadow_idx" and not expected["shadow_hit"]:
            continue
        if observed[name] != value:
            diff.append(name)
    return diff
