# =============================================================================
# cocotb_latency.py
# Port-to-AR latency of the leading core's requests
# =============================================================================

from collections import defaultdict, deque

import cocotb
import pyuvm
from cocotb.triggers import ReadOnly, RisingEdge

from dv.tb import kun_types as kt
from dv.tb.lockstep import VERIFY_SLACK
from dv.tb.ref_model import MODE_DETECT, STATUS_MODE

import cocotb_lockstep
import cocotb_programs
from cocotb_lockstep import env_int

# Cycles from the port handshake to the AR handshake (interface, Request
# Latency), by mode and request kind. A lockstep drain point takes its
# figure only from an idle io unit with the open epoch empty and every
# older epoch verified.
EXPECTED = {
    "split":    {"load": 3, "device load": 3, "lr": 5, "amo": 5, "fetch": 1},
    "lockstep": {"load": 3, "device load": 15, "lr": 17, "amo": 17, "fetch": 2},
}

# Upper bounds of the lockstep paths that read beside the lookup and the
# range check. The table's figures must meet them as well.
BOUNDS = {
    "lockstep": {"load": 4, "fetch": 2},
}

DRAIN_KINDS = ("device load", "lr", "amo")
OTHER_DRAIN_OPS = (kt.DOP_SC, kt.DOP_FENCE, kt.DOP_FENCE_I)

# Programs that present every drain-point kind in both the empty and the
# held case
BOTH_CASE_PROGRAMS = {"drain_epochs"}

ADDR_MASK = (1 << 40) - 1
# A request still unmatched after this many cycles made no read (a refused
# fetch or an abandoned request) and is dropped from the watch.
MATCH_WINDOW = 600


class LatencyWatch:
    """Pairs each leading-core load, LR, AMO and fetch with the first AR of
    the same address on set 0 and keeps the cycle counts by kind.

    Each lockstep drain point is also sorted into a case by what the ports
    show at its handshake, counted from the last boundary the watch can see
    (after a drain point's last record, after a device store's record).

    * empty: no instruction retired since that boundary, every earlier
      request answered, every store acknowledged, nothing outstanding on
      the data master, and the epoch before the boundary verified.
    * held: instructions retired since that boundary, too few for any
      policy trigger to have placed a boundary the watch cannot see.
    * other: anything else.
    """

    def __init__(self, device, policy=None):
        self.device = device
        # Register values of the lockstep policy. Without them no case is kept.
        self.policy = policy
        self.counts = defaultdict(list)
        self.cases = defaultdict(lambda: defaultdict(list))

        # Leading core
        self.retired = 0
        self.boundary = 0
        self.boundary_is_store = False
        self.drain_pc = None
        self.store_queue = deque()
        self.open_stores = deque()
        self.interrupt = -1
        self.waiting = set()

        # Trailing core, retirement count and the cycle it was reached
        self.trailing = 0
        self.reached = {}

        # Data master of set 0
        self.stores = 0
        self.acknowledged = 0
        self.bursts = deque()
        self.reads = 0
        self.writes = 0

    def kind(self, op, addr):
        if op == kt.DOP_LOAD:
            return "device load" if self.device(addr) else "load"
        if op == kt.DOP_LR:
            return "lr"
        if op == kt.DOP_AMO:
            return "amo"
        return None

    # Ports

    def retire_lead(self, lanes, cycle):
        for record in kt.RETIRE_LANES.unpack(lanes):
            if not (record["valid"] and record["last"]):
                continue
            if record["trap"] and record["cause"]["intr"]:
                self.interrupt = self.retired
            if record["store"]:
                self.store_queue.append(self.retired)
                self.open_stores.append((self.retired, cycle))
            self.retired += 1
            if self.drain_pc is not None and record["pc"] == self.drain_pc:
                self.set_boundary(self.retired, False)
                self.drain_pc = None

    def retire_trail(self, lanes, cycle):
        for record in kt.RETIRE_LANES.unpack(lanes):
            if record["valid"] and record["last"]:
                self.trailing += 1
                self.reached[self.trailing] = cycle
        if len(self.reached) > 4096:
            self.reached = {count: when for count, when in self.reached.items()
                            if count > self.trailing - 1024}

    def set_boundary(self, position, is_store):
        self.boundary = position
        self.boundary_is_store = is_store
        while self.open_stores and self.open_stores[0][0] < position:
            self.open_stores.popleft()

    def bus(self, dut):
        if int(dut.m0d_axi_awvalid_o.value) and int(dut.m0d_axi_awready_i.value):
            self.writes += 1
            if int(dut.m0d_axi_awid_o.value) == 0:
                self.bursts.append(int(dut.m0d_axi_awlen_o.value) + 1)
        if int(dut.m0d_axi_bvalid_i.value) and int(dut.m0d_axi_bready_o.value):
            self.writes -= 1
            if int(dut.m0d_axi_bid_i.value) == 0 and self.bursts:
                self.acknowledged += self.bursts.popleft()
        if int(dut.m0d_axi_arvalid_o.value) and int(dut.m0d_axi_arready_i.value):
            self.reads += 1
        if int(dut.m0d_axi_rvalid_i.value) and int(dut.m0d_axi_rready_o.value) \
                and int(dut.m0d_axi_rlast_i.value):
            self.reads -= 1

    # Cases

    def idle(self):
        return (not self.waiting and self.acknowledged == self.stores
                and self.reads == 0 and self.writes == 0)

    def verified(self, cycle):
        # A store reaches AXI only once its epoch has verified, so a device
        # store's epoch is known verified by its B response. Any other
        # epoch is taken as verified once the trailing core retired its last
        # record VERIFY_SLACK cycles earlier.
        if self.boundary == 0 or self.boundary_is_store:
            return True
        reached = self.reached.get(self.boundary)
        return reached is not None and cycle - reached >= VERIFY_SLACK

    def unseen_boundary_possible(self, cycle):
        """A distance, store or interrupt trigger may have placed a boundary
        since the last one the watch saw."""
        values = self.policy()
        dist_min = max(1, values["DIST_MIN"])
        dist_max = max(dist_min, values["DIST_MAX"])
        distance = min(dist_min, dist_max // 2)
        threshold = max(1, values["STORE_THRESH"])
        age = max(1, values["STORE_AGE"])
        if self.retired - self.boundary >= distance or len(self.open_stores) >= threshold:
            return True
        if self.open_stores and cycle - self.open_stores[0][1] >= age:
            return True
        return self.interrupt >= self.boundary

    def case(self, cycle):
        if self.retired > self.boundary:
            return "other" if self.unseen_boundary_possible(cycle) else "held"
        return "empty" if self.idle() and self.verified(cycle) else "other"

    def request(self, request, cycle):
        op, addr = request["op"], request["addr"]
        if op == kt.DOP_STORE:
            position = self.store_queue.popleft() + 1 if self.store_queue else self.retired
            self.stores += 1
            if self.device(addr) and position >= self.boundary:
                self.set_boundary(position, True)
            return None
        kind = self.kind(op, addr)
        case = None
        if self.policy is not None and (kind in DRAIN_KINDS or op in OTHER_DRAIN_OPS):
            case = self.case(cycle)
            self.drain_pc = request["pc"]
        self.waiting.add(request["id"])
        if kind is None:
            return None
        return (cycle, addr >> 3, kind, case, request["pc"])

    async def run(self):
        dut = cocotb.top
        cycle = 0
        data, fetches = [], []
        while True:
            await RisingEdge(dut.clk_i)
            await ReadOnly()
            cycle += 1

            # Responses, records and bus state ahead of this cycle's request
            response = kt.DRSP.unpack(int(dut.core0_drsp_o.value))
            if response["valid"]:
                self.waiting.discard(response["id"])
            self.retire_lead(int(dut.core0_retire_i.value), cycle)
            self.retire_trail(int(dut.core1_retire_i.value), cycle)
            self.bus(dut)

            if int(dut.core0_dreq_valid_i.value) and int(dut.core0_dreq_ready_o.value):
                entry = self.request(kt.DREQ.unpack(int(dut.core0_dreq_i.value)), cycle)
                if entry is not None:
                    data.append(entry)
            if int(dut.core0_freq_valid_i.value) and int(dut.core0_freq_ready_o.value):
                fetches.append((cycle, int(dut.core0_freq_i.value) & ADDR_MASK, "fetch",
                                None, None))
            if int(dut.m0d_axi_arvalid_o.value) and int(dut.m0d_axi_arready_i.value):
                self.match(data, cycle, int(dut.m0d_axi_araddr_o.value) >> 3)
            if int(dut.m0f_axi_arvalid_o.value) and int(dut.m0f_axi_arready_i.value):
                self.match(fetches, cycle, int(dut.m0f_axi_araddr_o.value))
            data[:] = [entry for entry in data if cycle - entry[0] < MATCH_WINDOW]
            fetches[:] = [entry for entry in fetches if cycle - entry[0] < MATCH_WINDOW]

    def match(self, pending, cycle, key):
        for index, (start, address, kind, case, pc) in enumerate(pending):
            if address == key:
                self.counts[kind].append(cycle - start)
                if case is not None:
                    self.cases[kind][case].append((cycle - start, pc, start))
                del pending[index]
                return

    # Checks

    def errors(self, expected, label, bounds=None, drain_cases=False, both_cases=False):
        errors = []
        for kind, cycles in sorted(self.counts.items()):
            cocotb.top._log.info(f"LATENCY {label} {kind}: {len(cycles)} requests, shortest "
                                 f"{min(cycles)}, longest {max(cycles)} cycles")
        for kind, cases in sorted(self.cases.items()):
            for case, found in sorted(cases.items()):
                cycles = [count for count, _, _ in found]
                cocotb.top._log.info(f"LATENCY {label} {kind} {case}: {len(cycles)} requests, "
                                     f"{min(cycles)} to {max(cycles)} cycles")

        for kind, want in expected.items():
            cycles = self.counts.get(kind)
            if not drain_cases or kind not in DRAIN_KINDS:
                if cycles and min(cycles) != want:
                    errors.append(f"{label} {kind}: shortest port-to-AR latency {min(cycles)} "
                                  f"cycles, interface gives {want}")
                continue
            errors += self.drain_errors(kind, want, label, both_cases)

        for kind, bound in (bounds or {}).items():
            cycles = self.counts.get(kind)
            if cycles and min(cycles) > bound:
                errors.append(f"{label} {kind}: shortest port-to-AR latency {min(cycles)} "
                              f"cycles, above the bound of {bound}")
            if expected.get(kind, 0) > bound:
                errors.append(f"{label} {kind}: the interface's figure of {expected[kind]} "
                              f"cycles is above the bound of {bound}")
        if not self.counts:
            errors.append(f"{label}: no request was paired with an AR")
        return errors

    def drain_errors(self, kind, want, label, both_cases):
        """Exactly the figure in the empty case, above it in the held case,
        and never below it."""
        errors = []
        rules = {
            "empty": (lambda count: count == want, f"interface gives {want}"),
            "held":  (lambda count: count > want, f"interface gives more than {want}"),
            "other": (lambda count: count >= want, f"interface gives at least {want}"),
        }
        cases = self.cases.get(kind, {})
        for case, (meets, text) in rules.items():
            found = cases.get(case, [])
            failed = [(count, pc, start) for count, pc, start in found if not meets(count)]
            if failed:
                count, pc, start = failed[0]
                errors.append(f"{label} {kind} ({case}): {len(failed)} of {len(found)} "
                              f"requests off, first at PC {pc:#x} in cycle {start} took "
                              f"{count} cycles, {text}")
            if both_cases and case != "other" and not found:
                errors.append(f"{label} {kind}: no request in the {case} case")
        return errors


@pyuvm.test()
class LockLatency(cocotb_lockstep.LockProgram):
    """One program on both cores in mode 1 or 2 (KUN_MODE), with the checks
    of LockProgram. Normal loads and fetches are held to their figures and
    BOUNDS, and drain points to their figures by case."""

    def make_config(self):
        config = super().make_config()
        config.mode = env_int("KUN_MODE", MODE_DETECT)
        return config

    async def write(self, name, value):
        # The start sequence of LockProgram writes mode 1
        if name == "MODE":
            value = self.cfg.mode
        await super().write(name, value)

    async def wait_running(self, limit=2000):
        status = await super().wait_running(limit)
        # LockProgram expects mode 1, so a mode 2 status is shown as mode 1
        return (status & ~STATUS_MODE) | MODE_DETECT

    async def body(self):
        self.watch = LatencyWatch(self.env.sets[0].image.in_device,
                                  policy=lambda: self.env.regs.values)
        cocotb.start_soon(self.watch.run())
        await super().body()
        both = self.cfg.programs[0] in BOTH_CASE_PROGRAMS
        self.errors += self.watch.errors(EXPECTED["lockstep"], f"mode {self.cfg.mode}",
                                         BOUNDS["lockstep"], drain_cases=True, both_cases=both)


@pyuvm.test()
class SplitLatency(cocotb_programs.SplitPrograms):
    """Both cores in split mode with the checks of SplitPrograms, and the
    shortest port-to-AR latency of core 0's requests against the
    interface."""

    async def body(self):
        self.watch = LatencyWatch(self.env.sets[0].image.in_device)
        cocotb.start_soon(self.watch.run())
        await super().body()
        self.errors += self.watch.errors(EXPECTED["split"], "split")
