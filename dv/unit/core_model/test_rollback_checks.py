# =============================================================================
# test_rollback_checks.py
# Rollback monitor, store invariants and counter mirrors
# =============================================================================

import sys
from pathlib import Path
from types import SimpleNamespace

REPO = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(REPO / "dv"))

from tb import kun_types as kt  # noqa: E402
from tb import rollback as rb  # noqa: E402
from tb.ref_model import instret_mirror, mcycle_written, restore_state  # noqa: E402

# -----------------------------------------------------------------------------
# Counter mirrors
# -----------------------------------------------------------------------------


def record(dest=kt.DEST_NONE, idx=0, wdata=0, trap=0, last=1):
    return SimpleNamespace(dest=dest, dest_idx=idx, wdata=wdata, trap=trap, last=last)


def step(index, records, trap=None):
    return SimpleNamespace(index=index, records=records, trap=trap)


def test_instret_mirror():
    """Traps do not count, a write to minstret loads the mirror without its
    own increment, and counting starts at zero at the entry step."""
    trap = SimpleNamespace(intr=0, code=11, tval=0)
    steps = [
        step(0, [record(kt.DEST_INT, 5, 1)]),
        step(1, [record(kt.DEST_CSR, 0x341, 4, trap=1), record(kt.DEST_CSR, 0x300, 0, trap=1)], trap),
        step(2, [record()]),
        step(3, [record(kt.DEST_INT, 6, 0), record(kt.DEST_CSR, kt.CSR_MINSTRET, 100)]),
        step(4, [record()]),
        step(5, [record(kt.DEST_CSR, kt.CSR_MCYCLE, 7)]),
    ]
    trace = SimpleNamespace(steps=steps)
    assert instret_mirror(trace) == [0, 1, 1, 2, 100, 101, 102]
    assert instret_mirror(trace, 2) == [None, None, 0, 1, 100, 101, 102]
    assert mcycle_written(trace, 0, 6) == [5]
    assert mcycle_written(trace, 0, 5) == []


def test_restore_state_leaves_mcycle_out():
    trace = SimpleNamespace(state_at=lambda index: {(kt.DEST_INT, 1): 3, (kt.DEST_CSR, kt.CSR_MINSTRET): 9,
                                                    (kt.DEST_CSR, kt.CSR_MCYCLE): 9})
    state = restore_state(trace, 2, [0, 1, 2])
    assert state == {(kt.DEST_INT, 1): 3, (kt.DEST_CSR, kt.CSR_MINSTRET): 2}


# -----------------------------------------------------------------------------
# Monitor on scripted ports
# -----------------------------------------------------------------------------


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


def run_script(script, cycles, skew=2):
    """script(cycle, dut) sets the port values of each cycle before the
    monitor samples them."""
    dut = Ports()
    monitor = rb.RollbackMonitor(dut, skew)
    monitor.time = lambda: monitor.cycle * 1000
    monitor._handles()
    for cycle in range(1, cycles + 1):
        for name in list(vars(dut)):
            if name.endswith(("valid_o", "valid_i", "last_i", "ready_i", "ready_o", "inv_ack_i")):
                getattr(dut, name).value = 0
        script(cycle, dut)
        monitor.sample()
    return monitor


ATOMIC = 0b1000


def rollback_script(skew=2, trail_pc=0x8000_0100, new_read=None, read_id=ATOMIC, trail_halt=None,
                    response=None):
    def script(cycle, dut):
        def restore(core, halt, **fields):
            getattr(dut, f"core{core}_restore_o").value = kt.RESTORE.pack(halt_req=halt, **fields)

        lead_halt = 10 <= cycle < 52
        trail_start = trail_halt if trail_halt is not None else 10 + skew
        restore(0, int(lead_halt), **_events(cycle, 0x8000_0100))
        restore(1, int(trail_start <= cycle < 52 + skew), **_events(cycle, trail_pc))
        if cycle == 5:
            dut.m0f_axi_arvalid_o.value = 1
            dut.m0f_axi_arready_i.value = 1
        if cycle == 30:
            dut.m0f_axi_rvalid_i.value = 1
            dut.m0f_axi_rready_o.value = 1
            dut.m0f_axi_rlast_i.value = 1
        if cycle == new_read:
            dut.m0d_axi_arvalid_o.value = 1
            dut.m0d_axi_arid_o.value = read_id
        if cycle == response:
            dut.core1_drsp_o.value = kt.DRSP.pack(valid=1, id=1)
        if cycle == 45:
            dut.core0_inv_ack_i.value = 1
            dut.core1_inv_ack_i.value = 1
        if cycle == 53:
            dut.core0_freq_valid_i.value = 1
            dut.core0_freq_i.value = kt.FREQ.pack(id=0, addr=0x8000_0100)
    return script


def _events(cycle, pc):
    if 40 <= cycle < 44:
        return {"inv_req": int(cycle == 41), "wr": [{"valid": 1, "dest": 1, "idx": cycle, "data": 5}, {}]}
    if cycle == 44:
        return {"pc_load": 1, "pc": pc}
    return {}


def test_monitor_latency():
    """Detection is the cycle before halt_req, and the 20 cycles after the
    halt in which the fetch read is owed are not counted."""
    monitor = run_script(rollback_script(), 60)
    assert monitor.errors_after() == [], monitor.errors_after()
    rollback = monitor.rollbacks[0]
    assert (rollback.halt_cycle, rollback.trail_halt_cycle) == (10, 12)
    assert rollback.axi_wait == 20
    assert rollback.resume_cycles == [52, 54]
    assert rollback.latency == 53 - 9 - 20
    assert monitor.latencies() == [24]


def test_monitor_errors():
    monitor = run_script(rollback_script(trail_pc=0x8000_0200), 60)
    assert any("restore traffic event" in error for error in monitor.errors_after())
    monitor = run_script(rollback_script(new_read=20), 60)
    assert any("new m0d read" in error for error in monitor.errors_after())
    monitor = run_script(rollback_script(new_read=20, read_id=2), 60)
    assert any("new m0d read" in error for error in monitor.errors_after())
    monitor = run_script(rollback_script(trail_halt=11), 60)
    assert any("core1 halt_req rose 1 cycles" in error for error in monitor.errors)
    monitor = run_script(rollback_script(response=11), 60)
    assert any("drsp_o valid to core1" in error for error in monitor.errors_after())


def test_monitor_limit():
    def slow(cycle, dut):
        script = rollback_script()
        script(cycle, dut)
        if cycle == 53:
            dut.core0_freq_valid_i.value = 0
        if cycle == 300:
            dut.core0_freq_valid_i.value = 1
            dut.core0_freq_i.value = kt.FREQ.pack(id=0, addr=0x8000_0100)
    monitor = run_script(slow, 310)
    assert any("more than 200" in error for error in monitor.latency_errors())


# -----------------------------------------------------------------------------
# Store invariants and targets
# -----------------------------------------------------------------------------

STORES = [(10, 0x100, 8, 1), (20, 0x108, 8, 2), (30, 0x110, 8, 3)]


def models(lead, trail):
    return [SimpleNamespace(store_log=lead), SimpleNamespace(store_log=trail)]


def test_store_invariants_hold():
    monitor = SimpleNamespace(aw_stores=[(50, 500), (60, 600), (90, 900)], cycle_at=lambda time: time // 10)
    lead = [(100, 10), (200, 20), (300, 30), (700, 30)]
    trail = [(120, 10), (220, 20), (320, 30), (720, 30)]
    observed = [store[1:] for store in STORES]
    assert rb.store_errors(STORES, monitor, models(lead, trail), observed, True) == []


def test_store_invariants_broken():
    observed = [store[1:] for store in STORES]
    lead = [(100, 10), (200, 20), (300, 30)]
    trail = [(120, 10), (220, 20), (320, 30)]

    early = SimpleNamespace(aw_stores=[(5, 50), (60, 600), (90, 900)], cycle_at=lambda time: time // 10)
    errors = rb.store_errors(STORES, early, models(lead, trail), observed, True)
    assert any("before the trailing core presented it" in error for error in errors)

    again = SimpleNamespace(aw_stores=[(50, 500), (60, 600), (90, 900)], cycle_at=lambda time: time // 10)
    errors = rb.store_errors(STORES, again, models(lead + [(650, 20)], trail), observed, True)
    assert any("presented again by core0" in error for error in errors)

    twice = observed[:2] + observed[1:2]
    errors = rb.store_errors(STORES, again, models(lead, trail), twice, True)
    assert any("write 2 expected" in error for error in errors)

    errors = rb.store_errors(STORES, again, models(lead, trail), observed[:2], True)
    assert any("2 of 3 stores written" in error for error in errors)


def test_targets():
    restores = [{"kind": "entry", "position": 0, "halt_position": 0},
                {"kind": "rollback", "position": 40, "halt_position": 60}]
    assert rb.target_errors(restores, 45, [10, 40]) == []
    assert rb.target_errors(restores, 35, [10]) != []
    assert rb.target_errors(restores, 45, [10, 50]) != []
