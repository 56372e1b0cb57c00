# =============================================================================
# cocotb_gate_reset.py
# Known control outputs of the netlist after reset
# =============================================================================

import cocotb
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge

from dv.tb import kun_types as kt
from dv.tb.env import RESET_CYCLES, drive_inputs_idle, release_reset, start_in_reset

CHECK_CYCLES = 200

AXI_INPUTS = {
    "f": ("arready_i", "rid_i", "rdata_i", "rresp_i", "rlast_i", "rvalid_i"),
    "d": ("awready_i", "wready_i", "bid_i", "bresp_i", "bvalid_i", "arready_i", "rid_i",
          "rdata_i", "rresp_i", "rlast_i", "rvalid_i"),
}
AXI_CONTROL = {
    "f": ("arvalid_o", "rready_o"),
    "d": ("awvalid_o", "wvalid_o", "bready_o", "arvalid_o", "rready_o"),
}
APB_INPUTS = ("psel_i", "penable_i", "pwrite_i", "paddr_i", "pwdata_i", "pstrb_i", "pprot_i")


def control_bits(dut):
    """(name, handle, bit) of every control output, the bit counted from the
    least significant end of the port."""
    bits = [("fault_o[1]", dut.fault_o, 1), ("fault_o[0]", dut.fault_o, 0),
            ("s_apb_pready_o", dut.s_apb_pready_o, 0)]
    restore_flags = ["halt_req", "halt_drain", "pc_load", "inv_req"]
    rwr_step = kt.RWR.width
    wr_low, _ = kt.RESTORE.offset("wr")
    valid_low, _ = kt.RWR.offset("valid")
    for core in range(2):
        prefix = f"core{core}_"
        restore = getattr(dut, prefix + "restore_o")
        for flag in restore_flags:
            bits.append((f"{prefix}restore_o.{flag}", restore, kt.RESTORE.offset(flag)[0]))
        for lane in range(kt.NUM_LANES):
            bits.append((f"{prefix}restore_o.wr[{lane}].valid", restore,
                         wr_low + lane * rwr_step + valid_low))
        for name, layout in (("drsp_o", kt.DRSP), ("frsp_o", kt.FRSP)):
            bits.append((f"{prefix}{name}.valid", getattr(dut, prefix + name),
                         layout.offset("valid")[0]))
        for name in ("dreq_ready_o", "freq_ready_o"):
            bits.append((prefix + name, getattr(dut, prefix + name), 0))
        for line in range(kt.CORE_IRQ_W):
            bits.append((f"{prefix}irq_o[{line}]", getattr(dut, prefix + "irq_o"), line))
    for master in ("m0", "m1"):
        for kind, names in AXI_CONTROL.items():
            for name in names:
                port = f"{master}{kind}_axi_{name}"
                bits.append((port, getattr(dut, port), 0))
    return bits


def drive_bus_idle(dut):
    for master in ("m0", "m1"):
        for kind, names in AXI_INPUTS.items():
            for name in names:
                getattr(dut, f"{master}{kind}_axi_{name}").value = 0
    for name in APB_INPUTS:
        getattr(dut, f"s_apb_{name}").value = 0


def unknown(bits):
    """Names of the bits that read X or Z."""
    names = []
    for name, handle, bit in bits:
        text = str(handle.value)
        if text[len(text) - 1 - bit] not in "01":
            names.append(f"{name}={text[len(text) - 1 - bit]}")
    return names


@cocotb.test()
async def control_known_after_reset(dut):
    """Every flop starts at X. With the inputs idle and reset held, then
    released, every control output must read 0 or 1 in the last cycle of
    reset and in each of the CHECK_CYCLES cycles after it."""
    drive_inputs_idle(dut)
    drive_bus_idle(dut)
    bits = control_bits(dut)
    await start_in_reset(dut)

    await ClockCycles(dut.clk_i, RESET_CYCLES)
    await ReadOnly()
    failures = [f"in reset: {', '.join(names)}" for names in [unknown(bits)] if names]

    await release_reset(dut)
    first_seen = {}
    for cycle in range(CHECK_CYCLES):
        await ReadOnly()
        for name in unknown(bits):
            first_seen.setdefault(name.split("=")[0], (cycle, name))
        await RisingEdge(dut.clk_i)
    failures += [f"cycle {cycle} after reset: {name}"
                 for cycle, name in sorted(first_seen.values())]

    dut._log.info(f"{len(bits)} control bits checked in the last reset cycle and "
                  f"{CHECK_CYCLES} cycles after reset, {len(first_seen)} ever unknown")
    assert not failures, "unknown control outputs:\n" + "\n".join(failures)
