# =============================================================================
# bus_env.py
# Core-side drivers, checkers and reference model
# =============================================================================

import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge

from axi_model import AxiSlave, ExclusiveMonitor, Memory
from bus_types import (AMO_ADD, AMO_AND, AMO_MAX, AMO_MAXU, AMO_MIN, AMO_MINU,
                       AMO_OR, AMO_SWAP, AMO_XOR, CHK_AMO, CHK_DEV_LOAD,
                       CHK_LR, CHK_REQ, CHK_RSP, DOP_AMO, DOP_FENCE,
                       DOP_FENCE_I, DOP_LOAD, DOP_LR, DOP_SC, DOP_STORE, DREQ,
                       DRSP, ERR, ERR_BUS_WRITE, ERR_FETCH_DEVICE, FLD_FETCH_ADR, FREQ, FRSP, LD_REQ, LD_RSP,
                       MODE_SPLIT, WR_BEAT, WR_BURST, WR_DONE,
                       cfg_with_devices)

MASK64 = (1 << 64) - 1
AXI_OUTSTANDING = int(os.environ.get("AXI_OUTSTANDING", "16"))
NEEDS_RSP = (DOP_LOAD, DOP_AMO, DOP_LR, DOP_SC, DOP_FENCE, DOP_FENCE_I)


# -----------------------------------------------------------------------------
# Reference arithmetic
# -----------------------------------------------------------------------------

def to_signed(value, bits):
    return value - (1 << bits) if (value >> (bits - 1)) & 1 else value


def amo_result(func, old, operand, size):
    """New memory value of an AMO on `size` (2 or 3) from right-justified
    old value and operand, as the instruction set defines it."""
    bits = 64 if size == 3 else 32
    mask = (1 << bits) - 1
    a = old & mask
    b = operand & mask
    if func == AMO_SWAP:
        r = b
    elif func == AMO_ADD:
        r = a + b
    elif func == AMO_XOR:
        r = a ^ b
    elif func == AMO_AND:
        r = a & b
    elif func == AMO_OR:
        r = a | b
    elif func == AMO_MIN:
        r = a if to_signed(a, bits) < to_signed(b, bits) else b
    elif func == AMO_MAX:
        r = a if to_signed(a, bits) > to_signed(b, bits) else b
    elif func == AMO_MINU:
        r = min(a, b)
    elif func == AMO_MAXU:
        r = max(a, b)
    else:
        raise ValueError(func)
    return r & mask


def in_ranges(addr, ranges):
    return any(low <= addr <= high for low, high, *_ in ranges)


# -----------------------------------------------------------------------------
# Shared vector inputs
# -----------------------------------------------------------------------------

class VecInput:
    """An input port that packs one element per set."""

    def __init__(self, handle, width, count=2):
        self.handle = handle
        self.width = width
        self.values = [0] * count
        self.flush()

    def set(self, index, value):
        self.values[index] = value
        self.flush()

    def flush(self):
        word = 0
        for i, value in enumerate(self.values):
            word |= (value & ((1 << self.width) - 1)) << (i * self.width)
        self.handle.value = word


def element(handle, index, width):
    return (int(handle.value) >> (index * width)) & ((1 << width) - 1)


# -----------------------------------------------------------------------------
# Environment
# -----------------------------------------------------------------------------

class BusEnv:

    def __init__(self, dut, seed, monitor=True, slaves=True):
        self.dut = dut
        self.rng = random.Random(seed)
        self.mem = Memory()
        self.ref = Memory()
        self.monitor = ExclusiveMonitor() if monitor else None
        self.errors = []
        self.err_seen = []
        self.fetch_refused = []
        self.cycle = 0
        self.in_reset = True
        dut.rst_ni.value = 0
        dut.mode_i.value = MODE_SPLIT
        dut.cfg_i.value = 0
        self.fetch_valid = VecInput(dut.fetch_valid_i, 1)
        self.fetch_req = VecInput(dut.fetch_req_i, FREQ.width)
        self.dreq_valid = VecInput(dut.dreq_valid_i, 1)
        self.dreq = VecInput(dut.dreq_i, DREQ.width)
        for name in ("ld_valid_i", "ld_req_i", "wr_burst_valid_i", "wr_burst_i",
                     "wr_beat_valid_i", "wr_beat_i", "chk_valid_i", "chk_req_i",
                     "read_stop_i"):
            getattr(dut, name).value = 0
        self.slaves = {}
        if slaves:
            for index, prefix in enumerate(("m0f_axi", "m0d_axi", "m1f_axi", "m1d_axi")):
                self.slaves[prefix] = AxiSlave(dut, prefix, self.mem, seed * 7 + index,
                                               writes=prefix.endswith("d_axi"),
                                               monitor=self.monitor)
        self.dev_ranges = []
        self.err_ranges = []

    def check(self, cond, msg):
        if not cond:
            self.errors.append(f"cycle {self.cycle}: {msg}")
            self.dut._log.error(f"cycle {self.cycle}: {msg}")

    async def start(self):
        cocotb.start_soon(Clock(self.dut.clk_i, 10, unit="ns").start())
        for slave in self.slaves.values():
            slave.start(self.dut.clk_i)
        cocotb.start_soon(self.watch())
        cocotb.start_soon(self.watch_drain_hold())
        cocotb.start_soon(self.watch_rready())
        await self.reset()

    async def reset(self, cycles=5):
        self.in_reset = True
        self.dut.rst_ni.value = 0
        await ClockCycles(self.dut.clk_i, cycles)
        self.dut.rst_ni.value = 1
        self.in_reset = False

    async def watch(self):
        while True:
            await RisingEdge(self.dut.clk_i)
            self.cycle += 1
            if not int(self.dut.rst_ni.value):
                continue
            err = ERR.unpack(self.dut.err_o.value)
            if err["valid"] and err["cause"] == ERR_FETCH_DEVICE:
                self.check(err["field"] == 0, "refused fetch field")
                self.fetch_refused.append(err["addr"])
                continue
            if err["valid"]:
                self.check(err["cause"] == ERR_BUS_WRITE, f"error cause {err['cause']}")
                self.check(err["field"] == 0 and err["epoch"] == 0, "error field or epoch not zero")
                self.err_seen.append(err["addr"])

    async def watch_drain_hold(self):
        """Set 0's drain hold flags, each registered from the cycle before:
        AW or W refused by the slave, and AXI_OUTSTANDING writes between
        their AW and B handshakes at the start of that cycle."""
        dut = self.dut
        outstanding = 0
        expected = None
        self.hold_cycles = 0
        self.limit_cycles = 0
        while True:
            await RisingEdge(dut.clk_i)
            await ReadOnly()
            if not int(dut.rst_ni.value):
                outstanding = 0
                expected = None
                continue
            hold = int(dut.wr_soc_hold_o.value)
            limit = int(dut.wr_limit_o.value)
            if expected is not None:
                self.check((hold, limit) == expected,
                           f"drain hold flags {(hold, limit)}, expected {expected}")
            self.hold_cycles += hold
            self.limit_cycles += limit
            aw_valid = int(dut.m0d_axi_awvalid.value)
            aw_ready = int(dut.m0d_axi_awready.value)
            w_valid = int(dut.m0d_axi_wvalid.value)
            w_ready = int(dut.m0d_axi_wready.value)
            b_taken = int(dut.m0d_axi_bvalid.value) and int(dut.m0d_axi_bready.value)
            expected = (int((aw_valid and not aw_ready) or (w_valid and not w_ready)),
                        int(outstanding == AXI_OUTSTANDING))
            outstanding += int(aw_valid and aw_ready) - int(b_taken)
            self.check(0 <= outstanding <= AXI_OUTSTANDING, f"{outstanding} writes outstanding")

    async def watch_rready(self):
        """RREADY of every master is high from the second cycle after reset
        (Interface, section 6.1), so a slave may rely on it and never hold a beat."""
        dut = self.dut
        since = 0
        self.rready_low = []
        while True:
            await RisingEdge(dut.clk_i)
            await ReadOnly()
            since = since + 1 if int(dut.rst_ni.value) else 0
            if since < 2:
                continue
            for prefix in ("m0f_axi", "m0d_axi", "m1f_axi", "m1d_axi"):
                if not int(getattr(dut, f"{prefix}_rready").value):
                    self.rready_low.append((self.cycle, prefix))
                    self.check(False, f"{prefix}_rready low {since} cycles after reset")

    def set_devices(self, ranges):
        self.dev_ranges = ranges
        self.dut.cfg_i.value = cfg_with_devices(ranges)

    def set_errors(self, ranges):
        """ranges: (low, high, resp) for every slave."""
        self.err_ranges = ranges
        for slave in self.slaves.values():
            slave.err_ranges = ranges

    def set_backpressure(self, ready_prob, gap_prob):
        for slave in self.slaves.values():
            slave.set_backpressure(ready_prob, gap_prob)

    def set_latency(self, read, write):
        for slave in self.slaves.values():
            slave.read_latency = read
            slave.write_latency = write

    def is_err(self, addr):
        return in_ranges(addr, self.err_ranges)

    def is_dev(self, addr):
        return in_ranges(addr, self.dev_ranges)

    async def wait_until(self, cond, limit, what):
        for _ in range(limit):
            if cond():
                return True
            await RisingEdge(self.dut.clk_i)
        self.check(False, f"timeout waiting for {what}")
        return False


# -----------------------------------------------------------------------------
# Fetch port of one set
# -----------------------------------------------------------------------------

class FetchDriver:

    def __init__(self, env, index, gap_prob=0.0):
        self.env = env
        self.dut = env.dut
        self.index = index
        self.gap_prob = gap_prob
        self.queue = []
        self.pending = {i: [] for i in range(4)}
        self.next_id = 0
        self.lines_done = 0
        self.ready_low_seen = False
        self.accepted_in_reset = False
        self.current = None
        self.slave = env.slaves.get(f"m{index}f_axi")

    def start(self):
        cocotb.start_soon(self.run())

    def outstanding(self):
        return sum(len(v) for v in self.pending.values())

    def busy(self):
        return bool(self.queue) or self.current is not None or self.outstanding() > 0

    def reset(self):
        self.pending = {i: [] for i in range(4)}
        self.current = None
        self.env.fetch_valid.set(self.index, 0)

    async def run(self):
        env = self.env
        while True:
            await RisingEdge(self.dut.clk_i)
            if not int(self.dut.rst_ni.value):
                if self.current is not None and element(self.dut.fetch_ready_o, self.index, 1):
                    self.accepted_in_reset = True
                self.reset()
                continue
            ready = element(self.dut.fetch_ready_o, self.index, 1)
            if self.current is not None and ready:
                req = self.current
                self.pending[req["id"]].append({"addr": req["addr"], "beat": 0})
                self.current = None
            if self.current is not None and not ready:
                self.ready_low_seen = True
            rsp = FRSP.unpack(element(self.dut.fetch_rsp_o, self.index, FRSP.width))
            if rsp["valid"]:
                self.check_beat(rsp)
            if self.current is None and self.queue and env.rng.random() >= self.gap_prob:
                addr = self.queue.pop(0)
                self.current = {"id": self.next_id, "addr": addr}
                self.next_id = (self.next_id + 1) % 4
            if self.current is not None:
                env.fetch_req.set(self.index, FREQ.pack(**self.current))
                env.fetch_valid.set(self.index, 1)
            else:
                env.fetch_valid.set(self.index, 0)

    def check_beat(self, rsp):
        env = self.env
        queue = self.pending[rsp["id"]]
        env.check(len(queue) > 0, f"fetch {self.index}: beat for id {rsp['id']} not asked")
        if not queue:
            return
        line = queue[0]
        addr = line["addr"] + 8 * line["beat"]
        err = env.is_err(addr)
        env.check(rsp["data"] == (0 if err else env.mem.read(addr, 8)),
                  f"fetch {self.index}: data at {addr:#x} {rsp['data']:#x}")
        env.check(rsp["err"] == int(err),
                  f"fetch {self.index}: err flag at {addr:#x}")
        env.check(rsp["last"] == int(line["beat"] == 7), f"fetch {self.index}: last flag")
        line["beat"] += 1
        if line["beat"] == 8:
            queue.pop(0)
            self.lines_done += 1

    def check_axi(self):
        for rec in self.slave.ar_log:
            ok = (rec["len"] == 7 and rec["size"] == 3 and rec["burst"] == 1
                  and rec["lock"] == 0 and rec["cache"] == 3 and rec["prot"] == 4
                  and rec["id"] < 4)
            self.env.check(ok, f"fetch {self.index}: AR fields {rec}")


# -----------------------------------------------------------------------------
# Split-mode data port of one set
# -----------------------------------------------------------------------------

class SplitDriver:

    def __init__(self, env, index, gap_prob=0.0):
        self.env = env
        self.dut = env.dut
        self.index = index
        self.gap_prob = gap_prob
        self.queue = []
        self.current = None
        self.expected = {}
        self.stores_accepted = 0
        self.responses = 0
        self.resv = None
        self.expected_errs = []
        self.accepted_in_reset = False
        self.slave = env.slaves.get(f"m{index}d_axi")
        self.seq = 0
        self.sc_success = 0
        self.sc_fail = 0
        self.rsp_log = []

    def start(self):
        cocotb.start_soon(self.run())

    def busy(self):
        return bool(self.queue) or self.current is not None or bool(self.expected)

    def reset(self):
        self.current = None
        self.expected = {}
        self.resv = None
        self.stores_accepted = 0
        self.env.dreq_valid.set(self.index, 0)

    def free_id(self):
        free = [i for i in range(8) if i not in self.expected]
        return self.env.rng.choice(free) if free else None

    async def run(self):
        env = self.env
        while True:
            await RisingEdge(self.dut.clk_i)
            if not int(self.dut.rst_ni.value):
                if self.current is not None and element(self.dut.dreq_ready_o, self.index, 1):
                    self.accepted_in_reset = True
                self.reset()
                continue
            ready = element(self.dut.dreq_ready_o, self.index, 1)
            rsp = DRSP.unpack(element(self.dut.drsp_o, self.index, DRSP.width))
            if rsp["valid"]:
                self.check_rsp(rsp)
            if self.current is not None and ready:
                self.accept(self.current)
                self.current = None
            if self.current is None and self.queue and env.rng.random() >= self.gap_prob:
                req = self.queue[0]
                if req["op"] in NEEDS_RSP:
                    req["id"] = self.free_id()
                else:
                    req.setdefault("id", 0)
                if req["id"] is not None:
                    self.current = self.queue.pop(0)
            if self.current is not None:
                req = self.current
                env.dreq.set(self.index, DREQ.pack(
                    op=req["op"], id=req["id"], addr=req["addr"], size=req.get("size", 3),
                    data=req.get("data", 0), amo=req.get("amo", 0), pred=req.get("pred", 0),
                    pc=env.rng.getrandbits(64)))
                env.dreq_valid.set(self.index, 1)
            else:
                env.dreq_valid.set(self.index, 0)

    def accept(self, req):
        """Apply the request to the reference model in program order."""
        env = self.env
        op = req["op"]
        addr = req["addr"]
        size = req.get("size", 3)
        nbytes = 1 << size
        err = env.is_err(addr)
        self.seq += 1
        exp = {"op": op, "addr": addr, "older_stores": self.stores_accepted, "seq": self.seq,
               "device": env.is_dev(addr), "err": int(err), "data": 0,
               "pred_w": bool(req.get("pred", 0) & 1)}
        if op == DOP_LOAD:
            exp["data"] = env.ref.read(addr, nbytes)
        elif op == DOP_STORE:
            self.stores_accepted += 1
            if err:
                self.expected_errs.append(addr)
            else:
                env.ref.write(addr, nbytes, req["data"])
            if self.resv is not None and (self.resv[0] >> 3) == (addr >> 3):
                self.resv = None
            return
        elif op == DOP_AMO:
            old = env.ref.read(addr, nbytes)
            exp["data"] = old
            if "override" in req:
                exp.update(req["override"])
            elif not err:
                if self.slave.monitor is not None:
                    self.resv = None
                env.ref.write(addr, nbytes, amo_result(req["amo"], old, req["data"], size))
        elif op == DOP_LR:
            exp["data"] = env.ref.read(addr, nbytes)
            if not err:
                self.resv = (addr, size)
        elif op == DOP_SC:
            hit = self.resv == (addr, size)
            self.resv = None
            success = hit and not err and req.get("expect_success", True)
            exp["data"] = 0 if success else 1
            exp["err"] = int(hit and err)
            exp["ignore_data"] = bool(hit and err)
            if success:
                env.ref.write(addr, nbytes, req["data"])
                self.sc_success += 1
            else:
                self.sc_fail += 1
        self.expected[req["id"]] = exp

    def check_rsp(self, rsp):
        env = self.env
        tag = f"split {self.index} id {rsp['id']}"
        exp = self.expected.pop(rsp["id"], None)
        env.check(exp is not None, f"{tag}: response not asked")
        if exp is None:
            return
        self.responses += 1
        env.check(rsp["err"] == exp["err"], f"{tag}: err {rsp['err']} for {exp}")
        if rsp["err"]:
            env.check(rsp["data"] == 0, f"{tag}: data {rsp['data']:#x} with err")
        elif not exp.get("ignore_data"):
            env.check(rsp["data"] == exp["data"],
                      f"{tag}: data {rsp['data']:#x} expected {exp['data']:#x} for {exp}")
        op = exp["op"]
        slave = self.slave
        self.rsp_log.append({"op": op, "seq": exp["seq"], "b_done": slave.plain_b_count,
                             "older_reads": self.expected_older_reads(exp)})
        if op == DOP_FENCE_I or (op == DOP_FENCE and exp["pred_w"]):
            env.check(slave.plain_b_count >= exp["older_stores"], f"{tag}: fence before older B")
            env.check(not self.expected_older_reads(exp), f"{tag}: fence before older reads")
        elif op == DOP_LOAD:
            rec = slave.ar_by_id.get(rsp["id"])
            env.check(rec is not None and rec["cache"] == (0 if exp["device"] else 3),
                      f"{tag}: ARCACHE")
            if exp["device"] and rec is not None:
                env.check(rec["b_done"] >= exp["older_stores"],
                          f"{tag}: device load read before older B")
        elif op in (DOP_AMO, DOP_LR):
            rec = slave.ar_by_id.get(8)
            env.check(rec is not None and rec["b_done"] >= exp["older_stores"],
                      f"{tag}: atomic read before older B")

    def expected_older_reads(self, exp):
        return any(other["seq"] < exp["seq"] for other in self.expected.values())


# -----------------------------------------------------------------------------
# Lockstep sources on set 0
# -----------------------------------------------------------------------------

class LockDriver:

    def __init__(self, env, gap_prob=0.0):
        self.env = env
        self.dut = env.dut
        self.gap_prob = gap_prob
        self.loads = []
        self.ld_current = None
        self.ld_expected = {}
        self.bursts = []
        self.burst_current = None
        self.beats = []
        self.beat_current = None
        self.done_expected = []
        self.done_count = 0
        self.chks = []
        self.chk_current = None
        self.chk_expected = None
        self.chk_done = 0
        self.resv = None
        self.slave = env.slaves.get("m0d_axi")

    def start(self):
        cocotb.start_soon(self.run())

    def busy(self):
        return bool(self.loads or self.ld_current or self.ld_expected or self.bursts
                    or self.burst_current or self.beats or self.beat_current
                    or self.done_expected or self.chks or self.chk_current
                    or self.chk_expected)

    async def run(self):
        env = self.env
        dut = self.dut
        while True:
            await RisingEdge(dut.clk_i)
            if not int(dut.rst_ni.value):
                self.reset()
                continue
            self.sample_outputs()
            # Loads
            if self.ld_current is not None and int(dut.ld_ready_o.value):
                ld = self.ld_current
                self.ld_expected[ld["id"]] = ld
                self.ld_current = None
            if self.ld_current is None and self.loads and env.rng.random() >= self.gap_prob:
                free = [i for i in range(8) if i not in self.ld_expected]
                if free:
                    ld = self.loads.pop(0)
                    ld["id"] = env.rng.choice(free)
                    nbytes = 1 << ld["size"]
                    ld["data"] = env.ref.read(ld["addr"], nbytes)
                    ld["err"] = int(env.is_err(ld["addr"]))
                    self.ld_current = ld
            dut.ld_valid_i.value = int(self.ld_current is not None)
            if self.ld_current is not None:
                dut.ld_req_i.value = LD_REQ.pack(**{k: self.ld_current[k] for k in ("id", "addr", "size")})
            # Bursts
            if self.burst_current is not None and int(dut.wr_burst_ready_o.value):
                burst = self.burst_current
                self.done_expected.append(burst)
                self.burst_current = None
            if self.burst_current is None and self.bursts and env.rng.random() >= self.gap_prob:
                burst = self.bursts.pop(0)
                self.burst_current = burst
                self.beats.extend(burst["beats"])
                if not env.is_err(burst["addr"]):
                    for i, (data, strb, _) in enumerate(burst["beats"]):
                        env.ref.write_lanes((burst["addr"] & ~7) + 8 * i, data, strb)
                if self.resv is not None and (self.resv[0] >> 6) == (burst["addr"] >> 6):
                    first = (burst["addr"] >> 3) & 7
                    word = (self.resv[0] >> 3) & 7
                    if first <= word <= first + burst["beats_m1"]:
                        self.resv = None
            dut.wr_burst_valid_i.value = int(self.burst_current is not None)
            if self.burst_current is not None:
                b = self.burst_current
                dut.wr_burst_i.value = WR_BURST.pack(addr=b["addr"], beats_m1=b["beats_m1"],
                                                     size=b["size"], device=b["device"],
                                                     epoch=b["epoch"])
            # Beats
            if self.beat_current is not None and int(dut.wr_beat_ready_o.value):
                self.beat_current = None
            if self.beat_current is None and self.beats and env.rng.random() >= self.gap_prob:
                self.beat_current = self.beats.pop(0)
            dut.wr_beat_valid_i.value = int(self.beat_current is not None)
            if self.beat_current is not None:
                data, strb, last = self.beat_current
                dut.wr_beat_i.value = WR_BEAT.pack(data=data, strb=strb, last=last)
            # Checked accesses, one at a time
            if self.chk_current is not None and int(dut.chk_ready_o.value):
                self.chk_expected = self.apply_chk(self.chk_current)
                self.chk_current = None
            if (self.chk_current is None and self.chk_expected is None and self.chks
                    and env.rng.random() >= self.gap_prob):
                self.chk_current = self.chks.pop(0)
            dut.chk_valid_i.value = int(self.chk_current is not None)
            if self.chk_current is not None:
                c = self.chk_current
                dut.chk_req_i.value = CHK_REQ.pack(op=c["op"], addr=c["addr"], size=c["size"],
                                                   data=c.get("data", 0), amo=c.get("amo", 0))

    def reset(self):
        dut = self.dut
        for name in ("ld_ready_o", "wr_burst_ready_o", "wr_beat_ready_o", "chk_ready_o"):
            if int(getattr(dut, name).value):
                self.env.check(False, f"{name} high in reset")
        self.ld_current = None
        self.ld_expected = {}
        self.burst_current = None
        self.beats = []
        self.beat_current = None
        self.done_expected = []
        self.chk_current = None
        self.chk_expected = None
        self.resv = None
        for name in ("ld_valid_i", "wr_burst_valid_i", "wr_beat_valid_i", "chk_valid_i"):
            getattr(dut, name).value = 0

    def apply_chk(self, c):
        env = self.env
        nbytes = 1 << c["size"]
        err = env.is_err(c["addr"])
        exp = {"req": c, "err": int(err), "data": 0, "wrote": 0, "ignore_data": False}
        if c["op"] == CHK_DEV_LOAD:
            exp["data"] = env.ref.read(c["addr"], nbytes)
        elif c["op"] == CHK_AMO:
            old = env.ref.read(c["addr"], nbytes)
            exp["data"] = old
            if not err:
                env.ref.write(c["addr"], nbytes, amo_result(c["amo"], old, c["data"], c["size"]))
                exp["wrote"] = 1
        elif c["op"] == CHK_LR:
            exp["data"] = env.ref.read(c["addr"], nbytes)
            if not err:
                self.resv = (c["addr"], c["size"])
        else:
            hit = self.resv == (c["addr"], c["size"])
            self.resv = None
            success = hit and not err and c.get("expect_success", True)
            exp["data"] = 0 if success else 1
            exp["wrote"] = int(success)
            exp["err"] = int(hit and err)
            exp["ignore_data"] = bool(hit and err)
            if success:
                env.ref.write(c["addr"], nbytes, c["data"])
        return exp

    def sample_outputs(self):
        env = self.env
        dut = self.dut
        rsp = LD_RSP.unpack(dut.ld_rsp_o.value)
        if rsp["valid"]:
            ld = self.ld_expected.pop(rsp["id"], None)
            env.check(ld is not None, f"lockstep load id {rsp['id']} not asked")
            if ld is not None:
                env.check(rsp["err"] == ld["err"], f"lockstep load err at {ld['addr']:#x}")
                if rsp["err"]:
                    env.check(rsp["data"] == 0, f"lockstep load data {rsp['data']:#x} with err")
                elif not ld["err"]:
                    env.check(rsp["data"] == ld["data"],
                              f"lockstep load data {rsp['data']:#x} expected {ld['data']:#x}")
        done = WR_DONE.unpack(dut.wr_done_o.value)
        if done["valid"]:
            env.check(len(self.done_expected) > 0, "wr_done without a burst")
            if self.done_expected:
                burst = self.done_expected.pop(0)
                self.done_count += 1
                env.check(done["addr"] == burst["addr"] and done["epoch"] == burst["epoch"],
                          f"wr_done order: got {done['addr']:#x} expected {burst['addr']:#x}")
                env.check(done["err"] == int(env.is_err(burst["addr"])),
                          f"wr_done err at {burst['addr']:#x}")
        chk = CHK_RSP.unpack(dut.chk_rsp_o.value)
        if chk["valid"]:
            exp = self.chk_expected
            env.check(exp is not None, "chk response not asked")
            if exp is not None:
                self.chk_done += 1
                tag = f"chk {exp['req']}"
                env.check(chk["err"] == exp["err"], f"{tag}: err {chk['err']}")
                if chk["err"]:
                    env.check(chk["data"] == 0, f"{tag}: data {chk['data']:#x} with err")
                elif not exp["err"] and not exp["ignore_data"]:
                    env.check(chk["data"] == exp["data"],
                              f"{tag}: data {chk['data']:#x} expected {exp['data']:#x}")
                env.check(chk["wrote"] == exp["wrote"], f"{tag}: wrote {chk['wrote']}")
                if exp["req"]["op"] == CHK_DEV_LOAD:
                    rec = self.slave.ar_by_id.get(8)
                    env.check(rec is not None and rec["cache"] == 0 and rec["lock"] == 0,
                              f"{tag}: device load AR fields")
            self.chk_expected = None


def make_burst(rng, addr_block, epoch, err=False):
    """A store-buffer drain burst inside one 64-byte block."""
    if rng.random() < 0.5:
        first = rng.randrange(8)
        beats = rng.randint(1, 8 - first)
        addr = addr_block + 8 * first
        size = 3
        data = []
        for i in range(beats):
            strb = rng.getrandbits(8) | 1
            data.append((rng.getrandbits(64), strb, int(i == beats - 1)))
    else:
        size = rng.randrange(4)
        nbytes = 1 << size
        offset = rng.randrange(0, 64, nbytes)
        addr = addr_block + offset
        lane = offset & 7
        value = rng.getrandbits(8 * nbytes)
        strb = ((1 << nbytes) - 1) << lane
        data = [((value << (8 * lane)) & MASK64, strb, 1)]
        beats = 1
    return {"addr": addr, "beats_m1": beats - 1, "size": size, "device": 0,
            "epoch": epoch & 15, "beats": data}


def random_access(rng, base, span, sizes=(0, 1, 2, 3)):
    size = rng.choice(sizes)
    nbytes = 1 << size
    addr = base + rng.randrange(0, span, nbytes)
    return addr, size

