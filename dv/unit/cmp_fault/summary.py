#!/usr/bin/env python3
import argparse
import re
import sys
from collections import defaultdict

ROW = re.compile(
    r"^(class (?P<name>\S+)|total)\s+(?P<kind>\S+)\s+injected\s+(?P<injected>\d+)\s+changed\s+"
    r"(?P<changed>\d+)\s+key\s+(?P<key>\d+)\s+hung\s+(?P<hung>\d+)\s+forbidden\s+"
    r"(?P<forbidden>\d+)")
HEAD = re.compile(r"^campaign: (?P<bits>\d+) register bits \(netlist (?P<netlist>\d+)\), "
                  r"(?P<sizes>l=\d+ n=\d+)")
FIELDS = ("injected", "changed", "key", "hung", "forbidden")


def log_lines(path, failures):
    try:
        lines = open(path).read().splitlines()
    except OSError as error:
        failures.append(f"no log {path} ({error.strerror})")
        return None
    exit_code = "missing"
    if lines and lines[-1].startswith("exit code "):
        exit_code = lines[-1].split()[-1]
    failed = [line for line in lines
              if line.startswith("FAIL") or "%Error" in line or "%Fatal" in line]
    if exit_code != "0":
        failures.append(f"{path}: exit code {exit_code}" + (f", {failed[0]}" if failed else ""))
    elif failed:
        failures.append(f"{path}: {failed[0]}")
    return lines


# the directed cases print one line each and must all be present
def directed(path, failures):
    lines = log_lines(path, failures)
    if lines is None:
        return
    cases = [line for line in lines if line.startswith("DIRECTED")]
    for case in cases:
        print(case)
    if not any(line.startswith("PASS tb_cmp_fault directed") for line in lines):
        failures.append(f"{path}: no PASS line")
    if not cases:
        failures.append(f"{path}: no directed case ran")


def main(paths, directed_log):
    failures = []
    counts = defaultdict(lambda: dict.fromkeys(FIELDS, 0))
    order = []
    forbidden_cases = []
    heads = set()

    for path in paths:
        lines = log_lines(path, failures)
        if lines is None:
            continue
        if not any(line.startswith("PASS tb_cmp_fault shard") for line in lines):
            failures.append(f"{path}: no PASS line")
        classes = 0
        for line in lines:
            head = HEAD.match(line)
            if head:
                heads.add((int(head["bits"]), int(head["netlist"]), head["sizes"]))
            if line.startswith("FORBIDDEN"):
                forbidden_cases.append(line)
            row = ROW.match(line)
            if not row or not row["name"]:
                continue
            classes += 1
            key = (row["name"], row["kind"])
            if key not in counts:
                order.append(key)
            for field in FIELDS:
                counts[key][field] += int(row[field])
        if classes == 0:
            failures.append(f"{path}: no class rows")

    if len(heads) != 1:
        failures.append(f"the shards printed no register count or different ones: {sorted(heads)}")
    else:
        bits, netlist, sizes = heads.pop()
        print(f"register bits reached {bits}, netlist register bits {netlist}, sizes {sizes}")
        if bits < netlist:
            failures.append(f"the copy reaches {bits} register bits of {netlist}")

    totals = defaultdict(lambda: dict.fromkeys(FIELDS, 0))
    print(f"{'class':8} {'kind':11} {'injected':>9} {'changed':>9} {'key':>9} {'hung':>9} "
          f"{'forbidden':>9}")
    for name, kind in order:
        row = counts[(name, kind)]
        print(f"{name:8} {kind:11} " + " ".join(f"{row[f]:9d}" for f in FIELDS))
        for field in FIELDS:
            totals[kind][field] += row[field]
    for kind, row in totals.items():
        print(f"{'total':8} {kind:11} " + " ".join(f"{row[f]:9d}" for f in FIELDS))
    total = totals["all"]

    for case in forbidden_cases:
        print(case)
    if directed_log:
        directed(directed_log, failures)
    if total["injected"] == 0:
        failures.append("no fault was injected")
    if total["forbidden"] != 0:
        failures.append(f"{total['forbidden']} faults gave a forbidden output")

    if failures:
        for failure in failures:
            print(f"FAIL test-cmp-fault: {failure}")
        return 1
    print(f"PASS test-cmp-fault: {total['injected']} faults, {total['changed']} changed the "
          f"output ({total['key']} with KEY), {total['hung']} hung, none forbidden")
    return 0


if __name__ == "__main__":
    parser = argparse.ArgumentParser()
    parser.add_argument("--directed", help="log of the directed cases")
    parser.add_argument("logs", nargs="+")
    args = parser.parse_args()
    sys.exit(main(args.logs, args.directed))
