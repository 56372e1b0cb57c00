# =============================================================================
# run_mutants.py
# Draw, apply and run one-line RTL mutants
# =============================================================================
"""Mutant campaign over the RTL units.

  --draw UNIT COUNT   shuffle the unit's RTL lines with shuf and add COUNT rows
                      (half control, half datapath) to mutants.tsv
  --list              print the table
  --ci [--only ID..]  run every row whose unit is enabled in ci_units.txt

Each mutant is applied to a copy of the repository under build/mutants/ and
the row's test is run there. A mutant is killed when that test fails,
including by the testbench's cycle watchdog. A build error or a wall-clock
time-out is not a kill and is reported as an error.
"""

import argparse
import csv
import hashlib
import os
import re
import shutil
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
CI_UNITS = ROOT / "dv" / "mutants" / "ci_units.txt"
WORK = ROOT / "build" / "mutants"
FIELDS = ["id", "unit", "file", "line", "class", "operator", "old", "new", "test", "waiver"]
TIMEOUT_S = 1800

# Relative run time of a row, so that the longest rows start first and do not
# set the end time. An eqy proof outlasts every simulated row.
UNIT_COST = {"store_buffer": 4, "bus": 3, "checkpoint": 3, "ingress": 2, "control": 2, "signature": 2}
EQY_COST = 10

# -----------------------------------------------------------------------------
# Operators, tried in this order on a drawn line
# -----------------------------------------------------------------------------

OPERATORS = [
    ("eq_to_ne", r"==", "!="),
    ("ne_to_eq", r"!=", "=="),
    ("and_to_or", r"&&", "||"),
    ("or_to_and", r"\|\|", "&&"),
    ("lt_to_le", r"(?<![<\-])<(?![<=])", "<="),
    ("gt_to_ge", r"(?<![>\-])>(?![>=])", ">="),
    ("one_to_zero", r"1'b1", "1'b0"),
    ("zero_to_one", r"1'b0", "1'b1"),
    ("plus_to_minus", r"(?<=\s)\+(?=\s)", "-"),
    ("minus_to_plus", r"(?<=\s)-(?=\s)", "+"),
    ("drop_not", r"!(?=[A-Za-z_(])", ""),
    ("bitand_to_or", r"(?<=\s)&(?=\s)", "|"),
    ("bitor_to_and", r"(?<=\s)\|(?=\s)", "&"),
    ("fill_zero_to_one", r"'0\b", "'1"),
]

CONTROL_HINT = re.compile(r"\b(if|case|state|valid|ready|req|ack|busy|full|empty|halt|gate|en)\w*", re.I)
SKIP_LINE = re.compile(r"^\s*(//|`|import|module|endmodule|localparam|parameter|typedef|input|output|\)|\(|$)")


def load_table():
    if not TABLE.exists():
        return []
    with TABLE.open() as handle:
        return list(csv.DictReader(handle, delimiter="\t"))


def save_table(rows):
    with TABLE.open("w", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=FIELDS, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)


def unit_sources(unit):
    return sorted((ROOT / "rtl" / unit).glob("*.sv"))


def mutate(text):
    for name, pattern, replacement in OPERATORS:
        found = re.search(pattern, text)
        if found:
            new = text[: found.start()] + replacement + text[found.end():]
            return name, new
    return None, None


# -----------------------------------------------------------------------------
# Drawing
# -----------------------------------------------------------------------------

def draw(unit, count, test):
    rows = load_table()
    taken = {(row["file"], row["line"]) for row in rows}
    candidates = []
    for path in unit_sources(unit):
        checker = False
        for number, text in enumerate(path.read_text().splitlines(), start=1):
            # Checker-only code under `ifndef SYNTHESIS is not design logic
            if text.strip().startswith("`ifndef SYNTHESIS"):
                checker = True
            elif checker and text.strip().startswith("`endif"):
                checker = False
                continue
            if checker or SKIP_LINE.match(text) or "KUN_ASSERT" in text:
                continue
            candidates.append(f"{path.relative_to(ROOT)}:{number}")
    seed = hashlib.sha256(f"kun-mutants-{unit}".encode()).digest() * 4096
    source = WORK / f"seed_{unit}.bin"
    WORK.mkdir(parents=True, exist_ok=True)
    source.write_bytes(seed)
    shuffled = subprocess.run(["shuf", f"--random-source={source}"], input="\n".join(candidates),
                              capture_output=True, text=True, check=True).stdout.split()
    quota = {"control": (count + 1) // 2, "datapath": count // 2}
    next_id = max([int(row["id"]) for row in rows] + [0]) + 1
    for entry in shuffled:
        if quota["control"] == 0 and quota["datapath"] == 0:
            break
        file_name, number = entry.rsplit(":", 1)
        if (file_name, number) in taken:
            continue
        text = (ROOT / file_name).read_text().splitlines()[int(number) - 1]
        name, new = mutate(text)
        if name is None:
            continue
        kind = "control" if CONTROL_HINT.search(text) else "datapath"
        if quota[kind] == 0:
            continue
        quota[kind] -= 1
        rows.append({"id": str(next_id), "unit": unit, "file": file_name, "line": number,
                     "class": kind, "operator": name, "old": text.strip(), "new": new.strip(),
                     "test": test, "waiver": ""})
        next_id += 1
    save_table(rows)


# -----------------------------------------------------------------------------
# Running
# -----------------------------------------------------------------------------

EQY_MARK = "equivalent:"

# Both views are read with SYNTHESIS defined, so checker code is left out as
# it is in synthesis.
READ = "read_slang -D SYNTHESIS --top {top} --unroll-limit=1000000 -I {root}/rtl/lib {files}"

# First a single Yosys run: the two flattened views are matched by name and
# each matched signal is proved equal by SAT over a few cycles and by
# induction. Only when that leaves a signal unproved does eqy run.
EQUIV_SCRIPT = """{gold_read}
prep -flatten -top {top}
memory_map
async2sync
design -stash gold
{gate_read}
prep -flatten -top {top}
memory_map
async2sync
design -stash gate
design -copy-from gold -as gold {top}
design -copy-from gate -as gate {top}
equiv_make gold gate equiv
hierarchy -top equiv
equiv_simple -seq 4
equiv_induct -seq 4
equiv_status -assert
"""

EQY_SCRIPT = """[gold]
{gold_read}
prep -top {top}

[gate]
{gate_read}
prep -top {top}

[strategy sat]
use sat
depth 2
"""


def prove_equivalent(row, copy, jobs):
    """Prove the unit's synthesis views equal, original against mutant:
    Yosys equiv first, then eqy for what it leaves."""
    unit = row["unit"]
    top = f"kun_{unit}"
    listing = ROOT / "rtl" / unit / f"{top}.f"
    library = ROOT / "rtl" / "lib" / "kun_lib.f"
    files = [line.strip() for line in library.read_text().splitlines()
             if line.strip().endswith(".sv")]
    if listing.exists():
        files += [line.strip() for line in listing.read_text().splitlines()
                  if line.strip().endswith(".sv")]
    else:
        files.append(f"rtl/{unit}/{top}.sv")
    reads = {name: READ.format(top=top, root=root, files=" ".join(str(root / file) for file in files))
             for name, root in (("gold_read", ROOT), ("gate_read", copy))}
    work = copy / "eqy"
    work.mkdir(exist_ok=True)
    (work / "mutant.ys").write_text(EQUIV_SCRIPT.format(top=top, **reads))
    try:
        result = subprocess.run(["yosys", "-q", "-l", "equiv.log", "-s", "mutant.ys"], cwd=work,
                                capture_output=True, text=True, timeout=TIMEOUT_S)
    except subprocess.TimeoutExpired:
        return "timeout", ""
    if result.returncode == 0:
        return "equivalent", "by yosys equiv"
    (work / "mutant.eqy").write_text(EQY_SCRIPT.format(top=top, **reads))
    try:
        result = subprocess.run(["eqy", "-j", str(jobs), "-f", "mutant.eqy", "-d", "run"], cwd=work,
                                capture_output=True, text=True, timeout=TIMEOUT_S)
    except subprocess.TimeoutExpired:
        return "timeout", ""
    tail = (result.stdout + result.stderr)[-3000:]
    if result.returncode == 0 and "Successfully proved" in result.stdout:
        return "equivalent", "by eqy"
    return "not-proved", tail


def cost(row):
    if row["waiver"].startswith(EQY_MARK):
        return EQY_COST
    return UNIT_COST.get(row["unit"], 1)


def run_one(row, jobs):
    start = time.monotonic()
    row, verdict, tail = apply_and_test(row, jobs)
    return row, verdict, tail, time.monotonic() - start


def apply_and_test(row, jobs):
    copy = WORK / f"m{row['id']}"
    if copy.exists():
        shutil.rmtree(copy)
    shutil.copytree(ROOT, copy, ignore=shutil.ignore_patterns("build", ".git", "__pycache__"))
    target = copy / row["file"]
    lines = target.read_text().splitlines(keepends=True)
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        # Edits above the line move it: take the same text nearest to where
        # the line was drawn
        found = [number for number, text in enumerate(lines) if text.strip() == row["old"]]
        if not found:
            return row, "line-gone", ""
        index = min(found, key=lambda number: abs(number - index))
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    target.write_text("".join(lines))
    if row["waiver"].startswith(EQY_MARK):
        return row, *prove_equivalent(row, copy, jobs)
    env = dict(os.environ, KUN_MUTANT="1")
    try:
        result = subprocess.run([sys.executable, "-m", "pytest", "-q", "-x", row["test"]], cwd=copy,
                                capture_output=True, text=True, timeout=TIMEOUT_S, env=env)
    except subprocess.TimeoutExpired:
        return row, "timeout", ""
    tail = (result.stdout + result.stderr)[-3000:]
    if result.returncode == 0:
        return row, "survived", tail
    if re.search(r"(%Error|BuildError|CalledProcessError|error: )", tail) and "FAILED" not in tail:
        return row, "build-error", tail
    return row, "killed", tail


def run_ci(jobs, only=None):
    enabled = set(CI_UNITS.read_text().split()) if CI_UNITS.exists() else set()
    rows = [row for row in load_table() if row["unit"] in enabled]
    if only:
        rows = [row for row in rows if row["id"] in only]
    if not rows:
        print("no mutant rows enabled")
        return 1
    failures = 0
    waived = 0
    with ThreadPoolExecutor(max_workers=jobs) as pool:
        futures = {row["id"]: pool.submit(run_one, row, jobs)
                   for row in sorted(rows, key=lambda row: -cost(row))}
        for row in rows:
            row, verdict, tail, seconds = futures[row["id"]].result()
            status = verdict
            if verdict == "equivalent":
                status = "equivalent"
            elif verdict == "survived" and row["waiver"]:
                status = "waived"
                waived += 1
            elif verdict not in ("killed", "equivalent"):
                failures += 1
            prover = f" {tail}" if status == "equivalent" else ""
            print(f"mutant {row['id']:>3} {row['unit']:<14} {row['operator']:<16} {status:<11} "
                  f"{seconds:5.0f} s{prover}", flush=True)
            if status not in ("killed", "waived", "equivalent"):
                print(tail)
    if waived > 2:
        print(f"{waived} waived survivors, at most 2 are allowed")
        failures += 1
    killed = len(rows) - failures - waived
    print(f"{killed} passed, {failures} failed")
    return 1 if failures else 0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--draw", nargs=2, metavar=("UNIT", "COUNT"))
    parser.add_argument("--test", help="pytest target that must catch the drawn mutants")
    parser.add_argument("--list", action="store_true")
    parser.add_argument("--ci", action="store_true")
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--only", nargs="*", help="row ids to run")
    args = parser.parse_args()
    if args.draw:
        draw(args.draw[0], int(args.draw[1]), args.test or f"dv/unit/{args.draw[0]}")
        return 0
    if args.list:
        for row in load_table():
            print("\t".join(row[field] for field in FIELDS))
        return 0
    if args.ci:
        return run_ci(args.jobs, args.only)
    parser.print_help()
    return 2


if __name__ == "__main__":
    sys.exit(main())
