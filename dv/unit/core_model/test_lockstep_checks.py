# =============================================================================
# test_lockstep_checks.py
# Lockstep monitor's escalation halt on scripted ports
# =============================================================================

import sys
from pathlib import Path

import pytest

REPO = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(REPO / "dv"))

from tb import kun_types as kt  # noqa: E402
from tb.lockstep import LockstepMonitor  # noqa: E402
from tb.ref_model import FAULT_ESCALATED, FAULT_HEALTHY  # noqa: E402

HALT = 10
FAULT = 20
CYCLES = 40


class Logic(int):
    is_resolvable = True


class Port:
    def __init__(self, value=0):
        self.value = value


class Ports:
    def __init__(self):
        self.clk_i = Port()
        self.rst_ni = Port(1)

    def __getattr__(self, name):
        port = Port()
        setattr(self, name, port)
        return port


def run(skew, lead_drain_end=FAULT, trail_drain_end=None, trail_halt=None, draining=True,
        trail_fall=None, armed=False):
    """A draining halt of the leading core from HALT, the trailing core's
    from trail_halt (HALT + skew unless given), and the fault pair rising at
    FAULT. Each core's halt_drain is set from its halt until the cycle given
    (the trailing core's defaults to lead_drain_end + skew). Returns the
    monitor."""
    trail_halt = HALT + skew if trail_halt is None else trail_halt
    trail_drain_end = lead_drain_end + skew if trail_drain_end is None else trail_drain_end
    dut = Ports()
    monitor = LockstepMonitor(dut, skew)
    monitor._handles()
    if armed:
        monitor.armed, monitor.arm_cycle = True, 0
    for cycle in range(1, CYCLES + 1):
        lead_halt = cycle >= HALT
        trail_halted = cycle >= trail_halt and (trail_fall is None or cycle < trail_fall)
        dut.core0_restore_o.value = kt.RESTORE.pack(
            halt_req=int(lead_halt), halt_drain=int(lead_halt and draining and cycle < lead_drain_end))
        dut.core1_restore_o.value = kt.RESTORE.pack(
            halt_req=int(trail_halted),
            halt_drain=int(trail_halted and draining and cycle < trail_drain_end))
        dut.fault_o.value = Logic(FAULT_ESCALATED if cycle >= FAULT else FAULT_HEALTHY)
        monitor.sample()
    return monitor


# -----------------------------------------------------------------------------
# Escalation in a draining halt
# -----------------------------------------------------------------------------


@pytest.mark.parametrize("skew", [1, 2, 4])
def test_trailing_drain_falls_skew_later(skew):
    """halt_drain falls on the leading core as the fault pair rises and on
    the trailing core SKEW cycles later."""
    monitor = run(skew, armed=True)
    assert monitor.escalation.halt_drops == []
    assert monitor.errors == []
    assert (monitor.escalation.lead_halt_cycle, monitor.escalation.trail_halt_cycle) == (FAULT, FAULT)


@pytest.mark.parametrize("skew", [1, 2, 4])
def test_trailing_drain_held_too_long(skew):
    """A trailing halt_drain one cycle past the leading core's fall plus
    SKEW breaks the escalation check."""
    monitor = run(skew, trail_drain_end=FAULT + skew + 1)
    assert monitor.escalation.halt_drops == [
        f"cycle {FAULT + skew}: core1 halt_drain set in the escalation halt {skew} cycles after "
        f"the fault pair rose, with core0's clear {skew} cycles earlier"]


@pytest.mark.parametrize("skew", [1, 4])
def test_trailing_drain_never_falls(skew):
    monitor = run(skew, trail_drain_end=CYCLES + 1)
    assert len(monitor.escalation.halt_drops) == 5
    assert monitor.escalation.halt_drops[0].startswith(f"cycle {FAULT + skew}: core1 halt_drain")


def test_leading_drain_late():
    """The leading core's halt_drain must be clear from the fault pair's
    rise, and the trailing core may not follow a late fall."""
    monitor = run(2, lead_drain_end=FAULT + 1)
    assert monitor.escalation.halt_drops == [
        f"cycle {FAULT}: core0 halt_drain set in the escalation halt"]


def test_trailing_drain_falls_early():
    """A trailing fall before SKEW cycles is left to the skew rule, which
    reports it while the monitor is armed."""
    monitor = run(3, trail_drain_end=FAULT + 2, armed=True)
    assert monitor.escalation.halt_drops == []
    assert len(monitor.errors) == 1
    assert monitor.errors[0].startswith(f"cycle {FAULT + 2}: core1 inputs differ")
    assert "halt_drain lead 0x1 trail 0x0" in monitor.errors[0]


def test_halts_rise_together():
    """A draining halt that rose on both cores in one cycle, as in a
    lockstep entry from split mode, still lets the trailing halt_drain
    fall SKEW cycles after the leading core's, and no later."""
    assert run(2, trail_halt=HALT).escalation.halt_drops == []
    drops = run(2, trail_halt=HALT, trail_drain_end=FAULT + 3).escalation.halt_drops
    assert drops == [f"cycle {FAULT + 2}: core1 halt_drain set in the escalation halt 2 cycles "
                     f"after the fault pair rose, with core0's clear 2 cycles earlier"]


# -----------------------------------------------------------------------------
# Escalation without a draining halt
# -----------------------------------------------------------------------------


def test_drain_without_draining_halt():
    """With no draining halt before the escalation, a trailing halt_drain
    is wrong in any cycle."""
    dut = Ports()
    monitor = LockstepMonitor(dut, 2)
    monitor._handles()
    for cycle in range(1, CYCLES + 1):
        dut.core0_restore_o.value = kt.RESTORE.pack(halt_req=int(cycle > FAULT))
        dut.core1_restore_o.value = kt.RESTORE.pack(halt_req=int(cycle > FAULT + 2),
                                                    halt_drain=int(cycle == FAULT + 3))
        dut.fault_o.value = Logic(FAULT_ESCALATED if cycle >= FAULT else FAULT_HEALTHY)
        monitor.sample()
    assert monitor.escalation.halt_drops == [
        f"cycle {FAULT + 3}: core1 halt_drain set in the escalation halt 3 cycles after the "
        f"fault pair rose, with core0's clear 2 cycles earlier"]


def test_resume_after_escalation():
    """Each cycle of a resume is reported, up to five."""
    drops = run(2, trail_fall=FAULT + 6).escalation.halt_drops
    assert drops == [f"cycle {cycle}: core1 halt_req fell after escalation"
                     for cycle in range(FAULT + 6, FAULT + 11)]
