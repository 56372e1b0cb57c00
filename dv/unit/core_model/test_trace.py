# =============================================================================
# test_trace.py
# Spike log parser, builder and struct packing checks
# =============================================================================

import random
import re
import struct
import sys
from pathlib import Path

import pytest

REPO = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(REPO / "dv"))

from tb import kun_types as kt  # noqa: E402
from tb import spike_trace as st  # noqa: E402

# -----------------------------------------------------------------------------
# Known log
# -----------------------------------------------------------------------------

# Boot ROM, a CSR write, an FP operation with flags, an AMO, a failing SC,
# a store, an ecall trap, a handler that clears MPP, an mret to user mode and
# the tohost store.
LOG = """\
core   0: 0x0000000000001000 (0x00000297) auipc   t0, 0x0
core   0: 3 0x0000000000001000 (0x00000297) x5  0x0000000000001000
core   0: 0x0000000000001010 (0x00028067) jr      t0
core   0: 3 0x0000000000001010 (0x00028067)
core   0: >>>>  _start
core   0: 0x0000000080000000 (0x30529073) csrw    mtvec, t0
core   0: 3 0x0000000080000000 (0x30529073) c773_mtvec 0x0000000080000100
core   0: 0x0000000080000004 (0x1a1171d3) fdiv.d  ft3, ft2, ft1
core   0: 3 0x0000000080000004 (0x1a1171d3) c1_fflags 0x0000000000000008 f3  0x7ff0000000000000
core   0: 0x0000000080000008 (0x0c6e23af) amoswap.w.aq t2, t1, (t3)
core   0: 3 0x0000000080000008 (0x0c6e23af) x7  0xffffffff80000010 mem 0x0000000080000150 mem 0x0000000080000150 0x00000005
core   0: 0x000000008000000c (0x186e3f2f) sc.d    t5, t1, (t3)
core   0: 3 0x000000008000000c (0x186e3f2f) x30 0x0000000000000001
core   0: 0x0000000080000010 (0x006e1123) sh      t1, 2(t3)
core   0: 3 0x0000000080000010 (0x006e1123) mem 0x0000000080000152 0x0005
core   0: 0x0000000080000014 (0x00000073) ecall
core   0: exception trap_machine_ecall, epc 0x0000000080000014
core   0: >>>>  handler
core   0: 0x0000000080000100 (0x30029073) csrw    mstatus, t0
core   0: 3 0x0000000080000100 (0x30029073) c768_mstatus 0x0000000a00000080
core   0: 0x0000000080000104 (0x30200073) mret
core   0: 3 0x0000000080000104 (0x30200073) c768_mstatus 0x0000000a00000088
core   0: 0x0000000080000018 (0x0000b023) sd      zero, 0(ra)
core   0: 0 0x0000000080000018 (0x0000b023) mem 0x0000000080001000 0x0000000000000001
core   0: 0 0x000000008000001c (0xa001) j pc + 0
"""


@pytest.fixture
def trace():
    return st.parse_log(LOG, entry=0x80000000, tohost=0x80001000)


def test_boot_rom_dropped_and_end_at_tohost(trace):
    assert [s.pc for s in trace.steps] == [
        0x80000000,
        0x80000004,
        0x80000008,
        0x8000000C,
        0x80000010,
        0x80000014,
        0x80000100,
        0x80000104,
        0x80000018,
    ]
    assert trace.exit_code == 0
    assert trace.steps[-1].next_pc == 0x8000001C


def test_csr_and_fcsr_records(trace):
    (csr,) = trace[0].records
    assert (csr.dest, csr.dest_idx, csr.wdata, csr.last) == (kt.DEST_CSR, 0x305, 0x80000100, 1)
    fcsr, freg = trace[1].records
    assert (fcsr.dest, fcsr.dest_idx, fcsr.wdata, fcsr.last) == (kt.DEST_CSR, 0x003, 0x08, 0)
    assert (freg.dest, freg.dest_idx, freg.last) == (kt.DEST_FP, 3, 1)
    assert all(r.pc == 0x80000004 and r.next_pc == 0x80000008 for r in trace[1].records)


def test_amo_access(trace):
    access = trace[2].access
    assert access.op == kt.DOP_AMO and access.amo == kt.AMO_SWAP
    assert (access.addr, access.size, access.aq, access.rl) == (0x80000150, 2, 1, 0)
    assert access.expected == 0xFFFFFFFF80000010
    assert trace.stores()[0] == (2, 0x80000150, 2, 5)


def test_failed_sc_takes_address_from_rs1(trace):
    access = trace[3].access
    assert access.op == kt.DOP_SC and access.expected == 1
    # t3 is never written in this log, so rs1 reads as zero
    assert access.addr == 0
    assert all(s[0] != 3 for s in trace.stores())


def test_store_record_carries_address(trace):
    (record,) = trace[4].records
    assert record.store == 1 and record.dest == kt.DEST_NONE and record.wdata == 0x80000152
    access = trace[4].access
    assert (access.op, access.size, access.data) == (kt.DOP_STORE, 1, 5)


def test_trap_records(trace):
    step = trace[5]
    assert step.trap == st.Trap(0, 11, 0) and step.insn == 0x73
    names = [(r.dest_idx, r.wdata) for r in step.records]
    assert names == [(0x341, 0x80000014), (0x342, 11), (0x343, 0), (0x300, 0xA00000000 | (3 << 11))]
    assert all(r.trap == 1 and r.code == 11 and r.intr == 0 for r in step.records)
    assert [r.last for r in step.records] == [0, 0, 0, 1]
    assert all(r.next_pc == 0x80000100 for r in step.records)


def test_mret_reports_privilege(trace):
    mstatus, priv = trace[7].records
    assert (mstatus.dest_idx, priv.dest_idx, priv.wdata, priv.last) == (0x300, kt.CSR_PRIV, 0, 1)
    assert trace[8].priv == 0


def test_state_history(trace):
    assert trace.state_at(0) == st.initial_state()
    assert trace.value_at(1, kt.DEST_CSR, 0x305) == 0x80000100
    assert trace.value_at(0, kt.DEST_CSR, 0x305) == 0
    assert trace.value_at(2, kt.DEST_FP, 3) == 0x7FF0000000000000
    assert trace.value_at(8, kt.DEST_CSR, kt.CSR_PRIV) == 0
    assert trace.value_at(7, kt.DEST_CSR, kt.CSR_PRIV) == 3
    assert trace.value_at(7, kt.DEST_CSR, 0x300) == 0xA00000080
    assert trace.find_index(0x80000104) == 7


def test_privilege_disagreement_is_an_error():
    bad = LOG.replace("core   0: 0 0x0000000080000018", "core   0: 3 0x0000000080000018")
    with pytest.raises(st.TraceError):
        st.parse_log(bad, entry=0x80000000, tohost=0x80001000)


# -----------------------------------------------------------------------------
# Decode
# -----------------------------------------------------------------------------


@pytest.mark.parametrize(
    "insn, op, size, dest, rd",
    [
        (0x0082B383, kt.DOP_LOAD, 3, kt.DEST_INT, 7),  # ld t2, 8(t0)
        (0x001E4303, kt.DOP_LOAD, 0, kt.DEST_INT, 6),  # lbu t1, 1(t3)
        (0x000E2307, kt.DOP_LOAD, 2, kt.DEST_FP, 6),  # flw f6, 0(t3)
        (0x6008, kt.DOP_LOAD, 3, kt.DEST_INT, 10),  # c.ld a0, 0(s0)
        (0x006E00A3, kt.DOP_STORE, 0, kt.DEST_NONE, 0),  # sb
        (0xE31C, kt.DOP_STORE, 3, kt.DEST_NONE, 0),  # c.sd
        (0x100E3EAF, kt.DOP_LR, 3, kt.DEST_INT, 29),  # lr.d
        (0x0330000F, kt.DOP_FENCE, 3, kt.DEST_NONE, 0),  # fence rw, rw
        (0x0000100F, kt.DOP_FENCE_I, 3, kt.DEST_NONE, 0),
    ],
)
def test_decode(insn, op, size, dest, rd):
    access = st.decode_access(insn)
    assert (access.op, access.dest, access.rd) == (op, dest, rd)
    if op not in (kt.DOP_FENCE, kt.DOP_FENCE_I):
        assert access.size == size
    if op == kt.DOP_FENCE:
        assert (access.pred, access.succ) == (0b0011, 0b0011)


def test_decode_ignores_alu():
    assert st.decode_access(0x00A50533) is None  # add a0, a0, a0
    assert st.decode_access(0x4505) is None  # c.li a0, 1


# -----------------------------------------------------------------------------
# Struct layouts
# -----------------------------------------------------------------------------

WIDTHS = {
    "kun_retire_t": 248,
    "kun_retire_lanes_t": 496,
    "kun_dreq_t": 190,
    "kun_drsp_t": 69,
    "kun_freq_t": 42,
    "kun_frsp_t": 69,
    "kun_rwr_t": 79,
    "kun_rwr_lanes_t": 158,
    "kun_restore_t": 226,
}


@pytest.mark.parametrize("name, width", WIDTHS.items())
def test_widths(name, width):
    assert kt.LAYOUTS[name].width == width


def test_field_positions():
    assert kt.RETIRE.offset("valid") == (247, 1)
    assert kt.RETIRE.offset("pc") == (181, 64)
    assert kt.RETIRE.offset("wdata") == (7, 64)
    assert kt.DREQ.offset("op") == (187, 3)
    assert kt.DREQ.offset("addr") == (144, 40)
    assert kt.DREQ.offset("pred") == (68, 4)
    assert kt.RESTORE.offset("halt_req") == (225, 1)
    assert kt.RESTORE.offset("wr") == (66, 158)
    assert kt.RESTORE.offset("inv_req") == (0, 1)
    assert kt.FRSP.offset("data") == (2, 64)
    # Lane 1 in the upper half, its valid at bit 495
    assert kt.RETIRE_LANES.pack([{}, {"valid": 1}]) == 1 << 495
    assert kt.RESTORE.pack(wr=[{"valid": 1}, {}]) == 1 << 144
    assert kt.FENCE_SET.pack(i=1) == 0b1000


def _random_fields(layout, rng):
    if isinstance(layout, kt.Array):
        return [_random_fields(layout.element, rng) for _ in range(layout.count)]
    out = {}
    for name, kind in layout.fields:
        out[name] = rng.getrandbits(kind) if isinstance(kind, int) else _random_fields(kind, rng)
    return out


@pytest.mark.parametrize("name", sorted(kt.LAYOUTS))
def test_round_trip(name):
    layout = kt.LAYOUTS[name]
    rng = random.Random(7)
    for _ in range(50):
        fields = _random_fields(layout, rng)
        word = layout.pack(fields)
        assert word >> layout.width == 0
        assert layout.unpack(word) == fields
        assert layout.pack(layout.unpack(word)) == word


def test_pack_rejects_overflow():
    with pytest.raises(ValueError):
        kt.DRSP.pack(id=8)
    with pytest.raises(KeyError):
        kt.DRSP.pack(bogus=1)


def test_package_constants_match():
    text = (REPO / "rtl" / "pkg" / "kun_pkg.sv").read_text()
    listed = re.search(r"CSR_LIST = '\{(.*?)\};", text, re.S).group(1)
    addresses = []
    for item in re.findall(r"12'h([0-9A-Fa-f]+)|(CSR_\w+)", listed):
        addresses.append(int(item[0], 16) if item[0] else {"CSR_PRIV": 0xFFF, "CSR_MCYCLE": 0xB00, "CSR_MINSTRET": 0xB02}[item[1]])
    assert tuple(reversed(addresses)) == kt.CSR_LIST
    resets = re.search(r"CSR_RESET = '\{(.*?)\};", text, re.S).group(1)
    values = [int(v.replace("_", ""), 16) for v in re.findall(r"64'h([0-9A-Fa-f_]+)", resets)]
    assert tuple(reversed(values)) == kt.CSR_RESET
    for name in ("XLEN", "PADDR_W", "DATA_ID_W", "FETCH_ID_W", "CSR_ADDR_W", "MAX_LOADS", "MAX_FETCHES", "NUM_IRQ"):
        match = re.search(rf"localparam int unsigned {name} = (\d+);", text)
        assert int(match.group(1)) == getattr(kt, name), name


def test_shadow_index():
    assert kt.shadow_index(kt.DEST_INT, 1) == 0
    assert kt.shadow_index(kt.DEST_FP, 0) == 31
    assert kt.shadow_index(kt.DEST_CSR, kt.CSR_PRIV) == 63
    assert kt.shadow_index(kt.DEST_CSR, 0x003) == 94
    assert kt.shadow_index(kt.DEST_CSR, 0x7C0) is None


# -----------------------------------------------------------------------------
# Device tree and builder
# -----------------------------------------------------------------------------


def test_device_tree_header():
    blob = st._fdt_blob()
    magic, total, off_struct, off_strings = struct.unpack_from(">4I", blob)
    assert magic == 0xD00DFEED and total == len(blob)
    assert off_struct < off_strings < total
    assert b"memory@10000000" in blob and b"ns16550" not in blob


def test_build_smoke_program(tmp_path):
    elf, trace = st.build_program("smoke", out_dir=tmp_path)
    entry, segments, symbols = st.load_elf(elf)
    assert entry == st.RAM_BASE and trace[0].pc == entry
    assert "tohost" in symbols and trace.tohost == symbols["tohost"]
    assert trace.exit_code == 0
    assert all(st.RAM_BASE <= addr < st.RAM_BASE + st.RAM_SIZE for addr, _ in segments)
    # Cached: a second call reuses the folder
    elf_again, _ = st.build_program("smoke", out_dir=tmp_path)
    assert elf_again == elf


@pytest.mark.parametrize("name", st.PROGRAMS)
def test_programs_pass_in_spike(name):
    _elf, trace = st.build_program(name)
    assert trace.exit_code == 0
    assert len(trace) < 20_000
    for before, after in zip(trace.steps, trace.steps[1:]):
        assert before.next_pc == after.pc
        assert before.records and before.records[-1].last == 1
        assert sum(r.last for r in before.records) == 1
