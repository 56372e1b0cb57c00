# =============================================================================
# core_block.py
# Block-side stand-in for core model tests
# =============================================================================
"""Answers one core's fetch and data ports from a flat memory.

RAM and the device range hold the program image. Every other address
answers with ``err``. Ready follows a fixed pattern, responses return after
a fixed latency, one beat or response per cycle. Stores are journaled with
the retirement count of their instruction, so ``rollback(count)`` undoes
every store at or after a count, as the store buffer of the block would.
"""

from __future__ import annotations

from collections import deque

from cocotb.triggers import RisingEdge

from tb import kun_types as kt
from tb import spike_trace as st

MASK64 = (1 << 64) - 1


def amo_result(func: int, old: int, operand: int, size: int) -> int:
    bits = 8 << size
    mask = (1 << bits) - 1

    def signed(value):
        value &= mask
        return value - (1 << bits) if value >> (bits - 1) else value

    table = {
        kt.AMO_SWAP: lambda: operand,
        kt.AMO_ADD: lambda: old + operand,
        kt.AMO_XOR: lambda: old ^ operand,
        kt.AMO_AND: lambda: old & operand,
        kt.AMO_OR: lambda: old | operand,
        kt.AMO_MIN: lambda: old if signed(old) < signed(operand) else operand,
        kt.AMO_MAX: lambda: old if signed(old) > signed(operand) else operand,
        kt.AMO_MINU: lambda: min(old & mask, operand & mask),
        kt.AMO_MAXU: lambda: max(old & mask, operand & mask),
    }
    return table[func]() & mask


class CoreBlock:
    def __init__(self, dut, core: int, segments, latency: int = 6, ready_period: int = 0):
        prefix = f"core{core}"
        self.dut = dut
        self.clk = dut.clk_i
        self.latency = latency
        self.ready_period = ready_period
        self.dreq_valid_i = getattr(dut, f"{prefix}_dreq_valid_i")
        self.dreq_i = getattr(dut, f"{prefix}_dreq_i")
        self.dreq_ready_o = getattr(dut, f"{prefix}_dreq_ready_o")
        self.drsp_o = getattr(dut, f"{prefix}_drsp_o")
        self.freq_valid_i = getattr(dut, f"{prefix}_freq_valid_i")
        self.freq_i = getattr(dut, f"{prefix}_freq_i")
        self.freq_ready_o = getattr(dut, f"{prefix}_freq_ready_o")
        self.frsp_o = getattr(dut, f"{prefix}_frsp_o")
        self.retire_i = getattr(dut, f"{prefix}_retire_i")

        self.ram = bytearray(st.RAM_SIZE)
        self.device = bytearray(st.DEVICE_SIZE)
        for addr, data in segments:
            self.poke(addr, data)

        self.cycle = 0
        self.ready = 1
        self.responses: list[tuple[int, int, dict]] = []
        self.beats: deque = deque()
        self.fetch_due: list[tuple[int, int, int]] = []
        self.reservation = None
        self.device_reads: dict[int, int] = {}
        self.journal: list[tuple[int, int, bytes]] = []
        self.retired_stores: deque = deque()
        self.count = 0
        self.silent = False
        self.hold_data = False
        self.corrupt_load = None
        self.fetch_errors: set[int] = set()

    # -------------------------------------------------------------------------
    # Memory
    # -------------------------------------------------------------------------

    def _region(self, addr: int):
        if st.RAM_BASE <= addr < st.RAM_BASE + st.RAM_SIZE:
            return self.ram, addr - st.RAM_BASE
        if st.DEVICE_BASE <= addr < st.DEVICE_BASE + st.DEVICE_SIZE:
            return self.device, addr - st.DEVICE_BASE
        return None, 0

    def poke(self, addr: int, data: bytes) -> None:
        memory, offset = self._region(addr)
        memory[offset : offset + len(data)] = data

    def read(self, addr: int, size: int):
        memory, offset = self._region(addr)
        if memory is None:
            return 0, 1
        return int.from_bytes(memory[offset : offset + (1 << size)], "little"), 0

    def write(self, addr: int, size: int, data: int, count: int) -> None:
        memory, offset = self._region(addr)
        if memory is None:
            return
        width = 1 << size
        self.journal.append((count, addr, bytes(memory[offset : offset + width])))
        memory[offset : offset + width] = (data & ((1 << (8 * width)) - 1)).to_bytes(width, "little")

    def rollback(self, count: int) -> None:
        """Undo every store of an instruction at or after ``count``."""
        while self.journal and self.journal[-1][0] >= count:
            _, addr, old = self.journal.pop()
            self.poke(addr, old)
        self.retired_stores = deque(c for c in self.retired_stores if c < count)
        self.count = count
        self.reservation = None

    def drop_outstanding(self) -> None:
        self.responses.clear()
        self.beats.clear()
        self.fetch_due.clear()

    # -------------------------------------------------------------------------
    # Cycle loop
    # -------------------------------------------------------------------------

    async def run(self) -> None:
        self.dreq_ready_o.value = 0
        self.freq_ready_o.value = 0
        self.drsp_o.value = 0
        self.frsp_o.value = 0
        while True:
            await RisingEdge(self.clk)
            self.cycle += 1
            self._watch_retire()
            if self.ready and not self.hold_data and int(self.dreq_valid_i.value):
                self._data_request(kt.DREQ.unpack(int(self.dreq_i.value)))
            if self.ready and int(self.freq_valid_i.value):
                request = kt.FREQ.unpack(int(self.freq_i.value))
                self.fetch_due.append((self.cycle + self.latency, request["id"], request["addr"]))
            self._drive()

    def _watch_retire(self) -> None:
        for lane in kt.RETIRE_LANES.unpack(int(self.retire_i.value)):
            if lane["valid"] and lane["last"]:
                if lane["store"]:
                    self.retired_stores.append(self.count)
                self.count += 1

    def _data_request(self, request: dict) -> None:
        op = request["op"]
        addr = request["addr"]
        size = request["size"]
        data = request["data"]
        response = {"valid": 1, "id": request["id"], "data": 0, "err": 0}

        if op == kt.DOP_STORE:
            count = self.retired_stores.popleft() if self.retired_stores else self.count
            self.write(addr, size, data, count)
            if self.reservation == addr & ~7:
                self.reservation = None
            return
        if op in (kt.DOP_LOAD, kt.DOP_LR, kt.DOP_AMO):
            value, err = self.read(addr, size)
            if st.DEVICE_BASE <= addr < st.DEVICE_BASE + st.DEVICE_SIZE:
                self.device_reads[addr] = self.device_reads.get(addr, 0) + 1
            response["data"], response["err"] = (0, 1) if err else (value, 0)
            if op == kt.DOP_LOAD and not err and self.corrupt_load is not None:
                if self.corrupt_load == 0:
                    response["data"] ^= 1
                self.corrupt_load -= 1
            if op == kt.DOP_LR and not err:
                self.reservation = addr & ~7
            if op == kt.DOP_AMO and not err:
                self.write(addr, size, amo_result(request["amo"], value, data, size), self.count)
        elif op == kt.DOP_SC:
            if self.reservation == addr & ~7 and self._region(addr)[0] is not None:
                self.write(addr, size, data, self.count)
                response["data"] = 0
            else:
                response["data"] = 1
            self.reservation = None
        self.responses.append((self.cycle + self.latency, request["id"], response))

    def _drive(self) -> None:
        self.ready = 1 if not self.ready_period else int(self.cycle % self.ready_period != 0)
        self.dreq_ready_o.value = self.ready and not self.hold_data
        self.freq_ready_o.value = self.ready

        due = [r for r in self.responses if r[0] <= self.cycle]
        if due and not self.silent:
            first = min(due, key=lambda r: (r[0], r[1]))
            self.responses.remove(first)
            self.drsp_o.value = kt.DRSP.pack(first[2])
        else:
            self.drsp_o.value = 0

        for item in sorted(self.fetch_due):
            if item[0] <= self.cycle:
                self.fetch_due.remove(item)
                _, fid, line = item
                for beat in range(kt.FETCH_BEATS):
                    value, err = self.read(line + 8 * beat, 3)
                    if line in self.fetch_errors:
                        value, err = 0, 1
                    self.beats.append({"valid": 1, "id": fid, "data": value, "last": int(beat == 7), "err": err})
                break
        if self.beats and not self.silent:
            self.frsp_o.value = kt.FRSP.pack(self.beats.popleft())
        else:
            self.frsp_o.value = 0
