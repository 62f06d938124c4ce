"""Reads the clock gate lines that syn/gate_enables.tcl writes into a static timing log."""

import re

NUMBER = r"-?[0-9]+(?:\.[0-9]+)?"
GATE_LINE = re.compile(rf"gate (\S+) starts (\S*) cells (\S*) setup ({NUMBER}) hold ({NUMBER})")
COUNT_LINE = re.compile(r"gates ([0-9]+)")

# a register, the gate cell itself, and buffers or inverters between them (HB: hold buffers,
# CKINV: the clock inverters that the layout's resizer may put after a QN register)
PATH_CELLS = ("DFF", "ICG", "INV", "BUF", "HB", "CKINV")


def gate_lines(lines):
    """Returns (gates, count line value, other lines); gates maps each gate to its fields."""
    gates = {}
    count = None
    rest = []
    for line in lines:
        match = GATE_LINE.fullmatch(line.strip())
        if match:
            name, starts, cells, setup, hold = match.groups()
            gates[name] = {
                "starts": [s for s in starts.split(",") if s],
                "cells": [c for c in cells.split(",") if c],
                "setup": float(setup),
                "hold": float(hold),
            }
            continue
        match = COUNT_LINE.fullmatch(line.strip())
        if match:
            count = int(match.group(1))
            continue
        rest.append(line)
    return gates, count, rest


def gate_faults(gates, count):
    """Lists every rule a clock gate breaks; an empty list means every gate passes."""
    if count is None:
        return ["no clock gate report"]
    if count == 0 or count != len(gates):
        return [f"clock gate report lists {len(gates)} gates against a count of {count}"]
    faults = []
    for name, gate in sorted(gates.items()):
        if len(gate["starts"]) != 1 or not gate["starts"][0].endswith("/CLK"):
            faults.append(f"{name}: enable starts at {' '.join(gate['starts']) or 'nothing'}, "
                          "not at one register")
        odd = [c for c in gate["cells"] if not c.startswith(PATH_CELLS)]
        if odd:
            faults.append(f"{name}: logic on the enable path: {' '.join(odd)}")
        if gate["setup"] < 0 or gate["hold"] < 0:
            faults.append(f"{name}: enable slack setup {gate['setup']:.1f} ps, "
                          f"hold {gate['hold']:.1f} ps")
    return faults


def worst(gates):
    return (min(g["setup"] for g in gates.values()), min(g["hold"] for g in gates.values()))
