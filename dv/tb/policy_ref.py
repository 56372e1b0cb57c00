# =============================================================================
# policy_ref.py
# Reference model of the boundary policy
# =============================================================================
"""Boundary placement of the lockstep modes in retirement-count space.

``PolicyRegs`` holds the policy registers as written and gives the values
the policy uses (Policy values out of range). ``PolicyModel`` walks a Spike
trace, places a boundary for each trigger that the instruction stream alone
decides, and follows rollbacks: the target epoch restarts, every younger
one is dropped, the count of checkpoints since the last rollback is
cleared and a boundary follows the first instruction after the resume.
The lockstep entry counts as the first checkpoint and every boundary adds
one, so the epoch that the entry opens takes its distance at a count of 1.

A boundary at count b closes the epoch that ends with the b-th completed
instruction. The model assumes that a checkpoint slot is ready for every
boundary and that no two triggers fall in one cycle, which the stimuli of
its tests arrange. The store age trigger is decided by time and is placed
only where the caller adds it with ``close``.
"""

from dataclasses import dataclass, field

from . import kun_types as kt

EPOCH_IDS = 16

# Checkpoint count of the epoch that the lockstep entry opens
ENTRY_CHECKPOINTS = 1

INSTRUCTION = "instruction"
STORE_THRESHOLD = "store_threshold"
STORE_AGE = "store_age"
DEVICE = "device"
DRAIN = "drain"
INTERRUPT = "interrupt"
POST_ROLLBACK = "post_rollback"
END = "end"

# Register offsets and reset values
REGISTERS = {
    "DIST_MIN":     (0x030, 128),
    "DIST_MAX":     (0x034, 1024),
    "MARK1":        (0x038, 8),
    "MARK2":        (0x03C, 32),
    "UTIL_MARKS":   (0x040, 0x0030_0006),
    "STORE_THRESH": (0x044, 16),
    "STORE_AGE":    (0x048, 256),
}


# -----------------------------------------------------------------------------
# Registers
# -----------------------------------------------------------------------------


@dataclass
class PolicyRegs:
    dist_min: int = 128
    dist_max: int = 1024
    mark1: int = 8
    mark2: int = 32
    util_marks: int = 0x0030_0006
    store_thresh: int = 16
    store_age: int = 256

    @classmethod
    def from_writes(cls, writes):
        """Values after the register writes of a test, by register name."""
        regs = cls()
        for name, value in writes.items():
            if name in REGISTERS:
                setattr(regs, name.lower(), value & 0xFFFF_FFFF)
        return regs

    @property
    def low(self):
        return max(1, self.dist_min)

    @property
    def high(self):
        return max(self.low, self.dist_max)

    @property
    def half(self):
        return max(1, self.high // 2)

    @property
    def first_mark(self):
        return self.mark1

    @property
    def second_mark(self):
        return max(self.mark1, self.mark2)

    @property
    def threshold(self):
        return max(1, self.store_thresh & 0x3F)

    @property
    def age(self):
        return max(1, self.store_age & 0xFFFF)

    @property
    def slot_mark(self):
        return self.util_marks & 0xF

    @property
    def entry_mark(self):
        return self.util_marks >> 16 & 0x7F

    def distance(self, checkpoints, raised=False):
        """D of an epoch opened with that many checkpoints since the last
        rollback, and with both buffers above their marks when raised."""
        if checkpoints < self.first_mark:
            value = self.low
        elif checkpoints < self.second_mark:
            value = self.half
        else:
            value = self.high
        if raised:
            value = max(value, self.half)
        return max(1, value)

    def raised(self, slots, entries):
        """Both buffers above their utilization marks."""
        return slots > self.slot_mark and entries > self.entry_mark


# -----------------------------------------------------------------------------
# Boundaries
# -----------------------------------------------------------------------------


@dataclass
class Epoch:
    start: int
    ident: int
    checkpoints: int
    distance: int
    end: int = None
    triggers: tuple = ()
    stores: int = 0
    discarded: bool = False

    def holds(self, count):
        """The instruction completed as number count + 1 lies in the epoch."""
        return self.start <= count and (self.end is None or count < self.end)


def in_ranges(addr, ranges):
    return any(base <= addr <= limit for base, limit in ranges)


@dataclass
class StepKind:
    store: bool = False
    device_store: bool = False
    drain: bool = False
    interrupt: bool = False


def classify(step, ranges):
    kind = StepKind()
    access = step.access
    if step.trap is not None:
        kind.interrupt = bool(step.trap.intr)
        return kind
    if access is None:
        return kind
    device = access.op not in (kt.DOP_FENCE, kt.DOP_FENCE_I) and in_ranges(access.addr, ranges)
    if access.op == kt.DOP_STORE:
        kind.store = True
        kind.device_store = device
    elif access.is_drain or device:
        kind.drain = True
    return kind


@dataclass
class PolicyModel:
    """Boundaries of one lockstep stay from its entry at count 0."""

    trace: object
    regs: PolicyRegs
    ranges: list = field(default_factory=list)
    raised: object = None

    def __post_init__(self):
        self.kinds = [classify(step, self.ranges) for step in self.trace.steps]
        self.epochs = []
        self.rollbacks = []
        self.position = 0
        self.checkpoints = ENTRY_CHECKPOINTS
        self.post_rollback = False
        self.open_epoch(0, 0)

    # -------------------------------------------------------------------------
    # Epochs
    # -------------------------------------------------------------------------

    @property
    def current(self):
        return self.epochs[-1]

    def open_epoch(self, count, ident):
        raised = bool(self.raised and self.raised(count))
        distance = self.regs.distance(self.checkpoints, raised)
        self.epochs.append(Epoch(count, ident % EPOCH_IDS, self.checkpoints, distance))

    def place(self, count, triggers):
        epoch = self.current
        if count <= epoch.start:
            return False
        epoch.end = count
        epoch.triggers = tuple(triggers)
        self.checkpoints += 1
        self.open_epoch(count, epoch.ident + 1)
        return True

    def close(self, count, trigger):
        """Places a boundary that the stream alone does not decide, such as
        the store age. A close of an empty epoch places none."""
        self.advance(count)
        return self.place(count, [trigger])

    # -------------------------------------------------------------------------
    # Stream
    # -------------------------------------------------------------------------

    def advance(self, until):
        """Places every boundary up to count until."""
        until = min(until, len(self.trace.steps))
        while self.position < until:
            index = self.position
            kind = self.kinds[index]
            epoch = self.current

            # Before the record
            before = []
            if kind.drain:
                before.append(DRAIN)
            if kind.device_store:
                before.append(DEVICE)
            if kind.interrupt:
                before.append(INTERRUPT)
            if before:
                self.place(index, before)
                epoch = self.current

            # The instruction completes
            count = index + 1
            if kind.store:
                epoch.stores += 1
            after = []
            if self.post_rollback:
                after.append(POST_ROLLBACK)
                self.post_rollback = False
            if kind.drain:
                after.append(DRAIN)
            if kind.device_store:
                after.append(DEVICE)
            if count - epoch.start >= epoch.distance:
                after.append(INSTRUCTION)
            if kind.store and epoch.stores >= self.regs.threshold:
                after.append(STORE_THRESHOLD)
            if after:
                self.place(count, after)
            self.position = count

    def finish(self):
        """Runs to the end of the trace and closes the last epoch there."""
        self.advance(len(self.trace.steps))
        self.place(len(self.trace.steps), [END])

    def epoch_of(self, count):
        """Epoch that holds the instruction completed as number count + 1,
        with the stream run far enough to close it."""
        self.advance(count + 1)
        for epoch in reversed(self.epochs):
            if epoch.holds(count):
                while epoch.end is None and self.position < len(self.trace.steps):
                    self.advance(self.position + 1)
                return epoch
        raise ValueError(f"no epoch holds count {count}")

    # -------------------------------------------------------------------------
    # Rollback
    # -------------------------------------------------------------------------

    def rollback(self, target):
        """Restarts the epoch that begins at count target."""
        keep = [epoch for epoch in self.epochs if epoch.start < target]
        dropped = [epoch for epoch in self.epochs if epoch.start >= target]
        for epoch in dropped:
            epoch.discarded = True
        restarted = next((epoch for epoch in dropped if epoch.start == target), None)
        ident = restarted.ident if restarted else (keep[-1].ident + 1 if keep else 0)
        self.epochs = keep
        self.rollbacks.append(target)
        self.checkpoints = 0
        self.position = target
        self.open_epoch(target, ident)
        self.post_rollback = True

    # -------------------------------------------------------------------------
    # Results
    # -------------------------------------------------------------------------

    def boundaries(self):
        return [(epoch.end, epoch.triggers) for epoch in self.epochs if epoch.end is not None]

    def closed(self):
        """Epochs of the surviving timeline that have been closed."""
        return [epoch for epoch in self.epochs if epoch.end is not None]
