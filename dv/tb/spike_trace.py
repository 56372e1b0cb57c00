# =============================================================================
# spike_trace.py
# Test program builder and Spike commit-log parser
# =============================================================================
"""Build the test programs, run Spike on them and parse its commit log.

API
---
``build_program(name, out_dir=None) -> (elf_path, Trace)``
    Compiles ``dv/tests/cases/<name>.c`` or ``<name>.S``, or a generated
    program of that name in ``build/generated``, with crt0.S, lib.c and
    link.ld, runs Spike on the ELF and parses the log. Results are cached
    in ``build/programs/<name>-<hash>/`` by a hash of every input (sources,
    flags, Spike command line, this file), so a second call only parses.
    ``out_dir`` (or the ``KUN_PROGRAM_DIR`` environment variable) overrides
    the folder. A program whose own checks fail in Spike raises
    ``ProgramError``. A missing compiler or Spike raises ``ToolError``.

``PROGRAMS``
    Names of every program in dv/tests/cases.

``MEMORY_MAP``, ``RAM_BASE``, ``RAM_SIZE``, ``DEVICE_BASE``, ``DEVICE_SIZE``,
``UNMAPPED_ADDR``
    The testbench memory map. RAM is 1 MiB at 0x8000_0000 and the device
    range is 4 KiB at 0x1000_0000. Spike sees both as plain memory. Every
    other address answers SLVERR on the testbench bus and faults in Spike.
    In split mode each core runs its own program through its own AXI set,
    and the environment gives each set its own memory, so every program is
    linked at 0x8000_0000.

``load_elf(elf_path) -> (entry, [(addr, bytes)], {symbol: addr})``
    Loadable segments (file contents, zero-filled to the memory size) and
    the symbol table, for loading the testbench memories.

``parse_log(text, entry, tohost) -> Trace``
    Parses Spike output made with ``-l --log-commits``.

Trace
-----
``trace.steps``: list of ``Step`` in program order, one per retirement count
(an instruction that completes or a trap). The boot ROM is dropped: the
trace starts at the ELF entry, and its initial state is the reset state
(zero registers, the package's listed CSR reset values, machine mode).
crt0 clears every register first, so Spike's boot-ROM writes never matter.
The trace ends with the store to ``tohost``.

``trace.exit_code``: the code the program wrote to ``tohost`` (0 is a pass).

``trace.state_at(index) -> {(dest, idx): value}``: architectural state
before step ``index`` for every integer register (1..31), FP register
(0..31) and listed CSR (``kun_types.CSR_LIST``, privilege as 0xFFF). Values
change only through the steps' retirement records.

``trace.find_index(pc, near=None)``: index of the step at ``pc`` closest at
or before ``near`` (else the first after it).

``trace.stores()``: every memory write in order as ``(index, addr, size,
data)``, AMO and successful SC writes included. ``trace.final_memory(base,
size, initial)`` applies them to an image.

``trace.device_reads() -> {addr: count}``: loads, LR and AMO reads that
Spike performed in the device range, per byte address of the access.

Spike runs with ``-l --log-commits`` (the trap lines carry epc and tval)
and a device tree of its own (``--dtb``) holding the two memories and no
devices, because Spike's default tree puts a UART on top of the device
range and needs dtc.

Step
----
``index``, ``pc``, ``insn`` (0 when the fetch itself faulted), ``length``
(2 or 4), ``priv`` (privilege it ran at), ``next_pc``, ``records`` (list of
``Record`` exactly as the core reports them, last one with ``last`` set),
``trap`` (``None`` or ``Trap(intr, code, tval)``), ``access`` (``None`` or
``Access``: the data-port request the instruction makes), ``writes`` (the
raw logged register and CSR writes).

Access
------
``op`` (kun_types.DOP_*), ``addr``, ``size`` (log2 bytes), ``data`` (store
data or AMO/SC operand, right-justified), ``amo`` (kun_types.AMO_*), ``aq``,
``rl``, ``pred``, ``succ`` (4-bit fence sets), ``dest``/``rd`` (register
that receives the result, dest NONE if none), ``expected`` (Spike's value
of that register, ``None`` if it is not written), ``signed`` and ``fp``
(how a load extends its data), ``faults`` (Spike took a load access fault
on it).
"""

from __future__ import annotations

import bisect
import hashlib
import importlib.util
import os
import re
import shutil
import struct
import subprocess
import tempfile
from dataclasses import dataclass, field
from pathlib import Path

from . import kun_types as kt

# -----------------------------------------------------------------------------
# Memory map
# -----------------------------------------------------------------------------

RAM_BASE = 0x8000_0000
RAM_SIZE = 0x0010_0000
DEVICE_BASE = 0x1000_0000
DEVICE_SIZE = 0x0000_1000
UNMAPPED_ADDR = 0x4000_0000

MEMORY_MAP = {
    "ram": (RAM_BASE, RAM_SIZE),
    "device": (DEVICE_BASE, DEVICE_SIZE),
}

# -----------------------------------------------------------------------------
# Locations and flags
# -----------------------------------------------------------------------------

REPO_ROOT = Path(__file__).resolve().parents[2]
CASES_DIR = REPO_ROOT / "dv" / "tests" / "cases"
GENERATED_DIR = REPO_ROOT / "build" / "generated"
DEFAULT_OUT_DIR = REPO_ROOT / "build" / "programs"

GCC = "riscv64-unknown-elf-gcc"
CFLAGS = [
    "-march=rv64gc",
    "-mabi=lp64d",
    "-mcmodel=medany",
    "-nostdlib",
    "-nostartfiles",
    "-O2",
    "-ffreestanding",
    "-fno-tree-loop-distribute-patterns",
    "-static",
    "-Wl,--no-warn-rwx-segments",
]
COMMON_SOURCES = ["crt0.S", "lib.c"]
COMMON_INPUTS = ["crt0.S", "lib.c", "kun_test.h", "link.ld"]

SPIKE_ISA = "rv64gc"
SPIKE_INSN_LIMIT = 400_000
SPIKE_TIMEOUT_S = 120

PROGRAMS = sorted(
    p.stem
    for p in CASES_DIR.glob("*")
    if p.suffix in (".c", ".S") and p.name not in COMMON_SOURCES
)


class ToolError(RuntimeError):
    pass


class ProgramError(RuntimeError):
    pass


class TraceError(RuntimeError):
    pass


# -----------------------------------------------------------------------------
# Spike binary and device tree
# -----------------------------------------------------------------------------


def spike_paths() -> tuple[Path, Path]:
    """Spike binary and its library folder from the spike PyPI package."""
    spec = importlib.util.find_spec("riscv")
    if spec is None or not spec.submodule_search_locations:
        raise ToolError("Spike not found: install the 'spike' Python package")
    data = Path(list(spec.submodule_search_locations)[0]) / "data"
    binary = data / "bin" / "spike"
    if not binary.is_file():
        raise ToolError(f"Spike binary missing at {binary}")
    return binary, data / "lib"


def _fdt_blob() -> bytes:
    """Flattened device tree for Spike with the two memories and no devices.

    Spike's default tree places a UART at 0x1000_0000, on top of the device
    range, and needs dtc to build. This tree leaves out every device, so
    Spike treats the device range as memory and faults everywhere else.
    """

    def cells(*values):
        return b"".join(struct.pack(">I", v) for v in values)

    def string(text):
        return text.encode() + b"\0"

    tree = (
        "",
        [
            ("#address-cells", cells(2)),
            ("#size-cells", cells(2)),
            ("compatible", string("ucbbar,spike-bare-dev")),
            ("model", string("ucbbar,spike-bare")),
        ],
        [
            (
                "cpus",
                [
                    ("#address-cells", cells(1)),
                    ("#size-cells", cells(0)),
                    ("timebase-frequency", cells(10_000_000)),
                ],
                [
                    (
                        "cpu@0",
                        [
                            ("device_type", string("cpu")),
                            ("reg", cells(0)),
                            ("status", string("okay")),
                            ("compatible", string("riscv")),
                            ("riscv,isa", string("rv64imafdc")),
                            ("mmu-type", string("riscv,sv57")),
                            ("riscv,pmpregions", cells(16)),
                            ("riscv,pmpgranularity", cells(4)),
                            ("clock-frequency", cells(1_000_000_000)),
                        ],
                        [
                            (
                                "interrupt-controller",
                                [
                                    ("#address-cells", cells(2)),
                                    ("#interrupt-cells", cells(1)),
                                    ("interrupt-controller", b""),
                                    ("compatible", string("riscv,cpu-intc")),
                                    ("phandle", cells(1)),
                                ],
                                [],
                            )
                        ],
                    )
                ],
            ),
            (
                f"memory@{DEVICE_BASE:x}",
                [
                    ("device_type", string("memory")),
                    ("reg", cells(0, DEVICE_BASE, 0, DEVICE_SIZE)),
                ],
                [],
            ),
            (
                f"memory@{RAM_BASE:x}",
                [
                    ("device_type", string("memory")),
                    ("reg", cells(0, RAM_BASE, 0, RAM_SIZE)),
                ],
                [],
            ),
            ("htif", [("compatible", string("ucb,htif0"))], []),
        ],
    )

    strings = bytearray()
    offsets: dict[str, int] = {}

    def name_offset(name):
        if name not in offsets:
            offsets[name] = len(strings)
            strings.extend(name.encode() + b"\0")
        return offsets[name]

    def pad(data):
        return data + b"\0" * (-len(data) % 4)

    def node(entry):
        name, props, children = entry
        out = cells(1) + pad(name.encode() + b"\0")
        for prop, value in props:
            out += cells(3, len(value), name_offset(prop)) + pad(value)
        for child in children:
            out += node(child)
        return out + cells(2)

    body = node(tree) + cells(9)
    header_size = 40
    reserve = b"\0" * 16
    off_reserve = header_size
    off_struct = off_reserve + len(reserve)
    off_strings = off_struct + len(body)
    total = off_strings + len(strings)
    header = struct.pack(
        ">10I",
        0xD00DFEED,
        total,
        off_struct,
        off_strings,
        off_reserve,
        17,
        16,
        0,
        len(strings),
        len(body),
    )
    return header + reserve + body + bytes(strings)


def spike_args(elf: Path, dtb: Path, log: Path) -> list[str]:
    binary, _ = spike_paths()
    memories = f"-m0x{DEVICE_BASE:x}:0x{DEVICE_SIZE:x},0x{RAM_BASE:x}:0x{RAM_SIZE:x}"
    return [
        str(binary),
        f"--isa={SPIKE_ISA}",
        memories,
        f"--dtb={dtb}",
        f"--instructions={SPIKE_INSN_LIMIT}",
        "-l",
        "--log-commits",
        f"--log={log}",
        str(elf),
    ]


def run_spike(elf: Path, log: Path) -> int:
    """Run Spike on an ELF into a log file and return its exit status."""
    binary, lib = spike_paths()
    dtb = log.with_suffix(".dtb")
    dtb.write_bytes(_fdt_blob())
    env = dict(os.environ)
    env["LD_LIBRARY_PATH"] = os.pathsep.join(
        filter(None, [str(lib), env.get("LD_LIBRARY_PATH", "")])
    )
    try:
        result = subprocess.run(
            spike_args(elf, dtb, log),
            env=env,
            capture_output=True,
            text=True,
            timeout=SPIKE_TIMEOUT_S,
        )
    except subprocess.TimeoutExpired as exc:
        raise ToolError(f"Spike timed out on {elf}") from exc
    if result.returncode < 0 or "terminate called" in result.stderr:
        raise ToolError(f"Spike failed on {elf}: {result.stderr.strip()}")
    return result.returncode


# -----------------------------------------------------------------------------
# ELF reading
# -----------------------------------------------------------------------------


def load_elf(path) -> tuple[int, list[tuple[int, bytes]], dict[str, int]]:
    data = Path(path).read_bytes()
    if data[:4] != b"\x7fELF" or data[4] != 2 or data[5] != 1:
        raise ToolError(f"{path} is not a little-endian ELF64 file")
    (entry, phoff, shoff) = struct.unpack_from("<QQQ", data, 24)
    (phentsize, phnum, shentsize, shnum) = struct.unpack_from("<HHHH", data, 54)

    segments = []
    for i in range(phnum):
        (ptype, _flags, offset, _vaddr, paddr, filesz, memsz, _align) = struct.unpack_from(
            "<IIQQQQQQ", data, phoff + i * phentsize
        )
        if ptype == 1 and memsz:
            image = data[offset : offset + filesz] + b"\0" * (memsz - filesz)
            segments.append((paddr, image))

    sections = [struct.unpack_from("<IIQQQQIIQQ", data, shoff + i * shentsize) for i in range(shnum)]
    symbols: dict[str, int] = {}
    for sh in sections:
        if sh[1] != 2:
            continue
        strtab = sections[sh[6]]
        for off in range(sh[4], sh[4] + sh[5], sh[9]):
            (name, _info, _other, _shndx, value, _size) = struct.unpack_from("<IBBHQQ", data, off)
            if name:
                end = data.index(b"\0", strtab[4] + name)
                symbols[data[strtab[4] + name : end].decode()] = value
    return entry, segments, symbols


# -----------------------------------------------------------------------------
# Instruction decode for the data port
# -----------------------------------------------------------------------------

AMO_FUNCT5 = {
    0b00001: kt.AMO_SWAP,
    0b00000: kt.AMO_ADD,
    0b00100: kt.AMO_XOR,
    0b01100: kt.AMO_AND,
    0b01000: kt.AMO_OR,
    0b10000: kt.AMO_MIN,
    0b10100: kt.AMO_MAX,
    0b11000: kt.AMO_MINU,
    0b11100: kt.AMO_MAXU,
}


@dataclass
class Access:
    op: int
    size: int = 3
    addr: int = 0
    data: int = 0
    amo: int = 0
    aq: int = 0
    rl: int = 0
    pred: int = 0
    succ: int = 0
    dest: int = kt.DEST_NONE
    rd: int = 0
    rs2: int = 0
    signed: bool = False
    fp: bool = False
    expected: int | None = None
    faults: bool = False

    @property
    def is_drain(self) -> bool:
        return self.op in (kt.DOP_AMO, kt.DOP_LR, kt.DOP_SC, kt.DOP_FENCE, kt.DOP_FENCE_I)


def decode_access(insn: int) -> Access | None:
    """Data-port request kind of an instruction, without its address."""
    if insn & 3 != 3:
        quadrant = insn & 3
        funct3 = (insn >> 13) & 7
        if quadrant == 0:
            rd = 8 + ((insn >> 2) & 7)
            table = {
                1: (kt.DOP_LOAD, 3, kt.DEST_FP, False),
                2: (kt.DOP_LOAD, 2, kt.DEST_INT, True),
                3: (kt.DOP_LOAD, 3, kt.DEST_INT, True),
                5: (kt.DOP_STORE, 3, kt.DEST_NONE, False),
                6: (kt.DOP_STORE, 2, kt.DEST_NONE, False),
                7: (kt.DOP_STORE, 3, kt.DEST_NONE, False),
            }
        elif quadrant == 2:
            rd = (insn >> 7) & 31
            table = {
                1: (kt.DOP_LOAD, 3, kt.DEST_FP, False),
                2: (kt.DOP_LOAD, 2, kt.DEST_INT, True),
                3: (kt.DOP_LOAD, 3, kt.DEST_INT, True),
                5: (kt.DOP_STORE, 3, kt.DEST_NONE, False),
                6: (kt.DOP_STORE, 2, kt.DEST_NONE, False),
                7: (kt.DOP_STORE, 3, kt.DEST_NONE, False),
            }
        else:
            return None
        if funct3 not in table:
            return None
        op, size, dest, signed = table[funct3]
        if dest == kt.DEST_NONE:
            rd = 0
        return Access(op=op, size=size, dest=dest, rd=rd, signed=signed, fp=dest == kt.DEST_FP)

    opcode = insn & 0x7F
    funct3 = (insn >> 12) & 7
    rd = (insn >> 7) & 31
    rs2 = (insn >> 20) & 31
    if opcode == 0x03 and funct3 != 7:
        return Access(op=kt.DOP_LOAD, size=funct3 & 3, dest=kt.DEST_INT, rd=rd, signed=funct3 < 4)
    if opcode == 0x07 and funct3 in (2, 3):
        return Access(op=kt.DOP_LOAD, size=funct3, dest=kt.DEST_FP, rd=rd, fp=True)
    if opcode == 0x23 and funct3 < 4:
        return Access(op=kt.DOP_STORE, size=funct3, rs2=rs2)
    if opcode == 0x27 and funct3 in (2, 3):
        return Access(op=kt.DOP_STORE, size=funct3, rs2=rs2)
    if opcode == 0x2F and funct3 in (2, 3):
        funct5 = insn >> 27
        common = dict(size=funct3, aq=(insn >> 26) & 1, rl=(insn >> 25) & 1, dest=kt.DEST_INT, rd=rd, signed=True)
        if funct5 == 0b00010:
            return Access(op=kt.DOP_LR, **common)
        if funct5 == 0b00011:
            return Access(op=kt.DOP_SC, rs2=rs2, **common)
        if funct5 in AMO_FUNCT5:
            return Access(op=kt.DOP_AMO, amo=AMO_FUNCT5[funct5], rs2=rs2, **common)
        return None
    if opcode == 0x0F and funct3 == 0:
        return Access(op=kt.DOP_FENCE, pred=(insn >> 24) & 15, succ=(insn >> 20) & 15)
    if opcode == 0x0F and funct3 == 1:
        return Access(op=kt.DOP_FENCE_I)
    return None


# -----------------------------------------------------------------------------
# Records and steps
# -----------------------------------------------------------------------------


@dataclass
class Record:
    pc: int
    next_pc: int
    insn: int
    dest: int = kt.DEST_NONE
    dest_idx: int = 0
    wdata: int = 0
    store: int = 0
    trap: int = 0
    intr: int = 0
    code: int = 0
    last: int = 0
    valid: int = 1

    def fields(self) -> dict:
        """Field dictionary for kun_types.RETIRE.pack."""
        return {
            "valid": self.valid,
            "last": self.last,
            "store": self.store,
            "pc": self.pc,
            "next_pc": self.next_pc,
            "insn": self.insn,
            "dest": self.dest,
            "dest_idx": self.dest_idx,
            "wdata": self.wdata,
            "trap": self.trap,
            "cause": {"intr": self.intr, "code": self.code},
        }


@dataclass
class Trap:
    intr: int
    code: int
    tval: int


@dataclass
class Step:
    index: int
    pc: int
    insn: int
    length: int
    priv: int
    next_pc: int = 0
    trap: Trap | None = None
    access: Access | None = None
    writes: list = field(default_factory=list)
    mems: list = field(default_factory=list)
    records: list = field(default_factory=list)


TRAP_CODES = {
    "trap_instruction_address_misaligned": 0,
    "trap_instruction_access_fault": 1,
    "trap_illegal_instruction": 2,
    "trap_breakpoint": 3,
    "trap_load_address_misaligned": 4,
    "trap_load_access_fault": 5,
    "trap_store_address_misaligned": 6,
    "trap_store_access_fault": 7,
    "trap_user_ecall": 8,
    "trap_supervisor_ecall": 9,
    "trap_virtual_supervisor_ecall": 10,
    "trap_machine_ecall": 11,
    "trap_instruction_page_fault": 12,
    "trap_load_page_fault": 13,
    "trap_store_page_fault": 15,
}

CSR_FFLAGS = 0x001
CSR_FRM = 0x002
CSR_FCSR = 0x003
CSR_SSTATUS = 0x100
CSR_SEPC = 0x141
CSR_SCAUSE = 0x142
CSR_STVAL = 0x143
CSR_MSTATUS = 0x300
CSR_MEDELEG = 0x302
CSR_MIDELEG = 0x303
CSR_MEPC = 0x341
CSR_MCAUSE = 0x342
CSR_MTVAL = 0x343

INSN_MRET = 0x30200073
INSN_SRET = 0x10200073

MASK64 = (1 << 64) - 1

_INSN_LINE = re.compile(r"^core\s+\d+: 0x([0-9a-f]+) \(0x([0-9a-f]+)\)")
_COMMIT_LINE = re.compile(r"^core\s+\d+: (\d) 0x([0-9a-f]+) \(0x([0-9a-f]+)\)(.*)$")
_TRAP_LINE = re.compile(r"^core\s+\d+: exception (.+?), epc 0x([0-9a-f]+)")
_TVAL_LINE = re.compile(r"^core\s+\d+:\s+tval 0x([0-9a-f]+)")
_CSR_TOKEN = re.compile(r"^c(\d+)_")


def _size_mask(size: int) -> int:
    return (1 << (8 << size)) - 1


class Trace:
    def __init__(self, steps: list[Step], exit_code: int | None, tohost: int):
        self.steps = steps
        self.exit_code = exit_code
        self.tohost = tohost
        self._build_history()

    def __len__(self) -> int:
        return len(self.steps)

    def __getitem__(self, index: int) -> Step:
        return self.steps[index]

    # Architectural state history
    def _build_history(self) -> None:
        self.initial = initial_state()
        self._history: dict[tuple[int, int], tuple[list[int], list[int]]] = {}
        for step in self.steps:
            for rec in step.records:
                if rec.dest == kt.DEST_NONE:
                    continue
                key = (rec.dest, rec.dest_idx)
                indices, values = self._history.setdefault(key, ([], []))
                if indices and indices[-1] == step.index:
                    values[-1] = rec.wdata
                else:
                    indices.append(step.index)
                    values.append(rec.wdata)

    def value_at(self, index: int, dest: int, idx: int) -> int | None:
        key = (dest, idx)
        hist = self._history.get(key)
        if hist:
            pos = bisect.bisect_left(hist[0], index)
            if pos:
                return hist[1][pos - 1]
        return self.initial.get(key)

    def state_at(self, index: int) -> dict[tuple[int, int], int]:
        return {key: self.value_at(index, *key) for key in self.initial}

    def pc_at(self, index: int) -> int:
        if index < len(self.steps):
            return self.steps[index].pc
        return self.steps[-1].next_pc

    def find_index(self, pc: int, near: int | None = None) -> int | None:
        hits = [s.index for s in self.steps if s.pc == pc]
        if not hits:
            return None
        if near is None:
            return hits[0]
        before = [i for i in hits if i <= near]
        return before[-1] if before else hits[0]

    # Memory effects
    def stores(self) -> list[tuple[int, int, int, int]]:
        out = []
        for step in self.steps:
            for addr, data, size in step.mems:
                if data is not None:
                    out.append((step.index, addr, size, data))
        return out

    def final_memory(self, base: int, size: int, initial: bytes | None = None) -> bytearray:
        image = bytearray(initial) if initial is not None else bytearray(size)
        for _index, addr, width, data in self.stores():
            offset = addr - base
            if 0 <= offset < size:
                image[offset : offset + (1 << width)] = data.to_bytes(1 << width, "little")
        return image

    def device_reads(self) -> dict[int, int]:
        """Loads per address inside the device range, as Spike performed them."""
        counts: dict[int, int] = {}
        for step in self.steps:
            acc = step.access
            if acc is None or acc.op not in (kt.DOP_LOAD, kt.DOP_LR, kt.DOP_AMO):
                continue
            if DEVICE_BASE <= acc.addr < DEVICE_BASE + DEVICE_SIZE and not acc.faults:
                counts[acc.addr] = counts.get(acc.addr, 0) + 1
        return counts


def initial_state() -> dict[tuple[int, int], int]:
    state = {(kt.DEST_INT, i): 0 for i in range(1, 32)}
    state.update({(kt.DEST_FP, i): 0 for i in range(32)})
    for addr, value in zip(kt.CSR_LIST, kt.CSR_RESET):
        state[(kt.DEST_CSR, addr)] = value
    return state


# -----------------------------------------------------------------------------
# Log parsing
# -----------------------------------------------------------------------------


def _parse_commit_tail(tail: str):
    tokens = tail.split()
    writes = []
    mems = []
    i = 0
    while i < len(tokens):
        tok = tokens[i]
        if tok == "mem":
            addr = int(tokens[i + 1], 16)
            i += 2
            if i < len(tokens) and tokens[i].startswith("0x"):
                digits = len(tokens[i]) - 2
                size = {2: 0, 4: 1, 8: 2, 16: 3}[digits]
                mems.append((addr, int(tokens[i], 16), size))
                i += 1
            else:
                mems.append((addr, None, None))
            continue
        value = int(tokens[i + 1], 16)
        i += 2
        if tok[0] == "x" and tok[1:].isdigit():
            writes.append((kt.DEST_INT, int(tok[1:]), value))
        elif tok[0] == "f" and tok[1:].isdigit():
            writes.append((kt.DEST_FP, int(tok[1:]), value))
        else:
            match = _CSR_TOKEN.match(tok)
            if not match:
                raise TraceError(f"unknown commit log item {tok!r}")
            writes.append((kt.DEST_CSR, int(match.group(1)), value))
    return writes, mems


def parse_log(text: str, entry: int, tohost: int) -> Trace:
    """Parse Spike's -l --log-commits output into program-order steps."""
    raw = []
    pending_insn: dict[int, int] = {}
    started = False
    pending_trap = None

    for line in text.splitlines():
        match = _COMMIT_LINE.match(line)
        if match:
            priv, pc, insn, tail = int(match.group(1)), int(match.group(2), 16), int(match.group(3), 16), match.group(4)
            if not started:
                if pc != entry:
                    continue
                started = True
            writes, mems = _parse_commit_tail(tail)
            raw.append(("insn", priv, pc, insn, writes, mems))
            pending_insn.clear()
            if any(addr == tohost and data is not None for addr, data, _ in mems):
                break
            continue
        match = _INSN_LINE.match(line)
        if match:
            pending_insn[int(match.group(1), 16)] = int(match.group(2), 16)
            continue
        match = _TRAP_LINE.match(line)
        if match and started:
            name, epc = match.group(1), int(match.group(2), 16)
            if name.startswith("interrupt"):
                intr, code = 1, int(name.split("#")[-1])
            elif name in TRAP_CODES:
                intr, code = 0, TRAP_CODES[name]
            else:
                raise TraceError(f"unknown trap {name!r}")
            pending_trap = ["trap", intr, code, epc, 0, pending_insn.get(epc, 0)]
            raw.append(pending_trap)
            pending_insn.clear()
            continue
        match = _TVAL_LINE.match(line)
        if match and pending_trap is not None:
            pending_trap[4] = int(match.group(1), 16)
            continue

    if not started:
        raise TraceError(f"no instruction at the entry point 0x{entry:x} in the log")

    exit_code = None
    last = raw[-1]
    if last[0] == "insn":
        for addr, data, _ in last[5]:
            if addr == tohost and data is not None:
                exit_code = data >> 1
    return Trace(_build_steps(raw), exit_code, tohost)


def _build_steps(raw) -> list[Step]:
    state = initial_state()
    priv = 3
    steps: list[Step] = []

    for index, item in enumerate(raw):
        if item[0] == "insn":
            _, logged_priv, pc, insn, writes, mems = item
            if logged_priv != priv:
                raise TraceError(
                    f"privilege {logged_priv} at 0x{pc:x} where the trace rules give {priv}"
                )
            step = Step(index=index, pc=pc, insn=insn, length=4 if insn & 3 == 3 else 2, priv=priv)
            step.writes = writes
            step.mems = mems
        else:
            _, intr, code, epc, tval, insn = item
            step = Step(index=index, pc=epc, insn=insn, length=4 if insn & 3 == 3 else 2, priv=priv)
            step.trap = Trap(intr, code, tval)
        steps.append(step)
        priv = _fill_step(step, state, priv)

    for step, following in zip(steps, steps[1:]):
        step.next_pc = following.pc
    if steps:
        steps[-1].next_pc = (steps[-1].pc + steps[-1].length) & MASK64
    for step in steps:
        for rec in step.records:
            rec.next_pc = step.next_pc
    return steps


def _fill_step(step: Step, state: dict, priv: int) -> int:
    """Set the step's access and records, update state, return the new privilege."""
    records: list[Record] = []

    def add(dest, idx, value, **extra):
        records.append(Record(pc=step.pc, next_pc=0, insn=step.insn, dest=dest, dest_idx=idx, wdata=value, **extra))
        if dest != kt.DEST_NONE:
            state[(dest, idx)] = value

    access = decode_access(step.insn) if step.insn else None

    if step.trap is not None:
        trap = step.trap
        faulting = {5: (kt.DOP_LOAD, kt.DOP_LR), 7: (kt.DOP_AMO, kt.DOP_SC)}
        if access is not None and not trap.intr and access.op in faulting.get(trap.code, ()):
            access.addr = trap.tval
            access.faults = True
            access.expected = None
            if access.op in (kt.DOP_AMO, kt.DOP_SC):
                rs2 = access.rs2
                access.data = state[(kt.DEST_INT, rs2)] & _size_mask(access.size) if rs2 else 0
            step.access = access

        cause = (trap.intr << 63) | trap.code
        deleg = state.get((kt.DEST_CSR, CSR_MIDELEG if trap.intr else CSR_MEDELEG), 0)
        mstatus = state[(kt.DEST_CSR, CSR_MSTATUS)]
        if priv <= 1 and (deleg >> trap.code) & 1:
            target = 1
            mstatus = (mstatus & ~(1 << 5)) | (((mstatus >> 1) & 1) << 5)
            mstatus = (mstatus & ~(1 << 1) & ~(1 << 8)) | ((priv & 1) << 8)
            csrs = (CSR_SEPC, CSR_SCAUSE, CSR_STVAL)
        else:
            target = 3
            mstatus = (mstatus & ~(1 << 7)) | (((mstatus >> 3) & 1) << 7)
            mstatus = (mstatus & ~(1 << 3) & ~(3 << 11)) | (priv << 11)
            csrs = (CSR_MEPC, CSR_MCAUSE, CSR_MTVAL)
        cause_fields = dict(trap=1, intr=trap.intr, code=trap.code)
        add(kt.DEST_CSR, csrs[0], step.pc, **cause_fields)
        add(kt.DEST_CSR, csrs[1], cause, **cause_fields)
        add(kt.DEST_CSR, csrs[2], trap.tval, **cause_fields)
        add(kt.DEST_CSR, CSR_MSTATUS, mstatus, **cause_fields)
        new_priv = target
    else:
        new_priv = priv
        if step.insn == INSN_MRET:
            new_priv = (state[(kt.DEST_CSR, CSR_MSTATUS)] >> 11) & 3
        elif step.insn == INSN_SRET:
            new_priv = (state[(kt.DEST_CSR, CSR_MSTATUS)] >> 8) & 1

        if access is not None:
            step.access = access
            _fill_access(step, access, state)

        fcsr_done = False
        for dest, idx, value in step.writes:
            if dest == kt.DEST_CSR and idx in (CSR_FFLAGS, CSR_FRM, CSR_FCSR):
                if fcsr_done:
                    continue
                fcsr_done = True
                fcsr = state[(kt.DEST_CSR, CSR_FCSR)]
                for d2, i2, v2 in step.writes:
                    if d2 != kt.DEST_CSR:
                        continue
                    if i2 == CSR_FFLAGS:
                        fcsr = (fcsr & ~0x1F) | (v2 & 0x1F)
                    elif i2 == CSR_FRM:
                        fcsr = (fcsr & ~0xE0) | ((v2 & 7) << 5)
                    elif i2 == CSR_FCSR:
                        fcsr = v2 & 0xFF
                add(kt.DEST_CSR, CSR_FCSR, fcsr)
            elif dest == kt.DEST_CSR and idx == CSR_SSTATUS:
                continue
            else:
                add(dest, idx, value)

        if not records:
            is_store = access is not None and access.op == kt.DOP_STORE
            add(kt.DEST_NONE, 0, access.addr if is_store else 0, store=int(is_store))

    if new_priv != priv:
        extra = dict(trap=1, intr=step.trap.intr, code=step.trap.code) if step.trap else {}
        add(kt.DEST_CSR, kt.CSR_PRIV, new_priv, **extra)
    records[-1].last = 1
    step.records = records
    return new_priv


def _fill_access(step: Step, access: Access, state: dict) -> None:
    mask = _size_mask(access.size)
    loads = [addr for addr, data, _ in step.mems if data is None]
    stores = [(addr, data, size) for addr, data, size in step.mems if data is not None]

    if access.op in (kt.DOP_LOAD, kt.DOP_LR):
        if not loads:
            raise TraceError(f"load at 0x{step.pc:x} without an address in the log")
        access.addr = loads[0]
    elif access.op == kt.DOP_STORE:
        if not stores:
            raise TraceError(f"store at 0x{step.pc:x} without data in the log")
        access.addr, access.data, size = stores[0]
        if size != access.size:
            raise TraceError(f"store at 0x{step.pc:x} logs size {size}, decodes {access.size}")
    elif access.op == kt.DOP_AMO:
        access.addr = loads[0] if loads else stores[0][0]
        access.data = state[(kt.DEST_INT, access.rs2)] & mask if access.rs2 else 0
    elif access.op == kt.DOP_SC:
        access.data = state[(kt.DEST_INT, access.rs2)] & mask if access.rs2 else 0
        if stores:
            access.addr = stores[0][0]
        else:
            # A failed SC logs no memory access, so its address is rs1
            rs1 = (step.insn >> 15) & 31
            access.addr = state[(kt.DEST_INT, rs1)] if rs1 else 0

    if access.rd and access.dest != kt.DEST_NONE:
        for dest, idx, value in step.writes:
            if dest == access.dest and idx == access.rd:
                access.expected = value


# -----------------------------------------------------------------------------
# Build
# -----------------------------------------------------------------------------


def _source_of(name: str) -> Path:
    for folder in (CASES_DIR, GENERATED_DIR):
        for suffix in (".c", ".S"):
            path = folder / f"{name}{suffix}"
            if path.is_file():
                return path
    raise ProgramError(f"no program named {name!r} in {CASES_DIR} or {GENERATED_DIR}")


def program_hash(name: str) -> str:
    digest = hashlib.sha256()
    for path in [_source_of(name)] + [CASES_DIR / n for n in COMMON_INPUTS] + [Path(__file__)]:
        digest.update(path.name.encode())
        digest.update(path.read_bytes())
    digest.update(" ".join(CFLAGS).encode())
    digest.update(f"{SPIKE_ISA} {SPIKE_INSN_LIMIT} {MEMORY_MAP}".encode())
    return digest.hexdigest()[:16]


def compile_program(name: str, elf: Path) -> None:
    if shutil.which(GCC) is None:
        raise ToolError(f"{GCC} not found: install the Debian package gcc-riscv64-unknown-elf")
    sources = [str(CASES_DIR / n) for n in COMMON_SOURCES] + [str(_source_of(name))]
    cmd = [GCC, *CFLAGS, f"-I{CASES_DIR}", "-T", str(CASES_DIR / "link.ld"), "-o", str(elf), *sources, "-lgcc"]
    result = subprocess.run(cmd, capture_output=True, text=True)
    if result.returncode:
        raise ProgramError(f"compiling {name} failed:\n{result.stderr}")


def build_program(name: str, out_dir=None) -> tuple[Path, Trace]:
    base = Path(out_dir or os.environ.get("KUN_PROGRAM_DIR") or DEFAULT_OUT_DIR)
    folder = base / f"{name}-{program_hash(name)}"
    elf = folder / f"{name}.elf"
    log = folder / "spike.log"

    if not (elf.is_file() and log.is_file()):
        base.mkdir(parents=True, exist_ok=True)
        work = Path(tempfile.mkdtemp(prefix=f"{name}-", dir=base))
        try:
            compile_program(name, work / elf.name)
            run_spike(work / elf.name, work / log.name)
        except Exception:
            shutil.rmtree(work, ignore_errors=True)
            raise
        try:
            work.rename(folder)
        except OSError:
            shutil.rmtree(work, ignore_errors=True)

    entry, _segments, symbols = load_elf(elf)
    if "tohost" not in symbols:
        raise ProgramError(f"{name} has no tohost symbol")
    trace = parse_log(log.read_text(), entry, symbols["tohost"])
    if trace.exit_code is None:
        raise ProgramError(f"{name} never wrote tohost in Spike")
    if trace.exit_code != 0:
        raise ProgramError(f"{name} failed its own check {trace.exit_code} in Spike")
    return elf, trace
