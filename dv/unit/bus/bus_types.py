# =============================================================================
# bus_types.py
# Packed record layouts of the bus unit ports
# =============================================================================

class Record:
    """Packed struct, fields listed from the most significant end."""

    def __init__(self, *fields):
        self.fields = fields
        self.width = sum(w for _, w in fields)

    def pack(self, **values):
        word = 0
        for name, width in self.fields:
            value = values.get(name, 0)
            word = (word << width) | (int(value) & ((1 << width) - 1))
        return word

    def unpack(self, word):
        out = {}
        word = int(word)
        for name, width in reversed(self.fields):
            out[name] = word & ((1 << width) - 1)
            word >>= width
        return out


# -----------------------------------------------------------------------------
# Enums
# -----------------------------------------------------------------------------

MODE_SPLIT, MODE_DETECT, MODE_ROLLBACK = 0, 1, 2

DOP_LOAD, DOP_STORE, DOP_AMO, DOP_LR, DOP_SC, DOP_FENCE, DOP_FENCE_I = range(7)

AMO_SWAP, AMO_ADD, AMO_XOR, AMO_AND, AMO_OR = range(5)
AMO_MIN, AMO_MAX, AMO_MINU, AMO_MAXU = range(5, 9)
AMO_ALL = list(range(9))

CHK_DEV_LOAD, CHK_AMO, CHK_LR, CHK_SC = range(4)

ERR_BUS_WRITE = 10
ERR_FETCH_DEVICE = 13
FLD_FETCH_ADR = 12

RESP_OKAY, RESP_EXOKAY, RESP_SLVERR, RESP_DECERR = range(4)

# -----------------------------------------------------------------------------
# Records
# -----------------------------------------------------------------------------

DREQ = Record(("op", 3), ("id", 3), ("addr", 40), ("size", 2), ("data", 64),
              ("amo", 4), ("aq", 1), ("rl", 1), ("pred", 4), ("succ", 4),
              ("pc", 64))
DRSP = Record(("valid", 1), ("id", 3), ("data", 64), ("err", 1))
FREQ = Record(("id", 2), ("addr", 40))
FRSP = Record(("valid", 1), ("id", 2), ("data", 64), ("last", 1), ("err", 1))
LD_REQ = Record(("id", 3), ("addr", 40), ("size", 2))
LD_RSP = Record(("valid", 1), ("id", 3), ("data", 64), ("err", 1))
WR_BURST = Record(("addr", 40), ("beats_m1", 3), ("size", 2), ("device", 1),
                  ("epoch", 4))
WR_BEAT = Record(("data", 64), ("strb", 8), ("last", 1))
WR_DONE = Record(("valid", 1), ("err", 1), ("addr", 40), ("epoch", 4))
CHK_REQ = Record(("op", 2), ("addr", 40), ("size", 2), ("data", 64), ("amo", 4))
CHK_RSP = Record(("valid", 1), ("data", 64), ("err", 1), ("wrote", 1))
ERR = Record(("valid", 1), ("cause", 4), ("field", 4), ("epoch", 4),
             ("addr", 40))

NUM_DEV_RANGES = 8
CFG = Record(("mode_req", 2), ("skew", 3), ("lock_entry_pc", 64),
             ("split_entry_pc", 128), ("dist_min", 32), ("dist_max", 32),
             ("mark1", 32), ("mark2", 32), ("cb_util_mark", 4),
             ("sb_util_mark", 7), ("store_thresh", 6),
             ("store_age_limit", 16), ("retry_limit", 8),
             ("crc_watchdog", 16), ("ack_timeout", 16), ("dev_enable", 8),
             ("dev_base", 8 * 40), ("dev_limit", 8 * 40),
             ("irq_bus_err_en", 1))


def pack_array(values, width):
    """Packed array [n-1:0][width-1:0]: element 0 is the least significant."""
    word = 0
    for i, value in enumerate(values):
        word |= (int(value) & ((1 << width) - 1)) << (i * width)
    return word


def cfg_with_devices(ranges):
    """Configuration word with the given inclusive (base, limit) ranges."""
    enable = 0
    bases = [0] * NUM_DEV_RANGES
    limits = [0] * NUM_DEV_RANGES
    for i, (base, limit) in enumerate(ranges):
        enable |= 1 << i
        bases[i] = base
        limits[i] = limit
    return CFG.pack(dev_enable=enable, dev_base=pack_array(bases, 40),
                    dev_limit=pack_array(limits, 40))
