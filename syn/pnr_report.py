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


NUMBER = r"-?\d+(?:\.\d+)?"
HEADS = {"corner": ("max", "min"), "skew": ("setup", "hold"), "latency": (None,)}

# the line after which a blank line ends a section
LAST_LINE = {
    "corner": re.compile(rf"\S+\s+{NUMBER}"),
    "skew": re.compile(rf"{NUMBER}\s+(?:setup|hold)\s+skew"),
    "latency": re.compile(rf"{NUMBER}\s+skew"),
}


def sections(sta_log):
    """Cuts the headed sections out of the static timing log; lines outside them are not read."""
    found = {}
    key = None
    for line in sta_log.splitlines():
        text = line.strip()
        head = re.fullmatch(r"(corner|skew|latency) (WC|BC)(?: (\S+))?", text)
        if head and head.group(3) in HEADS[head.group(1)]:
            key = head.groups()
            if key in found:
                fail(f"static timing log repeats the section {' '.join(filter(None, key))}")
            found[key] = []
            continue
        if key is None:
            continue
        if not text:
            if any(LAST_LINE[key[0]].fullmatch(s) for s in found[key]):
                key = None
            continue
        found[key].append(text)
    return found


def section(found, key):
    if key not in found:
        fail(f"static timing log has no section {' '.join(filter(None, key))}")
    return found[key]


def worst_slack(lines, key):
    """Takes the worst slack of one slack_only table."""
    values = []
    for text in lines:
        if re.fullmatch(r"Group\s+Slack", text) or re.fullmatch(r"-+", text):
            continue
        row = re.fullmatch(rf"(\S+)\s+({NUMBER})", text)
        if not row:
            fail(f"unparsed static timing line in the {key[2]} slack at {key[1]}: {text}")
        values.append(float(row.group(2)))
    if not values:
        fail(f"static timing gave no {key[2]} slack at {key[1]}")
    return min(values)


def clock_skew(lines, key):
    """Reads one skew report. The terms as printed (source, target, uncertainty, CRPR) add up to the skew."""
    pins = {}
    terms = []
    skew = None
    for text in lines:
        if text == "No launch/capture paths found.":
            fail(f"static timing found no launch and capture pair for the {key[2]} skew at {key[1]}")
        if re.fullmatch(r"Clock \S+", text) or re.fullmatch(r"-+", text):
            continue
        row = re.fullmatch(rf"({NUMBER})\s+(source|target) latency\s+(\S+)\s+[\^v]", text)
        if row:
            terms.append(float(row.group(1)))
            pins[row.group(2)] = row.group(3)
            continue
        row = re.fullmatch(rf"({NUMBER})\s+(?:CRPR|clock uncertainty)", text)
        if row:
            terms.append(float(row.group(1)))
            continue
        row = re.fullmatch(rf"({NUMBER})\s+{key[2]} skew", text)
        if row and skew is None:
            skew = float(row.group(1))
            continue
        fail(f"unparsed static timing line in the {key[2]} skew at {key[1]}: {text}")
    if skew is None or set(pins) != {"source", "target"}:
        fail(f"the {key[2]} skew at {key[1]} lacks its value or a pin")
    if abs(sum(terms) - skew) > 0.01 * (len(terms) + 1):
        fail(f"the {key[2]} skew at {key[1]} is {skew:.2f} ps and its terms add up to {sum(terms):.2f} ps")
    return skew, pins["source"], pins["target"]


def clock_latency(lines, key):
    """Reads the rising edge of a latency report: the earliest and the latest register clock pin."""
    rows = iter(lines)
    expected = [r"Clock \S+", r"rise -> rise", r"min\s+max"]
    for pattern in expected:
        text = next(rows, "")
        if not re.fullmatch(pattern, text):
            fail(f"unparsed static timing line in the latency at {key[1]}: {text or 'end of section'}")
    figures = []
    pins = []
    for pattern in (rf"({NUMBER})\s+({NUMBER})\s+source latency", rf"({NUMBER})\s+network latency\s+(\S+)",
                    rf"({NUMBER})\s+network latency\s+(\S+)", r"-+", rf"({NUMBER})\s+({NUMBER})\s+latency",
                    rf"({NUMBER})\s+skew"):
        text = next(rows, "")
        row = re.fullmatch(pattern, text)
        if not row:
            fail(f"unparsed static timing line in the latency at {key[1]}: {text or 'end of section'}")
        for value in row.groups():
            if re.fullmatch(NUMBER, value):
                figures.append(float(value))
            else:
                pins.append(value)
    extra = next(rows, None)
    if extra is not None:
        fail(f"unparsed static timing line in the latency at {key[1]}: {extra}")
    source_min, source_max, network_min, network_max, low, high, spread = figures
    if (abs(source_min + network_min - low) > 0.02 or abs(source_max + network_max - high) > 0.02
            or abs(high - low - spread) > 0.02):
        fail(f"the latency at {key[1]} does not add up: {low:.2f} to {high:.2f} ps, spread {spread:.2f} ps")
    return low, high, spread, pins[0], pins[1]


def corner_figures(sta_log):
    """Worst slacks, clock skew and clock latency of each corner; a missing or unparsed section fails."""
    found = sections(sta_log)
    slacks, skews, latencies = {}, {}, {}
    for c in CORNERS:
        for d in HEADS["corner"]:
            slacks[(c, d)] = worst_slack(section(found, ("corner", c, d)), ("corner", c, d))
        for check in HEADS["skew"]:
            skews[(c, check)] = clock_skew(section(found, ("skew", c, check)), ("skew", c, check))
        latencies[c] = clock_latency(section(found, ("latency", c, None)), ("latency", c, None))
    return slacks, skews, latencies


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
    slacks, skews, latencies = corner_figures(sta_text)
    gates, gate_count, _ = gate_lines(sta_text.splitlines())
    gate_problems = gate_faults(gates, gate_count)

    print(f"instance area {area:.1f} um2, die {die:.1f} um2, utilization {100 * util:.1f}%")
    for c in CORNERS:
        print(f"{c}: worst setup slack {slacks[(c, 'max')]:.2f} ps, worst hold slack {slacks[(c, 'min')]:.2f} ps")
        for check in HEADS["skew"]:
            skew, source, target = skews[(c, check)]
            print(f"{c}: {check} clock skew {skew:.2f} ps, from {source} to {target}")
        low, high, spread, early, late = latencies[c]
        print(f"{c}: clock latency at register and macro clock pins {low:.2f} to {high:.2f} ps, "
              f"spread {spread:.2f} ps, earliest {early}, latest {late}")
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
