#!/usr/bin/env python3
"""Applies one mutant to a copy of the tree and runs its catching test, or sums up the results.

run.py --one ID    one row, result in build/mutants/results/ID
run.py UNIT...     fails unless every row of the units was killed or waived
"""
import shutil
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv/mutants/mutants.tsv"
WAIVED = ROOT / "dv/mutants/waived.tsv"
WORK = ROOT / "build/mutants"
RESULTS = WORK / "results"
COPY = ["rtl", "dv", "syn", "tools", "Makefile"]
TIMEOUT = 1200


def table_rows():
    return [l.split("\t") for l in TABLE.read_text().splitlines()[1:] if l.strip()]


def waived_ids():
    if not WAIVED.exists():
        return set()
    return {l.split("\t")[0] for l in WAIVED.read_text().splitlines()[1:] if l.strip()}


def build_ok(tree):
    cmd = ["verilator", "--lint-only", "-Wno-fatal", "-Wno-lint", "-Wno-style",
           "--top-module", "dpk_top", "-f", "rtl/dpk.f"]
    return subprocess.run(cmd, cwd=tree, capture_output=True).returncode == 0


def make_tree(name):
    tree = WORK / name
    if tree.exists():
        shutil.rmtree(tree)
    tree.mkdir(parents=True)
    for item in COPY:
        src = ROOT / item
        if src.is_dir():
            shutil.copytree(src, tree / item)
        else:
            shutil.copy2(src, tree / item)
    (tree / "build").mkdir()
    venv = ROOT / "build/venv"
    if venv.exists():
        (tree / "build/venv").symlink_to(venv)
    return tree


def run_one(row, waived):
    """Returns the status word of one row: killed, waived, SURVIVED, TIMED OUT or NO BUILD."""
    mid, unit, path, line, kind, op, old, new, test = row
    tree = make_tree(mid)
    target = tree / path
    lines = target.read_text().splitlines(keepends=True)
    n = int(line) - 1
    if n >= len(lines) or lines[n].strip() != old:
        # a line that moved is followed, a line that is gone or repeated stops the run
        matches = [i for i, text in enumerate(lines) if text.strip() == old]
        if len(matches) != 1:
            print(f"{mid}: {path} no longer holds '{old}' exactly once")
            return "LINE GONE"
        n = matches[0]
    lines[n] = lines[n].replace(old, new, 1)
    target.write_text("".join(lines))
    if not build_ok(tree):
        print(f"{mid}: the mutant does not build; remove its row with a note")
        return "NO BUILD"
    # a wall-clock time-out is no kill, only a failing test is
    try:
        result = subprocess.run(["make", "-C", str(tree), test], capture_output=True, text=True,
                                timeout=TIMEOUT)
        if result.returncode != 0:
            status = "killed"
        else:
            status = "waived" if mid in waived else "SURVIVED"
    except subprocess.TimeoutExpired:
        status = "TIMED OUT"
    print(f"{mid} {unit} {path}:{line} {op}: {status}", flush=True)
    shutil.rmtree(tree)
    return status


def one(mid):
    rows = [r for r in table_rows() if r[0] == mid]
    if len(rows) != 1:
        sys.exit(f"{mid} is not exactly one row of the mutant table")
    RESULTS.mkdir(parents=True, exist_ok=True)
    result = RESULTS / mid
    result.unlink(missing_ok=True)
    status = run_one(rows[0], waived_ids())
    result.write_text(status + "\n")
    if status not in ("killed", "waived"):
        sys.exit(1)


def summary(units):
    rows = [r for r in table_rows() if r[1] in units]
    if units and not rows:
        sys.exit(f"no mutants in the table for {' '.join(units)}")
    bad = []
    for row in rows:
        result = RESULTS / row[0]
        status = result.read_text().strip() if result.is_file() else "no result"
        if status not in ("killed", "waived"):
            bad.append(f"{row[0]} ({status})")
    if bad:
        sys.exit(f"mutants not killed: {' '.join(bad)}")
    print(f"PASS mutants {' '.join(units)}: {len(rows)} rows killed or waived")


if __name__ == "__main__":
    if len(sys.argv) == 3 and sys.argv[1] == "--one":
        one(sys.argv[2])
    else:
        summary(sys.argv[1:])
