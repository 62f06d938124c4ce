#!/usr/bin/env python3
"""Writes one row's mutant copy, with file lists of the tree and of the tree with the copy.

apply.py ID OUT LIST...   OUT/gold.f and OUT/mutant.f name every file of the lists with full paths
"""
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[3]
TABLE = ROOT / "dv/mutants/mutants.tsv"


def expand(listing):
    files = []
    for entry in (ROOT / listing).read_text().split():
        if entry == "-f":
            continue
        if entry.endswith(".f"):
            files += expand(entry)
        else:
            files.append(entry)
    return files


def expand_all(lists):
    files = []
    for listing in lists:
        files += [f for f in expand(listing) if f not in files]
    return files


def mutate(row, out):
    mid, _unit, path, line, _kind, _op, old, new, _test = row
    lines = (ROOT / path).read_text().splitlines(keepends=True)

    # the line is found by its text, as the mutant run does, so edits above it do not matter
    n = int(line) - 1
    if n >= len(lines) or lines[n].strip() != old:
        matches = [i for i, text in enumerate(lines) if text.strip() == old]
        if len(matches) != 1:
            sys.exit(f"{mid}: {path} no longer holds '{old}' exactly once")
        n = matches[0]
    lines[n] = lines[n].replace(old, new, 1)

    copy = out / Path(path).name
    copy.write_text("".join(lines))
    print(f"{mid}: {path}:{n + 1} {old} -> {new}")
    return copy


def main():
    if len(sys.argv) < 4:
        sys.exit(__doc__)
    mid, out, lists = sys.argv[1], Path(sys.argv[2]), sys.argv[3:]
    rows = [l.split("\t") for l in TABLE.read_text().splitlines()[1:] if l.strip()]
    rows = [r for r in rows if r[0] == mid]
    if len(rows) != 1:
        sys.exit(f"{mid} is not exactly one row of the mutant table")
    path = rows[0][2]

    files = expand_all(lists)
    if path not in files:
        sys.exit(f"{mid}: {path} is not in {' '.join(lists)}")

    out.mkdir(parents=True, exist_ok=True)
    copy = mutate(rows[0], out)
    gold = [str(ROOT / f) for f in files]
    mutant = [str(copy.resolve()) if f == path else str(ROOT / f) for f in files]
    (out / "gold.f").write_text("\n".join(gold) + "\n")
    (out / "mutant.f").write_text("\n".join(mutant) + "\n")


if __name__ == "__main__":
    main()
