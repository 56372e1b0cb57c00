# =============================================================================
# test_reg_checks.py
# Register model after write errors in each mode
# =============================================================================

import sys
from pathlib import Path

import pytest

REPO = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(REPO / "dv"))

from tb.ref_model import (CTRL_ERR_CLR, ERR_BUS_WRITE, ERR_INFO_VALID,  # noqa: E402
                          REG_BY_NAME, REG_CTRL, RegModel)

ERR_INFO = REG_BY_NAME["ERR_INFO"].offset
BUS_ERR_ADDR_HI = REG_BY_NAME["BUS_ERR_ADDR_HI"].offset
AWADDR = 0xA5_1234_5678
SOURCE_SHIFT = 12
SOURCE_MASK = 0xF << SOURCE_SHIFT
SOURCE_STORE_BUFFER = 4
SOURCE_BUS = 6


def source(info):
    return (info & SOURCE_MASK) >> SOURCE_SHIFT


@pytest.mark.parametrize("lockstep, unit", [(False, SOURCE_BUS), (True, SOURCE_STORE_BUFFER)])
def test_write_error_source(lockstep, unit):
    """The bus logs a split-mode write error and the store buffer a
    lockstep one."""
    model = RegModel()
    model.write_error(AWADDR, lockstep=lockstep)
    assert model.err_info & ~SOURCE_MASK == ERR_INFO_VALID | ERR_BUS_WRITE
    assert source(model.err_info) == unit


def test_split_write_error_reads():
    """ERR_INFO and BUS_ERR_ADDR_HI carry epoch 0 in split mode."""
    model = RegModel()
    model.write_error(AWADDR)
    assert model.read(ERR_INFO) == (ERR_INFO_VALID | ERR_BUS_WRITE | SOURCE_BUS << SOURCE_SHIFT,
                                    False)
    assert model.read(BUS_ERR_ADDR_HI) == (AWADDR >> 32, False)


def test_lockstep_epoch_unknown():
    """The model has no epoch for a lockstep write error, so it gives no
    value for the registers that carry one, until ERR_CLR."""
    model = RegModel()
    model.write_error(AWADDR, lockstep=True)
    assert model.read(ERR_INFO) == (None, False)
    assert model.read(BUS_ERR_ADDR_HI) == (None, False)
    model.write(REG_CTRL, CTRL_ERR_CLR)
    assert model.read(ERR_INFO) == (0, False)

