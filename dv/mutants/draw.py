#!/usr/bin/env python3
"""Draw one-line RTL faults for a unit and append them to the mutant table."""
import argparse
import hashlib
import re
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv/mutants/mutants.tsv"
COLUMNS = ["id", "unit", "file", "line", "kind", "operator", "old", "new", "test"]

# fixed operator list, tried in a per-line shuffled order
OPERATORS = [
    ("eq-to-ne", r"==", "!="),
    ("ne-to-eq", r"!=", "=="),
    ("and-to-or", r"&&", "||"),
    ("or-to-and", r"\|\|", "&&"),
    ("one-to-zero", r"1'b1", "1'b0"),
    ("zero-to-one", r"1'b0", "1'b1"),
    ("inc-to-dec", r"\+ 1'b1", "- 1'b1"),
    ("lt-to-le", r"(?<![<=])<(?![<=])", "<="),
    ("gt-to-ge", r"(?<![->=])>(?![>=])", ">="),
    ("drop-not", r"!(?!=)", ""),
    ("bitand-to-bitor", r"(?<![&])&(?![&=])", "|"),
    ("xor-to-or", r"\^", "|"),
    ("plus-to-minus", r"(?<![+])\+(?![+:])", "-"),
]

SKIP = re.compile(r"^\s*(//|/\*|\*|`|module\b|endmodule|import\b|package\b|endpackage|"
                  r"localparam\b|parameter\b|typedef\b|input\b|output\b|logic\b|end\b|"
                  r"begin\b|endcase|default:\s*;|\)|\(|function\b|endfunction|for\b|genvar\b)")
CONTROL = re.compile(r"\bif\b|\belse\b|\bcase\b|state|valid|ready|done|busy|count|_en\b|"
                     r"\ben\b|last|start|clear|pending|full|empty|err")


def unit_files(unit):
    lst = ROOT / f"rtl/{unit}/{unit}.f"
    if not lst.exists():
        sys.exit(f"no file list {lst}")
    return [l.strip() for l in lst.read_text().splitlines()
            if l.strip().endswith(".sv") and "_pkg" not in l]


def changed_lines(path, rev):
    """Line numbers of the working file that are new or changed since the revision."""
    known = subprocess.run(["git", "cat-file", "-e", f"{rev}:{path}"], cwd=ROOT,
                           capture_output=True).returncode == 0
    if not known:
        return None
    diff = subprocess.run(["git", "diff", "--unified=0", "--no-color", rev, "--", path], cwd=ROOT,
                          capture_output=True, text=True, check=True).stdout
    lines = set()
    for m in re.finditer(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", diff, re.M):
        start, count = int(m.group(1)), int(m.group(2) or "1")
        lines.update(range(start, start + count))
    return lines


def candidates(files, since=None):
    rows = []
    for f in files:
        # a file that the revision does not hold is new as a whole
        keep = changed_lines(f, since) if since else None
        for n, text in enumerate((ROOT / f).read_text().splitlines(), 1):
            if keep is not None and n not in keep:
                continue
            if not text.strip() or SKIP.match(text):
                continue
            if not any(re.search(p, text) for _, p, _ in OPERATORS):
                continue
            kind = "control" if CONTROL.search(text) else "data"
            rows.append((f, n, kind, text))
    return rows


def shuf(lines, seed):
    src = hashlib.sha256(seed.encode()).digest() * 4096
    rnd = ROOT / "build/mutants/random_source"
    rnd.parent.mkdir(parents=True, exist_ok=True)
    rnd.write_bytes(src)
    out = subprocess.run(["shuf", f"--random-source={rnd}"], input="\n".join(lines) + "\n",
                         capture_output=True, text=True, check=True).stdout
    return [l for l in out.splitlines() if l]


def mutate(text, seed):
    order = shuf([name for name, _, _ in OPERATORS], seed)
    ops = {name: (pat, rep) for name, pat, rep in OPERATORS}
    for name in order:
        pat, rep = ops[name]
        m = re.search(pat, text)
        if m:
            return name, text[:m.start()] + rep + text[m.end():]
    return None, None


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("unit")
    ap.add_argument("count", type=int)
    ap.add_argument("test")
    ap.add_argument("--seed", default="dupion")
    ap.add_argument("--top-up", action="store_true",
                    help="add rows to a unit whose row left the table, up to the count")
    ap.add_argument("--since", metavar="REV",
                    help="draw only from lines added or changed since the revision")
    args = ap.parse_args()

    existing = []
    if TABLE.exists():
        existing = [l.split("\t") for l in TABLE.read_text().splitlines()[1:] if l.strip()]
    held = [r for r in existing if r[1] == args.unit]
    if held and not args.top_up:
        sys.exit(f"{args.unit} already has rows; later draws only add rows for new units")
    used = {(r[2], r[6]) for r in held}
    kinds_held = {"control": sum(1 for r in held if r[4] == "control"),
                  "data": sum(1 for r in held if r[4] == "data")}

    rows = [r for r in candidates(unit_files(args.unit), args.since)
            if (r[0], r[3].strip()) not in used]
    control = [r for r in rows if r[2] == "control"]
    data = [r for r in rows if r[2] == "data"]
    want = {"control": max(0, (args.count + 1) // 2 - kinds_held["control"]),
            "data": max(0, args.count // 2 - kinds_held["data"])}
    picked = []
    for kind, pool in (("control", control), ("data", data)):
        salt = ":top-up" if args.top_up else ""
        keys = shuf([f"{f}:{n}" for f, n, _, _ in pool], f"{args.seed}:{args.unit}:{kind}{salt}")
        index = {f"{f}:{n}": (f, n, k, t) for f, n, k, t in pool}
        for key in keys:
            if sum(1 for p in picked if p[2] == kind) == want[kind]:
                break
            f, n, k, t = index[key]
            op, new = mutate(t, f"{args.seed}:{key}")
            if op:
                picked.append((f, n, k, op, t, new))

    next_id = 1 + max([int(r[0][1:]) for r in existing] or [0])
    write_header = not TABLE.exists() or TABLE.stat().st_size == 0
    with TABLE.open("a") as out:
        if write_header:
            out.write("\t".join(COLUMNS) + "\n")
        for i, (f, n, k, op, old, new) in enumerate(picked):
            out.write("\t".join([f"M{next_id + i:02d}", args.unit, f, str(n), k, op,
                                 old.strip(), new.strip(), args.test]) + "\n")
    print(f"drew {len(picked)} mutants for {args.unit}")


if __name__ == "__main__":
    main()
