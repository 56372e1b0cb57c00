# =============================================================================
# test_drain_reset.py
# Registers of the drain that hold state without a reset
# =============================================================================

import json
import subprocess
from pathlib import Path

REPO = Path(__file__).resolve().parents[3]
BUILD = REPO / "build" / "store_buffer_reset"

SOURCES = [
    "rtl/pkg/kun_pkg.sv",
    "rtl/lib/kun_ecc_pkg.sv",
    "rtl/pkg/kun_sb_pkg.sv",
    "rtl/lib/kun_sb_lane_dec.sv",
    "rtl/lib/kun_sb_addr_dec.sv",
    "rtl/lib/kun_fifo.sv",
    "rtl/store_buffer/kun_sb_drain.sv",
]

# Flop cells that Yosys gives a register without a reset
UNRESET = {"$dff", "$dffe"}

# Queue storage, written before it is read and read only where the reset
# count of its queue says it was written
STORAGE = {"hq_mem_q", "u_beat.mem_q", "u_length.mem_q", "u_outstanding.mem_q"}


def netlist():
    """The drain at eight entries after process and flatten, as Yosys JSON."""
    BUILD.mkdir(parents=True, exist_ok=True)
    target = BUILD / "drain.json"
    script = (f"read_slang --top kun_sb_drain -G DEPTH=8 -G AXI_OUTSTANDING=4 "
              f"-I {REPO / 'rtl/lib'} {' '.join(str(REPO / name) for name in SOURCES)}; "
              f"proc; flatten; opt_clean; write_json {target}")
    subprocess.run(["yosys", "-q", "-l", str(BUILD / "yosys.log"), "-p", script], check=True)
    return json.loads(target.read_text())["modules"]["kun_sb_drain"]


def held_unreset(module):
    """Names of the registers without a reset whose next value depends on
    their own value, which therefore keep whatever they started with."""
    names = {}
    for name, net in module["netnames"].items():
        if not net.get("hide_name"):
            for bit in net["bits"]:
                names.setdefault(bit, name)

    # Each bit's driver among the logic cells; flops end the cone
    drivers = {}
    flops = []
    for cell in module["cells"].values():
        outputs = [port for port, way in cell["port_directions"].items() if way == "output"]
        if "dff" in cell["type"]:
            flops.append(cell)
            continue
        inputs = [bit for port, way in cell["port_directions"].items() if way == "input"
                  for bit in cell["connections"][port] if isinstance(bit, int)]
        for port in outputs:
            for bit in cell["connections"][port]:
                drivers[bit] = inputs

    found = set()
    for cell in flops:
        if cell["type"] not in UNRESET:
            continue
        own = {bit for bit in cell["connections"]["Q"] if isinstance(bit, int)}
        stack = [bit for port in ("D", "EN") for bit in cell["connections"].get(port, [])
                 if isinstance(bit, int)]
        seen = set()
        while stack:
            bit = stack.pop()
            if bit in seen:
                continue
            seen.add(bit)
            if bit in own:
                found.add(names.get(next(iter(own)), "?"))
                break
            stack += drivers.get(bit, [])
    return found


def test_drain_state_reset():
    extra = held_unreset(netlist()) - STORAGE
    assert not extra, f"registers that hold state without a reset: {sorted(extra)}"
