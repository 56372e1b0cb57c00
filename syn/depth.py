# =============================================================================
# depth.py
# Logic depth of the pipelined bus and store-buffer stages
# =============================================================================
"""Maps each listed module to two-input gates with Yosys and ABC, delay first,
and reports its longest path between flops or ports in gate levels. Exits
non-zero when a module is deeper than its limit."""

import re
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[1]
BUILD = ROOT / "build" / "depth"
GATES = "AND,NAND,OR,NOR,XOR,XNOR,ANDNOT,ORNOT,MUX"
LIMIT = 15

LIB = ["rtl/pkg/kun_pkg.sv", "rtl/lib/kun_ecc_pkg.sv", "rtl/lib/kun_sb_lane_dec.sv",
       "rtl/lib/kun_sb_addr_enc.sv", "rtl/lib/kun_sb_addr_match.sv", "rtl/lib/kun_fifo.sv",
       "rtl/lib/kun_axi_slice.sv"]

MODULES = [
    ("kun_bus_fetch", ["rtl/bus/kun_bus_fetch.sv"]),
    ("kun_sb_wait", ["rtl/store_buffer/kun_sb_wait.sv"]),
    ("kun_sb_lookup", ["rtl/store_buffer/kun_sb_lookup.sv"]),
]


def depth(top, files):
    script = (f"read_slang -DSYNTHESIS --top {top} --unroll-limit=1000000 -I rtl/lib "
              f"{' '.join(LIB + files)}; synth -flatten -top {top} -noabc; "
              f"abc -g {GATES} -script +strash;dch,-f;map,-D,1;; opt_clean; ltp -noff")
    result = subprocess.run(["yosys", "-p", script], cwd=ROOT, capture_output=True, text=True)
    (BUILD / f"{top}.log").write_text(result.stdout + result.stderr)
    found = re.search(r"Longest topological path in \S+ \(length=(\d+)\):\n((?:.*\n)*?)\n",
                      result.stdout)
    if result.returncode != 0 or not found:
        return None, "", ""
    path = found.group(2).strip().splitlines()
    return int(found.group(1)), path[0].split(":", 1)[1].strip(), path[-1].split(":", 1)[1].strip()


def main():
    BUILD.mkdir(parents=True, exist_ok=True)
    failed = 0
    for top, files in MODULES:
        levels, start, end = depth(top, files)
        if levels is None:
            print(f"{top:<16} no result, see {BUILD / (top + '.log')}")
            failed += 1
            continue
        verdict = "ok" if levels <= LIMIT else "over"
        failed += levels > LIMIT
        print(f"{top:<16} {levels:>3} levels  {verdict:<4}  {start} -> {end.split(' (via')[0]}")
    print(f"{len(MODULES) - failed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
