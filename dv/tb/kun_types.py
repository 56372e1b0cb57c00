# =============================================================================
# kun_types.py
# Bit layouts of the package structs for the testbench
# =============================================================================
"""Pack and unpack the kun_pkg structs that cross the top-level ports.

Verilator shows every struct port as one flat vector. In a packed struct the
first field sits in the most significant bits, and in a packed array element
[1] sits above element [0]. ``Struct.pack(dict) -> int`` and
``Struct.unpack(int) -> dict`` follow that rule. Nested structs and arrays
take and give nested dicts and lists. Missing fields pack as zero.

Layouts: ``RETIRE`` (kun_retire_t), ``RETIRE_LANES`` (kun_retire_lanes_t, a
list of two), ``DREQ``, ``DRSP``, ``FREQ``, ``FRSP``, ``RWR``,
``RWR_LANES``, ``RESTORE``, ``CAUSE``, ``FENCE_SET``.
"""

from __future__ import annotations

# -----------------------------------------------------------------------------
# Package constants
# -----------------------------------------------------------------------------

XLEN = 64
PADDR_W = 40
INSN_W = 32
NUM_LANES = 2
DATA_ID_W = 3
MAX_LOADS = 8
FETCH_ID_W = 2
MAX_FETCHES = 4
LINE_BYTES = 64
FETCH_BEATS = 8
CSR_ADDR_W = 12
NUM_IRQ = 3
CORE_IRQ_W = NUM_IRQ + 1

DEST_NONE = 0
DEST_INT = 1
DEST_FP = 2
DEST_CSR = 3

DOP_LOAD = 0
DOP_STORE = 1
DOP_AMO = 2
DOP_LR = 3
DOP_SC = 4
DOP_FENCE = 5
DOP_FENCE_I = 6

AMO_SWAP = 0
AMO_ADD = 1
AMO_XOR = 2
AMO_AND = 3
AMO_OR = 4
AMO_MIN = 5
AMO_MAX = 6
AMO_MINU = 7
AMO_MAXU = 8

SIZE_B = 0
SIZE_H = 1
SIZE_W = 2
SIZE_D = 3

CSR_PRIV = 0xFFF
CSR_MCYCLE = 0xB00
CSR_MINSTRET = 0xB02

# Build-time CSR list, shadow order (entry 0 first)
CSR_LIST = (
    CSR_PRIV,
    CSR_MINSTRET,
    CSR_MCYCLE,
    0x747,
    0x3B3,
    0x3B2,
    0x3B1,
    0x3B0,
    0x3A0,
    0x344,
    0x343,
    0x342,
    0x341,
    0x340,
    0x320,
    0x30A,
    0x306,
    0x305,
    0x304,
    0x303,
    0x302,
    0x301,
    0x300,
    0x180,
    0x143,
    0x142,
    0x141,
    0x140,
    0x10A,
    0x106,
    0x105,
    0x003,
)

CSR_RESET = (
    0x3,
    0x0,
    0x0,
    0x0,
    0x0,
    0x0,
    0x0,
    0x0,
    0x0,
    0x0,
    0x0,
    0x0,
    0x0,
    0x0,
    0x0,
    0x0,
    0x0,
    0x0,
    0x0,
    0x0,
    0x0,
    0x8000_0000_0014_112D,
    0x0000_000A_0000_0000,
    0x0,
    0x0,
    0x0,
    0x0,
    0x0,
    0x0,
    0x0,
    0x0,
    0x0,
)

# -----------------------------------------------------------------------------
# Layout classes
# -----------------------------------------------------------------------------


class Struct:
    """Packed struct: fields listed from the most significant down."""

    def __init__(self, name: str, fields: list[tuple[str, object]]):
        self.name = name
        self.fields = fields
        self.width = sum(_width(kind) for _, kind in fields)
        self._offsets = {}
        low = self.width
        for field_name, kind in fields:
            low -= _width(kind)
            self._offsets[field_name] = (low, kind)

    def pack(self, values: dict | None = None, **kwargs) -> int:
        values = dict(values or {}, **kwargs)
        unknown = set(values) - set(self._offsets)
        if unknown:
            raise KeyError(f"{self.name} has no field {sorted(unknown)}")
        word = 0
        for field_name, (low, kind) in self._offsets.items():
            value = values.get(field_name, 0)
            word |= _pack(kind, value) << low
        return word

    def unpack(self, word: int) -> dict:
        word = int(word)
        out = {}
        for field_name, (low, kind) in self._offsets.items():
            out[field_name] = _unpack(kind, (word >> low) & ((1 << _width(kind)) - 1))
        return out

    def offset(self, field_name: str) -> tuple[int, int]:
        """Least significant bit and width of a field."""
        low, kind = self._offsets[field_name]
        return low, _width(kind)


class Array:
    """Packed array: element [0] in the least significant bits."""

    def __init__(self, name: str, element, count: int):
        self.name = name
        self.element = element
        self.count = count
        self.width = _width(element) * count

    def pack(self, values) -> int:
        step = _width(self.element)
        word = 0
        for i, value in enumerate(values):
            if i >= self.count:
                raise IndexError(f"{self.name} holds {self.count} elements")
            word |= _pack(self.element, value) << (i * step)
        return word

    def unpack(self, word: int) -> list:
        word = int(word)
        step = _width(self.element)
        mask = (1 << step) - 1
        return [_unpack(self.element, (word >> (i * step)) & mask) for i in range(self.count)]


def _width(kind) -> int:
    return kind if isinstance(kind, int) else kind.width


def _pack(kind, value) -> int:
    if isinstance(kind, int):
        value = int(value)
        if value < 0 or value >> kind:
            raise ValueError(f"value 0x{value:x} does not fit {kind} bits")
        return value
    if isinstance(value, int):
        if value < 0 or value >> kind.width:
            raise ValueError(f"value 0x{value:x} does not fit {kind.name}")
        return value
    return kind.pack(value)


def _unpack(kind, word: int):
    if isinstance(kind, int):
        return word
    return kind.unpack(word)


# -----------------------------------------------------------------------------
# Port structs
# -----------------------------------------------------------------------------

CAUSE = Struct("kun_cause_t", [("intr", 1), ("code", 5)])

RETIRE = Struct(
    "kun_retire_t",
    [
        ("valid", 1),
        ("last", 1),
        ("store", 1),
        ("pc", XLEN),
        ("next_pc", XLEN),
        ("insn", INSN_W),
        ("dest", 2),
        ("dest_idx", CSR_ADDR_W),
        ("wdata", XLEN),
        ("trap", 1),
        ("cause", CAUSE),
    ],
)

RETIRE_LANES = Array("kun_retire_lanes_t", RETIRE, NUM_LANES)

FENCE_SET = Struct("kun_fence_set_t", [("i", 1), ("o", 1), ("r", 1), ("w", 1)])

DREQ = Struct(
    "kun_dreq_t",
    [
        ("op", 3),
        ("id", DATA_ID_W),
        ("addr", PADDR_W),
        ("size", 2),
        ("data", XLEN),
        ("amo", 4),
        ("aq", 1),
        ("rl", 1),
        ("pred", FENCE_SET),
        ("succ", FENCE_SET),
        ("pc", XLEN),
    ],
)

DRSP = Struct("kun_drsp_t", [("valid", 1), ("id", DATA_ID_W), ("data", XLEN), ("err", 1)])

FREQ = Struct("kun_freq_t", [("id", FETCH_ID_W), ("addr", PADDR_W)])

FRSP = Struct(
    "kun_frsp_t",
    [("valid", 1), ("id", FETCH_ID_W), ("data", XLEN), ("last", 1), ("err", 1)],
)

RWR = Struct("kun_rwr_t", [("valid", 1), ("dest", 2), ("idx", CSR_ADDR_W), ("data", XLEN)])

RWR_LANES = Array("kun_rwr_lanes_t", RWR, NUM_LANES)

RESTORE = Struct(
    "kun_restore_t",
    [
        ("halt_req", 1),
        ("halt_drain", 1),
        ("wr", RWR_LANES),
        ("pc_load", 1),
        ("pc", XLEN),
        ("inv_req", 1),
    ],
)

LAYOUTS = {
    layout.name: layout
    for layout in (CAUSE, RETIRE, RETIRE_LANES, FENCE_SET, DREQ, DRSP, FREQ, FRSP, RWR, RWR_LANES, RESTORE)
}


def shadow_index(dest: int, idx: int) -> int | None:
    """Shadow entry of a destination, or None when it is not shadowed."""
    if dest == DEST_INT and 1 <= idx <= 31:
        return idx - 1
    if dest == DEST_FP and 0 <= idx <= 31:
        return 31 + idx
    if dest == DEST_CSR and idx in CSR_LIST:
        return 63 + CSR_LIST.index(idx)
    return None
