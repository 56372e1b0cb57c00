# =============================================================================
# policy_model.py
# Cycle model of the boundary policy
# =============================================================================

from __future__ import annotations

from dataclasses import dataclass, field

# -----------------------------------------------------------------------------
# Constants
# -----------------------------------------------------------------------------

TRIG_INSN = 0
TRIG_STORE = 1
TRIG_DEVICE = 2
TRIG_IRQ = 3
TRIG_ROLLBACK = 4
TRIG_CLOSE = 5

MODE_SPLIT = 0
MODE_DETECT = 1
MODE_ROLLBACK = 2

NUM_SLOTS = 8
CNT_MAX = (1 << 32) - 1
RET_MASK = (1 << 64) - 1
SEQ_MASK = (1 << 32) - 1
CLOSE_HOLD = 4
WARN_INSNS = 16
WARN_STORES = 4
INIT_CYCLES = 2

# Trigger priority when several are due at the chosen position
PRIORITY = (TRIG_ROLLBACK, TRIG_CLOSE, TRIG_DEVICE, TRIG_IRQ, TRIG_STORE, TRIG_INSN)


def next_epoch(epoch: int) -> int:
    """Epoch ids are {wrap, slot}: slot 7 wraps to 0 and toggles the wrap bit."""
    return (epoch + 1) & 0xF


def empty_rec() -> dict:
    return {"valid": 0, "last": 0, "store": 0, "device": 0, "pc": 0, "next_pc": 0, "insn": 0,
            "dest": 0, "dest_idx": 0, "shadow_hit": 0, "shadow_idx": 0, "wdata": 0, "trap": 0,
            "cause": {"intr": 0, "code": 0}}


def default_cfg() -> dict:
    return {"mode_req": MODE_ROLLBACK, "dist_min": 128, "dist_max": 1024, "mark1": 8, "mark2": 32, "cb_util_mark": 6,
            "sb_util_mark": 48, "store_thresh": 16, "store_age_limit": 256}


@dataclass
class Inputs:
    """Everything the policy samples in one cycle."""

    rec: list = field(default_factory=lambda: [empty_rec(), empty_rec()])
    count_load: int = 0
    target: dict = field(default_factory=lambda: {"epoch": 0, "count": 0, "start_pc": 0,
                                                  "store_seq": 0})
    resumed: int = 0
    close_after: int = 0
    slot_ready: int | None = 1
    stop: int = 0
    close_req: int = 0
    cb_used: int = 0
    sb_used: int = 0
    mode: int = MODE_ROLLBACK
    store_take: int = 0
    cfg: dict = field(default_factory=default_cfg)


@dataclass
class Outputs:
    rec: list
    rec_epoch: list
    boundary: dict
    close_ack: int
    wake_warn: int
    store_hold: int = 0


def idle_outputs() -> Outputs:
    return Outputs([empty_rec(), empty_rec()], [0, 0],
                   {"valid": 0, "trigger": 0, "epoch": 0, "count": 0, "start_pc": 0,
                    "store_seq": 0}, 0, 0, 0)


# -----------------------------------------------------------------------------
# Distance rules
# -----------------------------------------------------------------------------


def distance(cfg: dict, since_rollback: int, busy: bool) -> int:
    """Distance D for an epoch opened when the checkpoint count is since_rollback.

    DIST_MAX below DIST_MIN counts as DIST_MIN, and MARK2 below MARK1 counts
    as MARK1. A distance of 0 behaves as 1.
    """
    low = cfg["dist_min"]
    top = max(low, cfg["dist_max"])
    half = top >> 1
    if since_rollback >= max(cfg["mark1"], cfg["mark2"]):
        value = top
    elif since_rollback >= cfg["mark1"]:
        value = half
    elif busy:
        value = max(low, half)
    else:
        value = low
    return max(value, 1)


def store_threshold(cfg: dict) -> int:
    return max(cfg["store_thresh"], 1)


def age_limit(cfg: dict) -> int:
    return max(cfg["store_age_limit"], 1)


# -----------------------------------------------------------------------------
# Model
# -----------------------------------------------------------------------------


class PolicyModel:
    """Places boundaries on the records exactly two cycles after they enter.

    ``step(inputs)`` takes one cycle's inputs and returns the outputs shown
    in the next cycle. Decisions use the configuration of the cycle before.
    """

    def __init__(self):
        self.reset()

    def reset(self):
        # Running counts at the input
        self.retired = 0
        self.stored = 0
        self.at_end = True
        self.last_pc = 0
        # Records and pulses between the input and the decision
        self.stage = None
        self.cfg = {key: 0 for key in default_cfg()}
        # Open epoch
        self.epoch = 0
        self.dist = 0
        self.store_limit = 0
        self.insns = 0
        self.stores = 0
        self.age_deadline = None
        self.nonempty = False
        self.device_owed = False
        self.after_armed = False
        self.after_owed = False
        self.rollback_armed = False
        self.rollback_owed = False
        self.since_rollback = 0
        self.hold = 0
        # Stores taken at the data port and the open epoch's share of them
        self.taken = 0
        self.open_seq = 0
        self.open_thresh = 1
        self.init = INIT_CYCLES
        self.cycle = 0
        self.out = idle_outputs()

    # Input side: absolute counts per position
    def _capture(self, inp: Inputs) -> dict:
        if inp.count_load:
            self.retired = inp.target["count"]
            self.stored = inp.target["store_seq"]
            self.at_end = True
            self.last_pc = inp.target["start_pc"]
        rec = [dict(r) for r in inp.rec]
        counts = [self.retired]
        seqs = [self.stored]
        stage = {"rec": rec, "at_end": self.at_end, "start_pc": self.last_pc,
                 "load": inp.count_load, "load_epoch": inp.target["epoch"],
                 "resumed": inp.resumed, "close_after": inp.close_after}
        for lane in range(2):
            r = rec[lane]
            retire = bool(r["valid"] and r["last"])
            store = retire and bool(r["store"])
            self.retired = (self.retired + retire) & RET_MASK
            self.stored = (self.stored + store) & SEQ_MASK
            counts.append(self.retired)
            seqs.append(self.stored)
            if r["valid"]:
                self.at_end = bool(r["last"])
            if retire:
                self.last_pc = r["next_pc"]
        stage["counts"] = counts
        stage["seqs"] = seqs
        return stage

    def step(self, inp: Inputs) -> Outputs:
        out = self._decide(inp)
        self.stage = self._capture(inp)
        self.cfg = dict(inp.cfg)
        self.cycle += 1
        self.out = out
        return out

    def _decide(self, inp: Inputs) -> Outputs:
        cfg = self.cfg
        stage = self.stage or {"rec": [empty_rec(), empty_rec()], "at_end": True, "start_pc": 0,
                               "load": 0, "load_epoch": 0, "resumed": 0, "close_after": 0,
                               "counts": [0, 0, 0], "seqs": [0, 0, 0]}
        rec = stage["rec"]
        init = self.init > 0
        restart = init or bool(stage["load"])
        busy = inp.cb_used >= cfg["cb_util_mark"] and inp.sb_used >= cfg["sb_util_mark"]
        age_due_state = self.age_deadline is not None and self.cycle >= self.age_deadline

        # Store hold for the next cycle, from the state ahead of this decision.
        # The lower of the epoch's threshold and the configured one is used.
        limit = (self.open_seq + min(self.open_thresh, store_threshold(inp.cfg))) & SEQ_MASK
        taken_next = (self.taken + inp.store_take) & SEQ_MASK
        over = (taken_next - limit) & SEQ_MASK
        store_hold = (not inp.stop and not restart and not inp.count_load
                      and over < (1 << 31))
        self.taken = inp.target["store_seq"] if inp.count_load else taken_next

        # Wake warning from the state ahead of this decision
        warn = (not init) and (
            self.dist - self.insns <= WARN_INSNS
            or self.store_limit - self.stores <= WARN_STORES
            or bool(inp.close_req) or self.device_owed or self.after_owed
            or self.rollback_owed or age_due_state)

        if restart:
            if stage["load"]:
                self.epoch = stage["load_epoch"]
            first = 1 if stage["load"] else min(self.since_rollback + 1, CNT_MAX)
            self.dist = distance(cfg, first, busy)
            self.store_limit = store_threshold(cfg)
            self.insns = 0
            self.stores = 0
            self.age_deadline = None
            self.nonempty = False
            self.device_owed = False
            self.after_armed = False
            self.after_owed = False
            self.rollback_armed = False
            self.rollback_owed = False
            age_due_state = False

        valid = [bool(r["valid"]) for r in rec]
        retire = [valid[i] and bool(rec[i]["last"]) for i in range(2)]
        store = [retire[i] and bool(rec[i]["store"]) for i in range(2)]
        device = [store[i] and bool(rec[i]["device"]) for i in range(2)]
        irq = [valid[0] and bool(rec[0]["trap"]) and bool(rec[0]["cause"]["intr"]) and stage["at_end"],
               valid[1] and bool(rec[1]["trap"]) and bool(rec[1]["cause"]["intr"]) and retire[0]]
        after_armed = self.after_armed or bool(stage["close_after"])
        rollback_armed = self.rollback_armed or bool(stage["resumed"])
        close_ready = bool(inp.close_req) and self.hold >= CLOSE_HOLD
        last_pos = 2 if valid[1] else (1 if valid[0] else 0)

        eligible = [stage["at_end"], retire[0], retire[1]]
        occupied = [self.nonempty, True, True]
        insns_at = [self.insns, self.insns + retire[0], self.insns + retire[0] + retire[1]]
        stores_at = [self.stores, self.stores + store[0], self.stores + store[0] + store[1]]

        arise = {
            TRIG_DEVICE: [self.device_owed or device[0], device[0] or device[1], device[1]],
            TRIG_CLOSE: [self.after_owed, after_armed and retire[0],
                         after_armed and not retire[0] and retire[1]],
            TRIG_ROLLBACK: [self.rollback_owed, rollback_armed and retire[0],
                            rollback_armed and not retire[0] and retire[1]],
        }
        due = {kind: [any(flags[:pos + 1]) for pos in range(3)] for kind, flags in arise.items()}
        due[TRIG_CLOSE] = [due[TRIG_CLOSE][pos] or (close_ready and pos == last_pos) for pos in range(3)]
        due[TRIG_IRQ] = [irq[0], irq[1], False]
        due[TRIG_STORE] = [stores_at[pos] >= self.store_limit or age_due_state
                           for pos in range(3)]
        due[TRIG_INSN] = [insns_at[pos] >= self.dist for pos in range(3)]

        # slot_ready already counts a boundary still on the output
        allowed = (not inp.stop and bool(inp.slot_ready)
                   and inp.mode != MODE_SPLIT and not restart)
        chosen = None
        if allowed:
            for pos in range(3):
                if eligible[pos] and occupied[pos] and any(due[kind][pos] for kind in PRIORITY):
                    chosen = pos
                    break

        boundary = {"valid": 0, "trigger": 0, "epoch": 0, "count": 0, "start_pc": 0, "store_seq": 0}
        open_epoch = self.epoch
        new_epoch = next_epoch(open_epoch)
        if chosen is not None:
            trigger = next(kind for kind in PRIORITY if due[kind][chosen])
            start_pc = [stage["start_pc"], rec[0]["next_pc"], rec[1]["next_pc"]][chosen]
            boundary = {"valid": 1, "trigger": trigger, "epoch": new_epoch,
                        "count": stage["counts"][chosen], "start_pc": start_pc,
                        "store_seq": stage["seqs"][chosen]}
        rec_epoch = [new_epoch if chosen == 0 else open_epoch,
                     new_epoch if chosen in (0, 1) else open_epoch]

        # Close requests
        close_served = close_ready and chosen == last_pos
        close_empty = close_ready and not valid[0] and not self.nonempty
        if close_served or close_empty or not inp.close_req:
            self.hold = 0
        else:
            self.hold = min(self.hold + 1, CLOSE_HOLD)

        # Owed triggers after the chosen position
        later = [True, True, True] if chosen is None else [pos > chosen for pos in range(3)]
        self.device_owed = any(arise[TRIG_DEVICE][p] and later[p] and occupied[p] for p in range(3))
        self.after_owed = any(arise[TRIG_CLOSE][p] and later[p] and occupied[p] for p in range(3))
        self.rollback_owed = any(arise[TRIG_ROLLBACK][p] and later[p] and occupied[p]
                                 for p in range(3))
        self.after_armed = after_armed and not (retire[0] or retire[1])
        self.rollback_armed = rollback_armed and not (retire[0] or retire[1])

        # Open epoch counts
        if chosen is not None or restart:
            self.open_seq = stage["seqs"][0 if chosen is None else chosen]
            self.open_thresh = store_threshold(cfg)
        if chosen is not None:
            self.since_rollback = min(self.since_rollback + 1, CNT_MAX)
            self.dist = distance(cfg, self.since_rollback, busy)
            self.store_limit = store_threshold(cfg)
            self.epoch = new_epoch
            self.insns = sum(retire[i] for i in range(2) if i >= chosen)
            self.stores = sum(store[i] for i in range(2) if i >= chosen)
            self.nonempty = any(valid[i] for i in range(2) if i >= chosen)
            self.age_deadline = self.cycle + age_limit(cfg) if self.stores else None
        else:
            self.insns += retire[0] + retire[1]
            if self.stores == 0 and (store[0] or store[1]):
                self.age_deadline = self.cycle + age_limit(cfg)
            self.stores += store[0] + store[1]
            self.nonempty = self.nonempty or valid[0]

        # The epoch a count load reopens is the first checkpoint, and a resume
        # clears the count after the decision of its own cycle
        if stage["load"]:
            self.since_rollback = 1
        if stage["resumed"]:
            self.since_rollback = 0
        if self.init:
            self.init -= 1

        return Outputs([dict(r) for r in rec], rec_epoch, boundary,
                       int(bool(close_served or close_empty)), int(bool(warn)),
                       int(store_hold))
