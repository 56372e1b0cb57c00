# =============================================================================
# tb_ingress_release.py
# Compare feeds at a core release
# =============================================================================

import sys
from pathlib import Path

import cocotb

sys.path.insert(0, str(Path(__file__).resolve().parents[2]))
sys.path.insert(0, str(Path(__file__).resolve().parent))
from tb.kun_types import DOP_LOAD, DREQ, FREQ  # noqa: E402
from ingress_model import (  # noqa: E402
    DREQ_CORES,
    FREQ_CORES,
    MODE_DETECT,
    MODE_ROLLBACK,
    make_cfg,
)
from tb_ingress import (  # noqa: E402
    INPUTS,
    SEED,
    Bench,
    accepted_dreqs,
    accepted_freqs,
    core_freq_ready,
    port_transfers,
)

FRESH_CYCLES = 4
HELD_TAG = 0x7F

# -----------------------------------------------------------------------------
# Stimulus
# -----------------------------------------------------------------------------


def request_pair(tag):
    freq = {"id": tag & 3, "addr": 0x8000_0000 + 64 * (tag & 0x1FF)}
    dreq = DREQ.unpack(DREQ.pack({"op": DOP_LOAD, "id": tag & 7, "size": 3,
                                  "addr": 0x8000_4000 + 8 * (tag & 0x1FF), "pc": tag}))
    return freq, dreq


def lead_plan(releases, rollbacks, length):
    """The leading core's fetch and load by cycle. It hands over a fresh
    pair in each of the first cycles after every release, the release
    cycle included, and keeps one pair valid through each rollback halt."""
    plan = [(None, None)] * length
    for release in releases:
        for cycle in range(release, release + FRESH_CYCLES):
            plan[cycle] = request_pair(0x100 + cycle)
    for window in rollbacks:
        for cycle in window:
            plan[cycle] = request_pair(HELD_TAG)
    return plan


def halted(cycle, releases, rollbacks, skew):
    """A core's halt_req as the sequencer gives it, the trailing core's
    SKEW cycles after the leading core's (skew 0 for the leading core)."""
    if cycle - skew < releases[0]:
        return True
    return any(window.start <= cycle - skew < window.stop for window in rollbacks)


# -----------------------------------------------------------------------------
# Checks
# -----------------------------------------------------------------------------


def check_release_feeds(bench, history, skew, releases, what):
    """Every fresh leading request is taken in the cycle it is presented and
    reaches the compare feed SKEW cycles later, and from each release the
    trailing feed carries the same request in the same cycle."""
    fresh = {cycle for release in releases for cycle in range(release, release + FRESH_CYCLES)}
    feeds = (("freq", FREQ, accepted_freqs), ("dreq", DREQ, accepted_dreqs))
    for kind, layout, accepted in feeds:
        taken = {t: req for t, req in accepted(history, 0) if t in fresh}
        missed = sorted(fresh - set(taken))
        if missed:
            bench.error(f"{what} {kind}: fresh leading requests not taken at {missed}")
        expected = [(t + skew, taken[t]) for t in sorted(taken)]
        seen = port_transfers(history, f"cmp_lead_{kind}_valid_o", None,
                              f"cmp_lead_{kind}_o", layout)
        if seen != expected:
            bench.error(f"{what} cmp_lead_{kind}: expected at {[t for t, _ in expected]}, "
                        f"seen at {[t for t, _ in seen]}")

        # One report per release
        bounds = releases[1:] + [len(history)]
        for release, bound in zip(releases, bounds):
            for t in range(release, bound):
                s = history[t]
                lead = s[f"cmp_lead_{kind}_valid_o"]
                trail = s[f"cmp_trail_{kind}_valid_o"]
                if lead != trail or (lead and layout.unpack(s[f"cmp_lead_{kind}_o"])
                                     != layout.unpack(s[f"cmp_trail_{kind}_o"])):
                    bench.error(f"{what} release at {release}, cycle {t}: compare {kind} "
                                f"feeds differ (leading valid {lead}, trailing valid {trail}, "
                                f"halt_ack_i {s['core_halt_ack_i']:02b})")
                    break


# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------


@cocotb.test(timeout_time=200, timeout_unit="us")
async def release_with_late_acknowledge(dut):
    """Both cores acknowledge from a register, so each one's halt_ack_i is
    still high in the cycle after its halt_req falls, in which it hands
    over its first fetch and load. The trailing requests are compared with
    the leading ones at the lockstep start and at the resume after each
    of two rollbacks in mode 2, and the requests held through a rollback
    halt are discarded on both sides."""
    bench = Bench(dut, SEED + 130)
    await bench.start_clocks()
    for mode in (MODE_DETECT, MODE_ROLLBACK):
        for skew in (1, 2, 3, 4):
            bench.inputs = {name: 0 for name in INPUTS}
            bench.inputs.update(cfg_i=make_cfg(mode, skew), mode_i=mode, skew_i=skew,
                                fetch_ready_i=1, ld_ready_i=1, st_ready_i=1, chk_ready_i=1,
                                core_halt_ack_i=3)
            await bench.reset()
            releases = [10]
            rollbacks = []
            if mode == MODE_ROLLBACK:
                rollbacks = [range(30, 60), range(72, 102)]
                releases += [window.stop for window in rollbacks]
            length = releases[-1] + FRESH_CYCLES + 2 * skew + 10
            plan = lead_plan(releases, rollbacks, length)
            flushes = {window.stop - 8 for window in rollbacks}

            for cycle in range(length):
                freq, dreq = plan[cycle]
                trail_freq, trail_dreq = plan[cycle - skew] if cycle >= skew else (None, None)
                # Each core acknowledges from a register, a cycle after its halt_req
                acks = 0
                for core, delay in ((0, 0), (1, skew)):
                    if halted(cycle - 1, releases, rollbacks, delay):
                        acks |= 1 << core
                inputs = bench.inputs
                inputs["core_freq_valid_i"] = (int(freq is not None) |
                                               (int(trail_freq is not None) << 1))
                inputs["core_freq_i"] = FREQ_CORES.pack([freq or 0, trail_freq or 0])
                inputs["core_dreq_valid_i"] = (int(dreq is not None) |
                                               (int(trail_dreq is not None) << 1))
                inputs["core_dreq_i"] = DREQ_CORES.pack([dreq or 0, trail_dreq or 0])
                inputs["rollback_i"] = int(any(cycle in window for window in rollbacks))
                inputs["core_halt_ack_i"] = acks
                inputs["flush_i"] = int(cycle in flushes)
                await bench.step()

            what = f"mode {mode} skew {skew}"
            for release in releases:
                s = bench.history[release + skew]
                if s["core_halt_ack_i"] != 2 or not core_freq_ready(s, 1):
                    bench.error(f"{what}: trailing release at {release + skew} not taken with "
                                f"its acknowledge high (halt_ack_i {s['core_halt_ack_i']:02b})")
            check_release_feeds(bench, bench.history, skew, releases, what)
            compared = sum(s["cmp_trail_freq_valid_o"] for s in bench.history)
            dut._log.info(f"{what}: {compared} trailing fetches compared")
    bench.finish()
