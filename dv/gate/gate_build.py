# =============================================================================
# gate_build.py
# Simulation builds of the synthesized netlist
# =============================================================================

import gzip
import os
import subprocess
import sys
from pathlib import Path

import cocotb_tools.runner
from cocotb_tools.runner import Icarus, Verilator, VerilatorControlFile

REPO = Path(__file__).resolve().parents[2]
for path in (REPO, REPO / "dv" / "top"):
    if str(path) not in sys.path:
        sys.path.insert(0, str(path))

import top_build  # noqa: E402

TOP = "kun_dcls_top"
BUILD_DIR = REPO / "build" / "gate"
DEFAULT_NETLIST = REPO / "build" / "synth" / "results" / "asap7" / TOP / "base" / "1_2_yosys.v"
MACRO_MODELS = [REPO / "rtl" / "lib" / "macros" / name
                for name in ("fakeram7_128x64.sv", "fakeram7_256x32.sv")]
ICG_MODEL = Path(__file__).resolve().parent / "kun_gate_icg.v"

# ASAP7 RVT cells at the typical corner. The function of a cell is the same
# at every corner.
LIBERTY_FILES = (
    "asap7sc7p5t_AO_RVT_TT_nldm_211120.lib.gz",
    "asap7sc7p5t_INVBUF_RVT_TT_nldm_220122.lib.gz",
    "asap7sc7p5t_OA_RVT_TT_nldm_211120.lib.gz",
    "asap7sc7p5t_SIMPLE_RVT_TT_nldm_211120.lib.gz",
    "asap7sc7p5t_SEQ_RVT_TT_nldm_220123.lib",
)
STDCELL_MODELS = (
    "asap7sc7p5t_AO_RVT_TT_201020.v",
    "asap7sc7p5t_INVBUF_RVT_TT_201020.v",
    "asap7sc7p5t_OA_RVT_TT_201020.v",
    "asap7sc7p5t_SEQ_RVT_TT_220101.v",
    "asap7sc7p5t_SIMPLE_RVT_TT_201020.v",
)

# Verilator settings of the top-level build, without --public-flat-rw, which
# would keep every net of the flat netlist. Only the ports are made public.
VERILATOR_ARGS = list(top_build.BUILD_ARGS)


# -----------------------------------------------------------------------------
# Inputs
# -----------------------------------------------------------------------------


def flow_home():
    home = os.environ.get("FLOW_HOME")
    if not home or not Path(home, "platforms", "asap7").is_dir():
        raise RuntimeError(f"FLOW_HOME ({home!r}) does not hold the ASAP7 platform")
    return Path(home)


def netlist():
    path = Path(os.environ.get("KUN_GATE_NETLIST") or DEFAULT_NETLIST)
    if not path.is_file():
        raise RuntimeError(f"no netlist at {path}; run make synth first or give NETLIST")
    return path


def sizes():
    """Top-level sizes of the netlist, from KUN_GATE_SIZES (NAME=VALUE ...)."""
    text = os.environ.get("KUN_GATE_SIZES", "")
    values = {}
    for item in text.split():
        name, separator, value = item.partition("=")
        if not separator or not value.isdigit():
            raise ValueError(f"size {item!r} is not NAME=VALUE")
        values[name] = int(value)
    return values


def liberty_models(directory):
    """Verilog models of the cells, made by Yosys from the Liberty functions.
    The clock gates are described by state tables, which Yosys skips, so
    kun_gate_icg.v stands in for them."""
    target = directory / "asap7_cells.v"
    if target.exists():
        return target
    library = flow_home() / "platforms" / "asap7" / "lib" / "NLDM"
    commands = []
    for name in LIBERTY_FILES:
        source = library / name
        text = gzip.decompress(source.read_bytes()) if name.endswith(".gz") else source.read_bytes()
        plain = directory / name.removesuffix(".gz")
        plain.write_bytes(text)
        commands.append(f"read_liberty -ignore_miss_func {plain}")
    commands.append(f"write_verilog -noattr {target}.tmp")
    subprocess.run(["yosys", "-q", "-l", str(directory / "liberty.log"), "-p",
                    "; ".join(commands)], check=True)
    Path(f"{target}.tmp").rename(target)
    return target


# -----------------------------------------------------------------------------
# Builds
# -----------------------------------------------------------------------------


class PortVerilator(Verilator):
    def _build_command(self):
        commands = super()._build_command()
        commands[0] = [arg for arg in commands[0] if arg != "--public-flat-rw"]
        return commands


def build_verilator(jobs=3):
    directory = BUILD_DIR / "verilator"
    directory.mkdir(parents=True, exist_ok=True)
    ports = directory / "ports.vlt"
    ports.write_text("`verilator_config\n" + "".join(
        f'public_flat_rw -module "{TOP}" -var "*{suffix}"\n' for suffix in ("_i", "_ni", "_o")))
    cocotb_tools.runner.MAX_PARALLEL_BUILD_JOBS = jobs
    runner = PortVerilator()
    runner.build(
        sources=[liberty_models(directory), ICG_MODEL, VerilatorControlFile(ports),
                 *MACRO_MODELS, netlist()],
        includes=[REPO / "rtl" / "lib"],
        hdl_toplevel=TOP,
        build_args=VERILATOR_ARGS,
        build_dir=directory,
        timescale=("1ns", "1ps"),
        log_file=directory / "build.log",
        always=True,
    )
    return runner, directory


def build_icarus(name="icarus"):
    """The PDK's own cell models, whose tables keep X where a flop or gate
    cannot resolve it."""
    directory = BUILD_DIR / name
    directory.mkdir(parents=True, exist_ok=True)
    cells = flow_home() / "platforms" / "asap7" / "verilog" / "stdcell"
    runner = Icarus()
    runner.build(
        sources=[*(cells / name for name in STDCELL_MODELS), *MACRO_MODELS, netlist()],
        includes=[REPO / "rtl" / "lib"],
        defines={"SYNTHESIS": 1},
        hdl_toplevel=TOP,
        build_dir=directory,
        timescale=("1ns", "1ps"),
        log_file=directory / "build.log",
        always=True,
    )
    return runner, directory
