#!/usr/bin/env python3
# =============================================================================
# cut.py
# Black-box instances cut out of a netlist
# =============================================================================

import json
import os
import re
import subprocess
import sys
import tempfile
from pathlib import Path

USAGE = "usage: cut.py <netlist> <cut netlist> <module> [<module> ...]"

# House style names every port _i or _ni, _o or _no
INPUT = re.compile(r"_n?i$")
OUTPUT = re.compile(r"_n?o$")


def yosys(script):
    subprocess.run([os.environ.get("YOSYS_EXE", "yosys"), "-q", "-p", script], check=True)


def port_name(cell, pin, taken):
    name = re.sub(r"[^A-Za-z0-9_]", "_", f"{cell}_{pin}")
    while name in taken:
        name += "_"
    return name


def direction(cell, pin):
    if INPUT.search(pin):
        return "input"
    if OUTPUT.search(pin):
        return "output"
    sys.exit(f"cut.py: pin {pin} of {cell} is named neither _i nor _o")


# -----------------------------------------------------------------------------
# Cut
# -----------------------------------------------------------------------------


def cut(module, types):
    cells = module["cells"]
    ports = module["ports"]
    parts = {name: cell for name, cell in cells.items() if cell["type"] in types}
    if not parts:
        sys.exit(f"cut.py: no instance of {' '.join(sorted(types))}")
    for name in parts:
        del cells[name]

    # Bits the remaining cells connect to
    kept = {bit for cell in cells.values() for bits in cell["connections"].values()
            for bit in bits if isinstance(bit, int)}
    driven_by_port = {bit for port in ports.values() if port["direction"] == "input"
                      for bit in port["bits"]}
    output_bits = {bit for port in ports.values() if port["direction"] == "output"
                   for bit in port["bits"]}
    part_driven = {bit for name, cell in parts.items()
                   for pin, bits in cell["connections"].items()
                   if direction(name, pin) == "output" for bit in bits}

    # A part output read by the remaining logic becomes an input, and a bit of
    # that logic read by a part becomes an output. Nets between parts, or
    # between a part and a port, stay outside the layout.
    new_ports = {}
    exposed = set()
    for name, cell in sorted(parts.items()):
        for pin, bits in sorted(cell["connections"].items()):
            side = direction(name, pin)
            if side == "output":
                chosen = [bit for bit in bits if isinstance(bit, int) and bit in kept]
            else:
                chosen = [bit for bit in bits if isinstance(bit, int) and bit in kept
                          and bit not in part_driven | driven_by_port | output_bits]
            chosen = [bit for bit in dict.fromkeys(chosen) if bit not in exposed]
            if chosen:
                exposed.update(chosen)
                new_ports[port_name(name, pin, set(ports) | set(new_ports))] = {
                    "direction": "input" if side == "output" else "output", "bits": chosen}

    # Output bits driven by a part are left open, and ports left without a
    # connection to the remaining logic are removed.
    fresh = iter(range(max(kept | driven_by_port | output_bits | part_driven | {0}) + 1,
                       sys.maxsize))
    for name, port in ports.items():
        if port["direction"] == "output":
            port["bits"] = [next(fresh) if bit in part_driven else bit for bit in port["bits"]]
            if name in module["netnames"]:
                module["netnames"][name]["bits"] = port["bits"]
    removed = [name for name, port in ports.items()
               if not any(bit in kept for bit in port["bits"])]
    for name in removed:
        del ports[name]
    ports.update(new_ports)

    inputs = sum(len(p["bits"]) for p in new_ports.values() if p["direction"] == "input")
    outputs = sum(len(p["bits"]) for p in new_ports.values() if p["direction"] == "output")
    total = sum(len(p["bits"]) for p in ports.values())
    print(f"cut.py: {len(parts)} instances cut, {inputs} input and {outputs} output bits "
          f"added, {len(removed)} ports removed, {total} port bits")


def main(argv):
    if len(argv) < 4:
        print(USAGE, file=sys.stderr)
        return 2
    source, target, types = Path(argv[1]), Path(argv[2]), set(argv[3:])

    with tempfile.TemporaryDirectory() as work:
        netlist = Path(work) / "netlist.json"
        yosys(f"read_verilog {source}; write_json {netlist}")
        design = json.loads(netlist.read_text())
        modules = design["modules"]
        if len(modules) != 1:
            sys.exit(f"cut.py: {source} holds {len(modules)} modules, not one")
        cut(next(iter(modules.values())), types)
        netlist.write_text(json.dumps(design))
        yosys(f"read_json {netlist}; opt_clean -purge; write_verilog -noattr {target}")
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv))
