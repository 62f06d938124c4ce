#!/usr/bin/env python3
"""Apply each mutant of the given units to a copy of the tree and run its catching test."""
import os
import shutil
from concurrent.futures import ThreadPoolExecutor
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv/mutants/mutants.tsv"
WAIVED = ROOT / "dv/mutants/waived.tsv"
WORK = ROOT / "build/mutants"
COPY = ["rtl", "dv", "syn", "tools", "Makefile"]
WORKERS = int(os.environ.get("MUTANT_JOBS", "2"))
TIMEOUT = 1200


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
            return mid, False
        n = matches[0]
    lines[n] = lines[n].replace(old, new, 1)
    target.write_text("".join(lines))
    if not build_ok(tree):
        print(f"{mid}: the mutant does not build; remove its row with a note")
        return mid, False
    # a wall-clock time-out is no kill, only a failing test is
    try:
        result = subprocess.run(["make", "-C", str(tree), test], capture_output=True, text=True,
                                timeout=TIMEOUT)
        killed = result.returncode != 0
        status = "killed" if killed else ("waived" if mid in waived else "SURVIVED")
    except subprocess.TimeoutExpired:
        killed = False
        status = "TIMED OUT"
    print(f"{mid} {unit} {path}:{line} {op}: {status}", flush=True)
    shutil.rmtree(tree)
    return mid, killed or (status == "waived")


def run_baseline(test):
    tree = make_tree(f"baseline-{test}")
    result = subprocess.run(["make", "-C", str(tree), test], capture_output=True, text=True)
    if result.returncode != 0:
        print(result.stdout[-3000:], result.stderr[-3000:], flush=True)
        return test, False
    shutil.rmtree(tree)
    return test, True


def main():
    units = sys.argv[1:]
    rows = [l.split("\t") for l in TABLE.read_text().splitlines()[1:] if l.strip()]
    waived = set()
    if WAIVED.exists():
        waived = {l.split("\t")[0] for l in WAIVED.read_text().splitlines()[1:] if l.strip()}
    rows = [r for r in rows if r[1] in units]
    if units and not rows:
        sys.exit(f"no mutants in the table for {' '.join(units)}")
    # every catching test must pass on an unchanged copy first
    with ThreadPoolExecutor(max_workers=WORKERS) as pool:
        baselines = list(pool.map(run_baseline, sorted({r[8] for r in rows})))
    failed = [test for test, ok in baselines if not ok]
    if failed:
        sys.exit(f"baseline {' '.join(failed)} fails on an unchanged copy")

    with ThreadPoolExecutor(max_workers=WORKERS) as pool:
        results = list(pool.map(lambda row: run_one(row, waived), rows))
    survivors = [mid for mid, ok in results if not ok]
    if survivors:
        sys.exit(f"surviving mutants: {' '.join(survivors)}")
    print(f"PASS mutants {' '.join(units)}")


if __name__ == "__main__":
    main()
