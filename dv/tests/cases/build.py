#!/usr/bin/env python3
# =============================================================================
# build.py
# Builds the test programs and their Spike traces
# =============================================================================

import argparse
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2]))

from tb import spike_trace  # noqa: E402


def main() -> int:
    parser = argparse.ArgumentParser(description="Compile test programs and run Spike on them")
    parser.add_argument("names", nargs="*", help="programs to build, all when empty")
    parser.add_argument("--out", help="output folder, build/programs by default")
    parser.add_argument("--random", nargs="+", type=int, default=[], metavar="SEED",
                        help="also generate and build the random programs of these seeds")
    args = parser.parse_args()

    names = list(args.names)
    if args.random:
        import gen_random
        names += [gen_random.write_program(seed) for seed in args.random]

    failed = 0
    for name in names or spike_trace.PROGRAMS:
        try:
            elf, trace = spike_trace.build_program(name, out_dir=args.out)
        except (spike_trace.ProgramError, spike_trace.ToolError, spike_trace.TraceError) as error:
            print(f"{name:12} FAIL {error}")
            failed += 1
            continue
        stores = len(trace.stores())
        print(f"{name:12} pass {len(trace):6} steps {stores:5} stores  {elf}")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
