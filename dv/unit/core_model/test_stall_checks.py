# =============================================================================
# test_stall_checks.py
# Stall cause check against a wrong full-buffer split
# =============================================================================

import sys
from pathlib import Path

import pytest

REPO = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(REPO / "dv"))

from tb.ref_model import (CTRL_START, MODE_DETECT, REG_CNT_STALL0, REG_CTRL,  # noqa: E402
                          REG_MODE, REG_STATUS, STALL_BUS, STALL_CAUSES, STALL_SB_FULL,
                          STATUS_RUNNING, PortSample, StallModel)

SB_ENTRIES = 4
STORE_ID = 0
ATOMIC_ID = 8
DOP_STORE = 1
HELD_CYCLES = 3


def apb(write, addr, data=0):
    sample = PortSample(apb_done=1, apb_write=write, apb_addr=addr)
    if write:
        sample.apb_wdata = data
    else:
        sample.apb_rdata = data
    return sample


def store(ready):
    return PortSample(dreq_valid=1, dreq_ready=ready, dreq_op=DOP_STORE, dreq_addr=0x1000)


def held_on_aw(ident):
    sample = store(0)
    sample.aw_valid, sample.aw_ready, sample.aw_id = 1, 0, ident
    return sample


def run(held, counters, before=(), idle=HELD_CYCLES):
    """Mode 1 with the buffer full, the before samples, HELD_CYCLES stall
    cycles of the held sample and then idle ones with the drain idle, and
    the counters read back as given. Returns the model's errors."""
    model = StallModel(sb_entries=SB_ENTRIES)
    samples = [PortSample(rst_n=0), PortSample(), apb(1, REG_MODE, MODE_DETECT),
               apb(1, REG_CTRL, CTRL_START), PortSample(), PortSample(), PortSample(),
               apb(0, REG_STATUS, MODE_DETECT | STATUS_RUNNING)]
    samples += [PortSample() for _ in range(10)]

    # Fill the buffer and the two-entry queue
    samples += [store(1) for _ in range(SB_ENTRIES + 2)]
    samples += list(before)
    samples += [held() for _ in range(HELD_CYCLES)]
    samples += [store(0) for _ in range(idle)]
    samples += [PortSample() for _ in range(10)]
    samples += [apb(0, REG_CNT_STALL0 + 4 * k, value) for k, value in enumerate(counters)]
    for sample in samples:
        model.sample(sample)
    assert model.checks, "the counter reads were not checked"
    return model.errors


def split(sb_full, bus):
    values = [0] * len(STALL_CAUSES)
    values[STALL_SB_FULL] = sb_full
    values[STALL_BUS] = bus
    return values


def test_split_by_the_drain():
    """AW held on a store is cause 6 and an idle drain cause 0."""
    assert run(lambda: held_on_aw(STORE_ID), split(HELD_CYCLES, HELD_CYCLES)) == []


@pytest.mark.parametrize("sb_full, bus", [(2 * HELD_CYCLES, 0), (0, 2 * HELD_CYCLES),
                                          (HELD_CYCLES + 1, HELD_CYCLES - 1),
                                          (HELD_CYCLES - 1, HELD_CYCLES + 1)])
def test_wrong_split_fails(sb_full, bus):
    errors = run(lambda: held_on_aw(STORE_ID), split(sb_full, bus))
    assert len(errors) == 1 and "may fall" in errors[0], errors


def test_held_write_data():
    """W held on a beat of a store burst whose AW has been taken is cause 6."""
    def held():
        sample = store(0)
        sample.w_valid, sample.w_ready = 1, 0
        return sample

    burst = [PortSample(aw_valid=1, aw_ready=1, aw_id=STORE_ID, aw_len=1)]
    assert run(held, split(0, HELD_CYCLES), before=burst, idle=0) == []
    assert run(held, split(HELD_CYCLES, 0), before=burst, idle=0) != []


def test_atomic_on_aw_is_either():
    """AW held on an atomic leaves the cycle to cause 0 or 6."""
    for sb_full in range(HELD_CYCLES + 1):
        counters = split(HELD_CYCLES + sb_full, HELD_CYCLES - sb_full)
        assert run(lambda: held_on_aw(ATOMIC_ID), counters) == [], sb_full
