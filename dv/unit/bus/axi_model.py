# =============================================================================
# axi_model.py
# Memory model and AXI4 slave with exclusive monitor
# =============================================================================

import random

from cocotb.triggers import RisingEdge

from bus_types import RESP_EXOKAY, RESP_OKAY


def default_byte(addr):
    """Contents of a location never written: a fixed hash of its address."""
    return ((addr * 0x9E3779B1) >> 13) & 0xFF


class Memory:
    """Byte-addressed sparse memory."""

    def __init__(self, default=default_byte):
        self.data = {}
        self.default = default

    def read(self, addr, nbytes):
        value = 0
        for i in range(nbytes):
            value |= self.data.get(addr + i, self.default(addr + i)) << (8 * i)
        return value

    def write(self, addr, nbytes, value):
        for i in range(nbytes):
            self.data[addr + i] = (value >> (8 * i)) & 0xFF

    def write_lanes(self, base, data, strb):
        for lane in range(8):
            if (strb >> lane) & 1:
                self.data[base + lane] = (data >> (8 * lane)) & 0xFF


class AxiSlave:
    """AXI4 slave on one master port of the bus, with its own backpressure,
    latency, error ranges and an optional exclusive monitor."""

    def __init__(self, dut, prefix, mem, seed, writes=True, monitor=None):
        self.dut = dut
        self.prefix = prefix
        self.mem = mem
        self.writes = writes
        self.rng = random.Random(seed)
        self.monitor = monitor
        # Knobs
        self.ar_ready_prob = 1.0
        self.aw_ready_prob = 1.0
        self.w_ready_prob = 1.0
        self.r_gap_prob = 0.0
        self.b_gap_prob = 0.0
        self.read_latency = (2, 6)
        self.write_latency = (2, 6)
        self.err_ranges = []
        self.reorder = True
        # State
        self.cycle = 0
        self.reset_state()

    def sig(self, name):
        return getattr(self.dut, f"{self.prefix}_{name}")

    def reset_state(self):
        self.reads = []
        self.aw_queue = []
        self.w_beats = []
        self.b_queue = []
        self.r_current = None
        self.b_current = None
        self.reads_out = 0
        self.writes_out = 0
        self.max_reads_out = 0
        self.max_writes_out = 0
        self.ar_log = []
        self.aw_log = []
        self.plain_b_count = 0
        self.ar_by_id = {}
        self.excl_fail_next = 0

    def set_backpressure(self, ready_prob, gap_prob):
        self.ar_ready_prob = ready_prob
        self.aw_ready_prob = ready_prob
        self.w_ready_prob = ready_prob
        self.r_gap_prob = gap_prob
        self.b_gap_prob = gap_prob

    def error_for(self, addr, kind="r"):
        for entry in self.err_ranges:
            low, high, resp = entry[:3]
            applies = entry[3] if len(entry) > 3 else "rw"
            if low <= addr <= high and kind in applies:
                return resp
        return RESP_OKAY

    def start(self, clk):
        import cocotb
        self.clk = clk
        self.idle_outputs()
        return cocotb.start_soon(self.run())

    def idle_outputs(self):
        self.sig("arready").value = 0
        self.sig("rvalid").value = 0
        self.sig("rid").value = 0
        self.sig("rdata").value = 0
        self.sig("rresp").value = 0
        self.sig("rlast").value = 0
        if self.writes:
            self.sig("awready").value = 0
            self.sig("wready").value = 0
            self.sig("bvalid").value = 0
            self.sig("bid").value = 0
            self.sig("bresp").value = 0

    # -------------------------------------------------------------------------
    # Main loop: sample the handshakes of the edge, then drive the next cycle
    # -------------------------------------------------------------------------

    async def run(self):
        while True:
            await RisingEdge(self.clk)
            self.cycle += 1
            if not int(self.dut.rst_ni.value):
                self.reset_state()
                self.idle_outputs()
                continue
            self.sample_ar()
            self.sample_r()
            if self.writes:
                self.sample_aw()
                self.sample_w()
                self.sample_b()
            self.drive_r()
            self.sig("arready").value = int(self.rng.random() < self.ar_ready_prob)
            if self.writes:
                self.drive_b()
                self.sig("awready").value = int(self.rng.random() < self.aw_ready_prob)
                self.sig("wready").value = int(self.rng.random() < self.w_ready_prob)

    # -------------------------------------------------------------------------
    # Reads
    # -------------------------------------------------------------------------

    def sample_ar(self):
        if not (int(self.sig("arvalid").value) and int(self.sig("arready").value)):
            return
        rec = {
            "id": int(self.sig("arid").value),
            "addr": int(self.sig("araddr").value),
            "len": int(self.sig("arlen").value),
            "size": int(self.sig("arsize").value),
            "burst": int(self.sig("arburst").value),
            "lock": int(self.sig("arlock").value),
            "cache": int(self.sig("arcache").value),
            "prot": int(self.sig("arprot").value),
            "cycle": self.cycle,
            "b_done": self.plain_b_count,
            "writes_out": self.writes_out,
        }
        nbytes = 1 << rec["size"]
        beats = []
        for beat in range(rec["len"] + 1):
            addr = rec["addr"] + beat * nbytes
            base = addr & ~7
            resp = self.error_for(addr)
            data = self.mem.read(base, 8)
            beats.append((data, resp))
        if rec["lock"] and beats[0][1] == RESP_OKAY and self.monitor is not None:
            self.monitor.reserve(self.prefix, rec["id"], rec["addr"], nbytes)
            beats[0] = (beats[0][0], RESP_EXOKAY)
        rec["beats"] = beats
        rec["ready_at"] = self.cycle + self.rng.randint(*self.read_latency)
        self.ar_log.append(rec)
        self.ar_by_id[rec["id"]] = rec
        self.reads.append(rec)
        self.reads_out += 1
        self.max_reads_out = max(self.max_reads_out, self.reads_out)

    def sample_r(self):
        cur = self.r_current
        if cur is None:
            return
        if int(self.sig("rvalid").value) and int(self.sig("rready").value):
            rec, beat = cur
            if beat == rec["len"]:
                self.r_current = None
                self.reads_out -= 1
            else:
                self.r_current = (rec, beat + 1)

    def drive_r(self):
        if self.r_current is None:
            candidates = []
            seen = set()
            for rec in self.reads:
                if rec["id"] in seen:
                    continue
                seen.add(rec["id"])
                if rec["ready_at"] <= self.cycle:
                    candidates.append(rec)
            if candidates and self.rng.random() >= self.r_gap_prob:
                rec = self.rng.choice(candidates) if self.reorder else candidates[0]
                self.reads.remove(rec)
                self.r_current = (rec, 0)
        if self.r_current is None:
            self.sig("rvalid").value = 0
            return
        rec, beat = self.r_current
        data, resp = rec["beats"][beat]
        self.sig("rvalid").value = 1
        self.sig("rid").value = rec["id"]
        self.sig("rdata").value = data
        self.sig("rresp").value = resp
        self.sig("rlast").value = int(beat == rec["len"])

    # -------------------------------------------------------------------------
    # Writes
    # -------------------------------------------------------------------------

    def sample_aw(self):
        if not (int(self.sig("awvalid").value) and int(self.sig("awready").value)):
            return
        rec = {
            "id": int(self.sig("awid").value),
            "addr": int(self.sig("awaddr").value),
            "len": int(self.sig("awlen").value),
            "size": int(self.sig("awsize").value),
            "burst": int(self.sig("awburst").value),
            "lock": int(self.sig("awlock").value),
            "cache": int(self.sig("awcache").value),
            "prot": int(self.sig("awprot").value),
            "cycle": self.cycle,
        }
        self.aw_log.append(rec)
        self.aw_queue.append(rec)
        self.writes_out += 1
        self.max_writes_out = max(self.max_writes_out, self.writes_out)
        self.complete_writes()

    def sample_w(self):
        if not (int(self.sig("wvalid").value) and int(self.sig("wready").value)):
            return
        self.w_beats.append((int(self.sig("wdata").value), int(self.sig("wstrb").value),
                             int(self.sig("wlast").value)))
        self.complete_writes()

    def complete_writes(self):
        while self.aw_queue and len(self.w_beats) >= self.aw_queue[0]["len"] + 1:
            rec = self.aw_queue.pop(0)
            beats = self.w_beats[:rec["len"] + 1]
            del self.w_beats[:rec["len"] + 1]
            assert beats[-1][2] == 1, f"{self.prefix}: WLAST missing on the last beat"
            for beat in beats[:-1]:
                assert beat[2] == 0, f"{self.prefix}: WLAST before the last beat"
            nbytes = 1 << rec["size"]
            resp = RESP_OKAY
            for beat in range(rec["len"] + 1):
                err = self.error_for(rec["addr"] + beat * nbytes, "w")
                if err != RESP_OKAY:
                    resp = err
            do_write = resp == RESP_OKAY
            if resp == RESP_OKAY and rec["lock"] and self.monitor is not None:
                ok = self.monitor.check(self.prefix, rec["id"], rec["addr"], nbytes)
                if self.excl_fail_next:
                    self.excl_fail_next -= 1
                    ok = False
                do_write = ok
                resp = RESP_EXOKAY if ok else RESP_OKAY
            if do_write:
                for beat, (data, strb, _) in enumerate(beats):
                    base = (rec["addr"] + beat * nbytes) & ~7
                    self.mem.write_lanes(base, data, strb)
                    if self.monitor is not None:
                        self.monitor.written(base, 8)
            rec["resp"] = resp
            rec["beats"] = beats
            rec["ready_at"] = self.cycle + self.rng.randint(*self.write_latency)
            self.b_queue.append(rec)

    def sample_b(self):
        if self.b_current is None:
            return
        if int(self.sig("bvalid").value) and int(self.sig("bready").value):
            rec = self.b_current
            self.b_current = None
            self.writes_out -= 1
            if rec["id"] == 0:
                self.plain_b_count += 1

    def drive_b(self):
        if self.b_current is None:
            candidates = []
            seen = set()
            for rec in self.b_queue:
                if rec["id"] in seen:
                    continue
                seen.add(rec["id"])
                if rec["ready_at"] <= self.cycle:
                    candidates.append(rec)
            if candidates and self.rng.random() >= self.b_gap_prob:
                rec = self.rng.choice(candidates) if self.reorder else candidates[0]
                self.b_queue.remove(rec)
                self.b_current = rec
        if self.b_current is None:
            self.sig("bvalid").value = 0
            return
        self.sig("bvalid").value = 1
        self.sig("bid").value = self.b_current["id"]
        self.sig("bresp").value = self.b_current["resp"]


class ExclusiveMonitor:
    """Reservations per master and id, cleared by any write that overlaps."""

    def __init__(self):
        self.resv = {}

    def reserve(self, port, axi_id, addr, nbytes):
        self.resv[(port, axi_id)] = (addr, nbytes)

    def check(self, port, axi_id, addr, nbytes):
        held = self.resv.pop((port, axi_id), None)
        return held == (addr, nbytes)

    def written(self, addr, nbytes):
        for key, (raddr, rbytes) in list(self.resv.items()):
            if raddr < addr + nbytes and addr < raddr + rbytes:
                del self.resv[key]
