#!/usr/bin/env python3
"""Reads the layout flow's reports and fails on a missing report, an unparsed line or a violation."""

import json
import re
import subprocess
import sys
from pathlib import Path

from gate_enables import gate_faults, gate_lines, worst

CORNERS = ("WC", "BC")


def fail(message):
    print(f"FAIL pnr: {message}")
    sys.exit(1)


def metrics(path):
    if not path.is_file():
        fail(f"missing report {path}")
    return json.loads(path.read_text())


def metric(table, key, source):
    if key not in table:
        fail(f"{source} has no {key}")
    return float(table[key])


def unrouted_nets(def_path):
    """Counts signal nets of two or more pins that have no routed wire in the final DEF."""
    if not def_path.is_file():
        fail(f"missing layout {def_path}")
    text = def_path.read_text()
    match = re.search(r"^NETS (\d+) ;\n(.*?)^END NETS", text, re.S | re.M)
    if not match:
        fail("the final DEF has no NETS section")
    declared = int(match.group(1))
    nets = [n for n in match.group(2).split(";") if n.strip().startswith("-")]
    if len(nets) != declared:
        fail(f"the final DEF declares {declared} nets and holds {len(nets)}")
    missing = []
    for net in nets:
        name = net.split()[1]
        pins = len(re.findall(r"\(\s*\S+\s+\S+\s*\)", net.split("+")[0]))
        if pins >= 2 and "ROUTED" not in net:
            missing.append(name)
    return declared, missing


def corner_slacks(sta_log):
    """Takes the slack table of each corner and delay; a line inside a table that does not parse fails."""
    slacks = {}
    section = None
    for line in sta_log.splitlines():
        text = line.strip()
        head = re.fullmatch(r"corner (WC|BC) (max|min)", text)
        if head:
            section = head.groups()
            slacks[section] = []
            continue
        if section is None:
            continue
        if not text:
            if slacks[section]:
                section = None
            continue
        if re.fullmatch(r"Group\s+Slack", text) or re.fullmatch(r"-+", text):
            continue
        row = re.fullmatch(r"(\S+)\s+(-?\d+(?:\.\d+)?)", text)
        if not row:
            fail(f"unparsed static timing line in {section}: {text}")
        slacks[section].append(float(row.group(2)))
    for c in CORNERS:
        for d in ("max", "min"):
            if not slacks.get((c, d)):
                fail(f"static timing gave no {d} slack at {c}")
    return {k: min(v) for k, v in slacks.items()}


def main():
    if len(sys.argv) != 3:
        fail("usage: pnr_report.py WORK_HOME STA_LOG")
    work = Path(sys.argv[1])
    logs = work / "logs/asap7/dpk_top/base"
    results = work / "results/asap7/dpk_top/base"

    finish = metrics(logs / "6_report.json")
    route = metrics(logs / "5_2_route.json")
    drc = int(metric(route, "detailedroute__route__drc_errors", "5_2_route.json"))
    area = metric(finish, "finish__design__instance__area", "6_report.json")
    util = metric(finish, "finish__design__instance__utilization", "6_report.json")
    die = metric(finish, "finish__design__die__area", "6_report.json")
    nets, missing = unrouted_nets(results / "6_final.def")

    sta_path = Path(sys.argv[2])
    if not sta_path.is_file():
        fail(f"missing static timing log {sta_path}")
    sta_text = sta_path.read_text()
    slacks = corner_slacks(sta_text)
    gates, gate_count, _ = gate_lines(sta_text.splitlines())
    gate_problems = gate_faults(gates, gate_count)

    print(f"instance area {area:.1f} um2, die {die:.1f} um2, utilization {100 * util:.1f}%")
    for c in CORNERS:
        print(f"{c}: worst setup slack {slacks[(c, 'max')]:.2f} ps, worst hold slack {slacks[(c, 'min')]:.2f} ps")
    if gates:
        gate_setup, gate_hold = worst(gates)
        print(f"clock gates {len(gates)}, worst enable slack over both corners: setup {gate_setup:.2f} ps, "
              f"hold {gate_hold:.2f} ps")
    print(f"router DRC violations {drc}, nets {nets}, unrouted {len(missing)}")
    elapsed = work / "elapsed.txt"
    if elapsed.is_file():
        seconds = int(elapsed.read_text().split()[0])
        print(f"flow wall time {seconds // 3600} h {seconds // 60 % 60} min")

    problems = list(gate_problems)
    if drc:
        problems.append(f"{drc} router DRC violations")
    if missing:
        problems.append(f"{len(missing)} unrouted nets, first {missing[0]}")
    for (c, d), value in sorted(slacks.items()):
        if value < 0:
            problems.append(f"{'setup' if d == 'max' else 'hold'} slack {value:.2f} ps at {c}")
    if problems:
        fail("; ".join(problems))
    print("PASS pnr")


if __name__ == "__main__":
    main()
