#!/usr/bin/env python3
"""Timing, area and register summary of one synthesis run."""

import argparse
import re
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent.parent / "syn"))
from gate_enables import gate_faults, gate_lines, worst  # noqa: E402

NUMBER = r"-?[0-9]+(?:\.[0-9]+)?"
PATH_COUNT = 20


class ReportError(Exception):
    pass


def read_lines(folder, name):
    path = folder / name
    if not path.is_file():
        raise ReportError(f"{path}: missing")
    # comment lines carry the writer's version
    lines = [line.rstrip() for line in path.read_text().splitlines() if not line.startswith("# ")]
    if not any(lines):
        raise ReportError(f"{path}: empty")
    return path, lines


def parse_results(folder):
    path, lines = read_lines(folder, "results.rpt")
    patterns = {
        "cells": rf"cells ({NUMBER})",
        "registers": rf"registers ({NUMBER})",
        "area": rf"area ({NUMBER})",
        "wns": rf"worst slack ({NUMBER})",
        "tns": rf"total negative slack ({NUMBER})",
        "cpu": rf"cpu ({NUMBER}) s",
        "memory": rf"peak memory ({NUMBER}) MB",
    }
    known_notes = ("slacks are by ",)
    results = {}
    for line in lines:
        if not line or line.startswith(known_notes):
            continue
        for key, pattern in patterns.items():
            match = re.fullmatch(pattern, line)
            if match:
                results[key] = float(match.group(1))
                break
        else:
            raise ReportError(f"{path}: unparsed line: {line}")
    missing = sorted(set(patterns) - set(results))
    if missing:
        raise ReportError(f"{path}: no {', '.join(missing)}")
    return results


def parse_paths(folder):
    path, lines = read_lines(folder, "paths_end.rpt")
    pattern = re.compile(rf"Endpoint (\S+), slack ({NUMBER}), from (\S+)")
    paths = []
    for line in lines:
        if not line:
            continue
        match = pattern.fullmatch(line)
        if not match:
            raise ReportError(f"{path}: unparsed line: {line}")
        paths.append((float(match.group(2)), match.group(3), match.group(1)))
    if len(paths) != PATH_COUNT:
        raise ReportError(f"{path}: {len(paths)} paths, expected {PATH_COUNT}")
    return paths


def parse_estimate(folder):
    path, lines = read_lines(folder, "estimate.rpt")
    pattern = re.compile(rf"Path from (\S+) to (\S+): starts at {NUMBER}, arrives at ({NUMBER}), "
                         rf"is needed at ({NUMBER}), slack ({NUMBER})")
    slacks = []
    for line in lines:
        match = pattern.fullmatch(line)
        if match:
            slacks.append((float(match.group(5)), match.group(1), match.group(2)))
    if not slacks:
        raise ReportError(f"{path}: no path")
    return min(slacks)


def parse_cells(folder):
    path, lines = read_lines(folder, "cells.rpt")
    header = re.compile(r"=== (.+) ===")
    count_line = re.compile(rf"\s*([0-9]+)\s+({NUMBER}|-)\s+(.+)")
    area_line = re.compile(rf"\s*Chip area for (?:top )?module '\\?(\S+)': ({NUMBER})")
    share_line = re.compile(rf"\s*of which used for sequential elements: {NUMBER} \({NUMBER}%\)")
    modules = {}
    current = None
    for line in lines:
        if not line.strip():
            continue
        match = header.fullmatch(line)
        if match:
            current = match.group(1)
            modules[current] = {"flops": 0, "latches": 0, "macros": 0, "area": None}
            continue
        if current is None:
            raise ReportError(f"{path}: line before the first module: {line}")
        match = count_line.fullmatch(line)
        if match:
            count, name = int(match.group(1)), match.group(3).strip()
            if name.startswith("DFF"):
                modules[current]["flops"] += count
            elif name.startswith(("DHL", "DLL")):
                modules[current]["latches"] += count
            elif name.startswith(("fakeram", "fakeregfile")):
                modules[current]["macros"] += count
            continue
        match = area_line.fullmatch(line)
        if match:
            modules[current]["area"] = float(match.group(2))
            continue
        if share_line.fullmatch(line):
            continue
        raise ReportError(f"{path}: unparsed line: {line}")
    if "design hierarchy" not in modules:
        raise ReportError(f"{path}: no design hierarchy section")
    for name, figures in modules.items():
        if figures["area"] is None:
            raise ReportError(f"{path}: no area for {name}")
    return modules


def parse_sta(folder):
    path, lines = read_lines(folder, "sta.log")
    gates, gate_count, lines = gate_lines(lines)
    summary = re.compile(rf"(worst slack max|worst slack min|tns max) ({NUMBER})")
    row = re.compile(rf"(\S+) \(\S+\)\s+{NUMBER}\s+{NUMBER}\s+({NUMBER}) \((MET|VIOLATED)\)")
    skipped = re.compile(r"Warning 1212: .*timing group from output port\.|-+|\s*Required\s+Actual|"
                         r"Endpoint\s+Delay\s+Delay\s+Slack|(max_delay/setup|min_delay/hold) group clk")
    unconstrained = re.compile(r"Warning: There (?:is|are) ([0-9]+) unconstrained endpoints?\.")
    figures = {}
    rows = {"max": [], "min": []}
    section = None
    free_endpoints = []
    expected_free = 0
    for line in lines:
        if not line:
            continue
        if line.startswith("max_delay/setup"):
            section = "max"
        elif line.startswith("min_delay/hold"):
            section = "min"
        match = summary.fullmatch(line)
        if match:
            figures[match.group(1)] = float(match.group(2))
            continue
        match = unconstrained.fullmatch(line)
        if match:
            expected_free = int(match.group(1))
            continue
        if skipped.fullmatch(line):
            continue
        match = row.fullmatch(line)
        if match and section:
            rows[section].append((float(match.group(2)), match.group(1)))
            continue
        if line.startswith("  ") and len(free_endpoints) < expected_free:
            free_endpoints.append(line.strip())
            continue
        raise ReportError(f"{path}: unparsed line: {line}")
    missing = {"worst slack max", "worst slack min", "tns max"} - set(figures)
    if missing:
        raise ReportError(f"{path}: no {', '.join(sorted(missing))}")
    if not rows["max"] or not rows["min"]:
        raise ReportError(f"{path}: no setup or no hold paths")
    if len(free_endpoints) != expected_free:
        raise ReportError(f"{path}: {expected_free} unconstrained endpoints announced, "
                          f"{len(free_endpoints)} listed")
    faults = gate_faults(gates, gate_count)
    if faults:
        raise ReportError(f"{path}: " + "; ".join(faults))
    return figures, rows, free_endpoints, gates


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("folder", type=Path)
    parser.add_argument("--top", default="dpk_top")
    args = parser.parse_args()

    try:
        results = parse_results(args.folder)
        paths = parse_paths(args.folder)
        estimate = parse_estimate(args.folder)
        modules = parse_cells(args.folder)
        sta_figures, sta_rows, free_endpoints, gates = parse_sta(args.folder)
    except ReportError as error:
        print(f"timing summary: {error}", file=sys.stderr)
        return 1

    total = modules.pop("design hierarchy")
    units = {name: figures for name, figures in modules.items()}
    unit_flops = sum(figures["flops"] + figures["latches"] for figures in units.values())
    if unit_flops != total["flops"] + total["latches"] or unit_flops != int(results["registers"]):
        print(f"timing summary: registers by module add up to {unit_flops}, design has "
              f"{total['flops'] + total['latches']} in cells and {int(results['registers'])} in results",
              file=sys.stderr)
        return 1

    print(f"worst slack, netlist:        {results['wns']:9.1f} ps")
    print(f"total negative slack:        {results['tns']:9.1f} ps")
    print(f"worst slack, layout estimate: {estimate[0]:8.1f} ps ({estimate[1]} -> {estimate[2]})")
    print(f"static timing without wires: setup {sta_figures['worst slack max']:.1f} ps, "
          f"hold {sta_figures['worst slack min']:.1f} ps, setup tns {sta_figures['tns max']:.1f} ps")
    gate_setup, gate_hold = worst(gates)
    print(f"clock gates: {len(gates)}, each enabled by one register, worst enable slack "
          f"setup {gate_setup:.1f} ps, hold {gate_hold:.1f} ps")
    for endpoint in free_endpoints:
        print(f"unconstrained endpoint: {endpoint}")
    print()
    print(f"{PATH_COUNT} worst endpoints")
    print(f"{'slack ps':>10}  start -> end")
    for slack, start, end in paths:
        print(f"{slack:10.1f}  {start} -> {end}")
    print()
    print(f"{'module':<12} {'flops':>8} {'latches':>8} {'macros':>7} {'area um2':>11}")
    for name in sorted(units):
        figures = units[name]
        print(f"{name:<12} {figures['flops']:8d} {figures['latches']:8d} {figures['macros']:7d} "
              f"{figures['area']:11.1f}")
    print(f"{'total':<12} {total['flops']:8d} {total['latches']:8d} {total['macros']:7d} "
          f"{total['area']:11.1f}")
    print()
    print(f"cells {int(results['cells'])}, registers {int(results['registers'])}, "
          f"area {results['area']:.1f} um2, cpu {results['cpu']:.0f} s")
    print("module rows count cells inside that module only, so the top row holds the glue, "
          "the flop rams and the macros")
    return 0


if __name__ == "__main__":
    sys.exit(main())
