# =============================================================================
# inject.py
# Injection sites, port faults and outcome classes
# =============================================================================

import math
import random
from dataclasses import asdict, dataclass, field

from cocotb.utils import get_sim_time

from . import kun_types as kt

# -----------------------------------------------------------------------------
# Sites
# -----------------------------------------------------------------------------

RECORD = "record"
DATA_REQUEST = "data request"
FETCH_REQUEST = "fetch request"
SHADOW = "shadow entry"
SB_ADDRESS = "store buffer address"
SB_LANE = "store buffer byte lane"
UNDO = "undo word"

# Internal state, below the top level. The shadow is named by its instance,
# whose entries are read through ShadowWords. The store buffer's address code
# word array is named as in its unit bench, and the undo words as in the
# verification plan's injection sites, for undo bank s and lane l.
STATE = {
    SHADOW:     "u_shadow",
    SB_ADDRESS: "u_store_buffer.addr_code_q",
    SB_LANE:    "u_store_buffer.lane_code_q",
    UNDO:       "u_checkpoint.u_banks.g_slot[{bank}].g_lane[{lane}].u_ram.g_flop.mem_q",
}

# Code word layouts: undo words are (72,64) words like the shadow entries,
# buffer addresses (44,37) words and buffer bytes (13,8) words, entry by entry
UNDO_CODE_BITS = 72
SB_ENTRIES = 64
SB_ADDRESS_BITS = 44
SB_LANES = 8
SB_LANE_BITS = 13
UNDO_BANKS = 8
UNDO_LANES = 2
UNDO_WORDS = 96


def _fields(layout, prefix=""):
    """(name, width) of every leaf field of a struct, nested ones as a.b."""
    result = []
    for name, kind in layout.fields:
        if isinstance(kind, kt.Struct) and layout is not kt.DREQ:
            result += _fields(kind, f"{prefix}{name}.")
        else:
            result.append((prefix + name, kind if isinstance(kind, int) else kind.width))
    return result


RECORD_FIELDS = dict(_fields(kt.RETIRE))
DATA_FIELDS = dict(_fields(kt.DREQ), valid=1)
FETCH_FIELDS = dict(_fields(kt.FREQ), valid=1)

PORT_FIELDS = {RECORD: RECORD_FIELDS, DATA_REQUEST: DATA_FIELDS, FETCH_REQUEST: FETCH_FIELDS}

# Every site as (group, field), with the groups drawn with equal weight
SITES = [(group, name) for group, fields in PORT_FIELDS.items() for name in fields]
SITES += [(SHADOW, None), (SB_ADDRESS, None), (SB_LANE, None), (UNDO, None)]
GROUPS = {RECORD: [RECORD], DATA_REQUEST: [DATA_REQUEST], FETCH_REQUEST: [FETCH_REQUEST],
          SHADOW: [SHADOW], "store buffer": [SB_ADDRESS, SB_LANE], UNDO: [UNDO]}


def site_name(group, name):
    return group if name is None else f"{group} {name}"


# -----------------------------------------------------------------------------
# Schedule
# -----------------------------------------------------------------------------

RECOVERED = "recovered"
MASKED = "masked"
ESCALATED = "escalated"
SILENT = "silent corruption"
NOT_FIRED = "not fired"
OUTCOMES = (RECOVERED, MASKED, ESCALATED, SILENT)


@dataclass
class Injection:
    number: int
    group: str
    field: str
    core: int
    fraction: float
    seed: int
    program: str = ""
    skew: int = 0
    run_seed: int = 0
    tries: int = 0
    cycle: int = None
    position: int = None
    detail: str = ""
    mismatch_before: int = 0
    halts_before: int = 0
    window_end: int = None
    closed: str = None
    upset_store: int = None
    upset_word: tuple = None
    halt_cycle: int = None
    mismatch: bool = False
    rollback: bool = False
    hang: bool = False
    # After a rollback between an LR's read and its SC, the re-executed SC
    # fails where Spike's succeeded (Interface, section 6.3). The core
    # models replay Spike's trace and cannot follow the program's retry, so
    # that fault and the later ones up to the next program start are
    # classified by the ports alone: the fault pair, a program that stops
    # retiring, and CNT_MISMATCH.
    unchecked: bool = False
    recovery: int = None
    outcome: str = None
    notes: list = field(default_factory=list)

    @property
    def site(self):
        return site_name(self.group, self.field)

    def where(self):
        core = "" if self.core is None else f" core {self.core}"
        return (f"seed {self.run_seed} {self.program} skew {self.skew} injection {self.number}: "
                f"{self.site}{core} at cycle {self.cycle}")

    def to_dict(self):
        return asdict(self)


def schedule(seed, count, program="", skew=0):
    """count injections in program order. Each is drawn group first, so
    that records, data requests, fetch requests, shadow, store buffer and
    undo words are hit equally often, and fires at a share of the
    program's steps."""
    rng = random.Random(seed)
    fractions = sorted(rng.random() for _ in range(count))
    plan = []
    for number, fraction in enumerate(fractions):
        group = rng.choice(GROUPS[rng.choice(sorted(GROUPS))])
        fields = PORT_FIELDS.get(group)
        name = rng.choice(sorted(fields)) if fields else None
        core = rng.randrange(2) if fields else None
        plan.append(Injection(number, group, name, core, fraction, rng.randrange(1 << 30),
                              program, skew, seed))
    return plan


# -----------------------------------------------------------------------------
# Outcomes
# -----------------------------------------------------------------------------


def classify(escalated, mismatch, corrupted):
    """Escalation wins, because the fault pair has told the safety manager.
    Otherwise a wrong result is silent corruption, and a correct one is
    recovered when a mismatch was raised and masked when none was."""
    if escalated:
        return ESCALATED
    if corrupted:
        return SILENT
    return RECOVERED if mismatch else MASKED


def tally(injections):
    fired = [item for item in injections if item.outcome in OUTCOMES]
    counts = {outcome: sum(1 for item in fired if item.outcome == outcome) for outcome in OUTCOMES}
    good = counts[RECOVERED] + counts[MASKED]
    share = good / len(fired) if fired else 0.0
    recoveries = [item.recovery for item in fired if item.recovery is not None]
    return fired, counts, share, max(recoveries) if recoveries else None


def unclassified_of(injections):
    """Faults with neither an outcome nor the mark of one that never fired."""
    return [item for item in injections if item.outcome not in OUTCOMES + (NOT_FIRED,)]


def summary_line(injections, target, runs):
    fired, counts, share, recovery = tally(injections)
    unfired = sum(1 for item in injections if item.outcome == NOT_FIRED)
    unchecked = sum(1 for item in fired if item.unchecked)
    unclassified = len(unclassified_of(injections))
    faults = "injection" if len(fired) == 1 else "injections"
    plural = "s" if runs != 1 else ""

    # Rounded down, so that a share below the target never prints as it
    percent = math.floor(1000 * share) / 10
    text = (f"INJECT {target}: {len(fired):,} single transient {faults} in mode 2 over {runs} "
            f"run{plural}, {percent:.1f}% recovered or masked ({counts[RECOVERED]:,} recovered, "
            f"{counts[MASKED]:,} masked, {counts[ESCALATED]:,} escalated, {counts[SILENT]:,} "
            f"silent corruption)")
    if unfired:
        text += f", {unfired} not fired"
    if unclassified:
        text += f", {unclassified} with no outcome"
    if unchecked:
        text += (f", {unchecked} of the {len(fired):,} classified by the ports alone after an SC "
                 f"that failed where Spike's succeeded, not checked against Spike")
    if recovery is not None:
        text += f", longest recovery {recovery} cycles"
    return text


# -----------------------------------------------------------------------------
# One transient fault at a time on a core model's ports
# -----------------------------------------------------------------------------


def now_cycle(period):
    return int(get_sim_time("ps")) // period


def _flip_field(fields, name, bit):
    """Flips one bit of a field, nested fields given as a.b."""
    if "." in name:
        outer, inner = name.split(".")
        fields[outer] = dict(fields.get(outer) or {})
        old = fields[outer].get(inner, 0)
        fields[outer][inner] = old ^ 1 << bit
        return old, fields[outer][inner]
    old = fields.get(name, 0)
    fields[name] = old ^ 1 << bit
    return old, fields[name]


class PortFaults:
    """Holds the core model's hooks and drives one armed fault, once.

    The hooks change only what the model drives on the ports. What the
    model keeps inside is left alone, so it goes on as a healthy core would
    after presenting what the fault made of its output.
    """

    def __init__(self, model, now):
        self.model = model
        self.now = now
        self.armed = None
        self.on_fire = None
        self.records = 0
        self.last_request = {DATA_REQUEST: 0, FETCH_REQUEST: 0}
        model.record_hook = self._record
        model.dreq_hook = self._dreq
        model.freq_hook = self._freq
        drive = model._drive

        def wrapped(lanes):
            self.records = len(lanes)
            drive(lanes)
            if model.dreq is not None:
                self.last_request[DATA_REQUEST] = model.position
            if model.fetch_req is not None:
                self.last_request[FETCH_REQUEST] = model.position
            self._valid()
        model._drive = wrapped

    def arm(self, injection, on_fire):
        rng = random.Random(injection.seed)
        width = PORT_FIELDS[injection.group][injection.field]
        lane = rng.randrange(kt.NUM_LANES)

        # Lane 1 holds a record in fewer cycles, so a second try takes lane 0
        lane = 0 if injection.tries else lane
        self.armed = (injection.group, injection.field, rng.randrange(width), lane)
        self.on_fire = on_fire

    def disarm(self):
        self.armed = None

    def _fire(self, text, step):
        """step is the faulty instruction's step, an upper bound for a
        record and None for a fetch."""
        self.armed = None
        self.on_fire(text, step)

    def _request_step(self):
        return self.model.base + self.model.dreq_step

    def _running(self):
        return self.model.state == 0

    def _record(self, lane, fields, cycle):
        if self.armed is None or self.armed[0] != RECORD or not self._running():
            return fields
        _, name, bit, chosen = self.armed
        if lane != chosen or (name != "valid" and not fields.get("valid")):
            return fields

        # A valid flip that would leave lane 1 valid without lane 0 waits for
        # another cycle. The ingress asserts that core rule and stops the
        # simulation, and the interface gives no outcome for such a record.
        keeps_rule = self.records < 2 if lane == 0 else self.records >= 1
        if name == "valid" and not keeps_rule:
            return fields
        old, new = _flip_field(fields, name, bit)
        self._fire(f"lane {lane} record {name} bit {bit}: {old:#x} -> {new:#x}",
                   self.model.position)
        return fields

    def _dreq(self, fields, cycle):
        if self.armed is None or self.armed[0] != DATA_REQUEST or self.armed[1] == "valid":
            return fields
        _, name, bit, _ = self.armed
        old, new = _flip_field(fields, name, bit)
        self._fire(f"data request op {fields['op']} {name} bit {bit}: {old:#x} -> {new:#x}",
                   self._request_step())
        return fields

    def _freq(self, fields, cycle):
        if self.armed is None or self.armed[0] != FETCH_REQUEST or self.armed[1] == "valid":
            return fields
        _, name, bit, _ = self.armed
        old, new = _flip_field(fields, name, bit)
        self._fire(f"fetch request {name} bit {bit}: {old:#x} -> {new:#x}", None)
        return fields

    def _valid(self):
        """A data request's valid is dropped for one cycle. A fetch valid is
        dropped when a fetch is presented and raised for one cycle
        otherwise, with a free identifier and the current line."""
        if self.armed is None or self.armed[1] != "valid" or self.armed[0] == RECORD:
            return
        model = self.model
        if not self._running():
            return
        if self.armed[0] == DATA_REQUEST:
            if model.dreq is not None:
                model.dreq_valid_i.value = 0
                self._fire(f"data request op {model.dreq['op']} valid dropped",
                           self._request_step())
            return
        if model.fetch_req is not None:
            model.freq_valid_i.value = 0
            self._fire(f"fetch id {model.fetch_req[0]} valid dropped", None)
            return
        free = [ident for ident in range(kt.MAX_FETCHES) if ident not in model.fetch_out]
        if not free:
            return
        steps = model.trace.steps
        line = model.trace.pc_at(min(model.position, len(steps) - 1)) & ~(kt.LINE_BYTES - 1)
        model.freq_valid_i.value = 1
        model.freq_i.value = kt.FREQ.pack({"id": free[-1], "addr": line})
        self._fire(f"fetch valid raised, id {free[-1]} line {line:#x}", None)


# -----------------------------------------------------------------------------
# Core model messages
# -----------------------------------------------------------------------------


def record_errors(model, log, now):
    """Keeps the cycle of every message the model reports."""
    report = model._error

    def wrapped(text):
        log.append((now(), model.name, text))
        report(text)
    model._error = wrapped
