"""Share domains of every register and output of a masked unit, from its elaborated netlist.

Usage: share_domains.py UNIT_FACTS NETLIST_JSON

Each bit is labelled with the share domains it depends on: 0 for values computed from share 0
inputs, 1 for share 1 inputs, none for controls, parameters, public data and randomness. Labels
flow through every cell until they settle, bit by bit through registers, multiplexers and bitwise
cells, and from all inputs to all outputs through the other cells. A gadget is kept as a box and is
the only place where the domains meet: its share inputs must keep to their own domains and its
outputs start afresh in them.

The facts file of a unit is a Python file that sets these names:

    TOP            top module of the netlist
    SHARE_INPUTS   input port to (domain, low bits that carry the share), all other input bits
                   are public
    OUTPUTS        output port to (allowed domains, low bits that may carry them), all other
                   output bits are public
    GADGET         module name of the masked gadget, kept as a box
    OPENINGS       name fragments of registers that open a masked value on purpose, each must
                   see both domains and is labelled share 0
    MERGE_OUTPUT   the one output that carries both domains at different times, or None, and
                   when set a cell that reads a value of both domains may drive only this port

The run fails when a register depends on both domains, when a gadget share input leaves its
domain, when a register enable, a reset or a control bit of an output depends on either domain,
when a mixed value reaches anything but the merge output, when the netlist holds a storage cell
that the labelling does not know, or when a named port, the gadget, a register or an opening is
missing. This is a check of dependence only. It trusts the gadgets and says nothing about glitches
inside a cone that stays in one domain, about randomness reuse or about transitions.
"""

import json
import runpy
import sys

FACTS = ("TOP", "SHARE_INPUTS", "OUTPUTS", "GADGET", "OPENINGS", "MERGE_OUTPUT")
GADGET_PORTS = {"a0_i": {0}, "b0_i": {0}, "a1_i": {1}, "b1_i": {1}, "rand_i": set()}
GADGET_OUTPUTS = {"q0_o": 0, "q1_o": 1}
FLOPS = {"$dff", "$adff", "$aldff", "$dffe", "$adffe", "$aldffe", "$sdff", "$sdffe", "$sdffce"}
FLOP_DATA = ("D", "AD")
FLOP_CONTROLS = ("EN", "SRST", "ARST", "ALOAD")
UNHANDLED = {"$dlatch", "$adlatch", "$dffsr", "$dffsre", "$sr", "$mem", "$mem_v2", "$memrd",
             "$memrd_v2", "$memwr", "$memwr_v2", "$meminit", "$meminit_v2"}
BITWISE = {"$and", "$or", "$xor", "$xnor"}
MAX_PRINTED = 40


def load_facts(path):
    """The unit's facts, or SystemExit when one is missing or of the wrong shape."""
    found = runpy.run_path(path)
    missing = [name for name in FACTS if name not in found]
    if missing:
        sys.exit(f"FAIL domains: {path} does not set {', '.join(missing)}")
    facts = {name: found[name] for name in FACTS}
    for name, (domain, width) in facts["SHARE_INPUTS"].items():
        if domain not in (0, 1) or width <= 0:
            sys.exit(f"FAIL domains: share input {name} has domain {domain}, width {width}")
    merge = facts["MERGE_OUTPUT"]
    for name, (allowed, width) in facts["OUTPUTS"].items():
        if not allowed or not allowed <= {0, 1} or width <= 0:
            sys.exit(f"FAIL domains: output {name} allows {sorted(allowed)}, width {width}")
        if allowed == {0, 1} and name != merge:
            sys.exit(f"FAIL domains: output {name} allows both domains but is not MERGE_OUTPUT")
    if merge is not None and facts["OUTPUTS"].get(merge, (set(), 0))[0] != {0, 1}:
        sys.exit(f"FAIL domains: MERGE_OUTPUT {merge} is not listed with both domains")
    return facts


def bitwise_inputs(cell):
    """Sources of each output bit of a bitwise cell or multiplexer, or None for other cells."""
    kind = cell["type"]
    conn = cell["connections"]
    width = len(conn.get("Y", []))
    if kind in ("$mux", "$pmux") and len(conn["A"]) == width:
        select = conn["S"]
        branches = len(conn["B"]) // width
        return [[conn["A"][i]] + [conn["B"][k * width + i] for k in range(branches)] + select
                for i in range(width)]
    if kind == "$bwmux" and len(conn["A"]) == width:
        return [[conn["A"][i], conn["B"][i], conn["S"][i]] for i in range(width)]
    if kind in BITWISE and len(conn["A"]) == width and len(conn["B"]) == width:
        return [[conn["A"][i], conn["B"][i]] for i in range(width)]
    if kind in ("$not", "$pos", "$buf") and len(conn["A"]) == width:
        return [[conn["A"][i]] for i in range(width)]
    return None


class Unit:
    """Labelled netlist of one unit."""

    def __init__(self, netlist, facts):
        self.facts = facts
        self.gadget_prefix = facts["GADGET"] + "$"
        top = netlist["modules"][facts["TOP"]]
        self.ports = top["ports"]
        self.cells = top["cells"]
        self.label = {}
        self.readers = {}

    def is_gadget(self, cell):
        return cell["type"].startswith(self.gadget_prefix)

    def is_opening(self, name):
        return any(fragment in name for fragment in self.facts["OPENINGS"])

    def direction(self, cell, port):
        if self.is_gadget(cell):
            return "output" if port in GADGET_OUTPUTS else "input"
        return cell.get("port_directions", {}).get(port)

    def bits_label(self, bits):
        result = set()
        for bit in bits:
            if not isinstance(bit, str):
                result |= self.label.get(bit, set())
        return result

    def flop_controls(self, conn):
        return self.bits_label([b for p in FLOP_CONTROLS if p in conn for b in conn[p]])

    def flop_data(self, conn, index):
        return self.bits_label([conn[p][index] for p in FLOP_DATA if p in conn])

    def seed(self):
        shares = self.facts["SHARE_INPUTS"]
        for name, port in self.ports.items():
            if port["direction"] != "input":
                continue
            domain, width = shares.get(name, (None, 0))
            for index, bit in enumerate(port["bits"]):
                self.label[bit] = {domain} if index < width else set()

        drivers = set()
        for name, cell in self.cells.items():
            for port, bits in cell["connections"].items():
                output = self.direction(cell, port) == "output"
                for bit in bits:
                    if isinstance(bit, str):
                        continue
                    if output:
                        drivers.add(bit)
                    else:
                        self.readers.setdefault(bit, set()).add(name)
        for bit in drivers:
            self.label.setdefault(bit, set())

    def propagate(self):
        pending = list(self.cells)
        queued = set(pending)

        def update(bit, value):
            if isinstance(bit, str) or value <= self.label[bit]:
                return
            self.label[bit] |= value
            for reader in self.readers.get(bit, ()):
                if reader not in queued:
                    queued.add(reader)
                    pending.append(reader)

        while pending:
            name = pending.pop()
            queued.discard(name)
            cell = self.cells[name]
            kind = cell["type"]
            conn = cell["connections"]
            outputs = {}
            if self.is_gadget(cell):
                for port, domain in GADGET_OUTPUTS.items():
                    outputs[port] = {domain}
            elif kind in FLOPS:
                # bit by bit, each output takes its own data bit and the shared controls
                opening = self.is_opening(name)
                controls = self.flop_controls(conn)
                for index, bit in enumerate(conn["Q"]):
                    update(bit, {0} if opening else controls | self.flop_data(conn, index))
            elif bitwise_inputs(cell) is not None:
                for bit, sources in zip(conn["Y"], bitwise_inputs(cell)):
                    update(bit, self.bits_label(sources))
            else:
                directions = cell.get("port_directions", {})
                value = self.bits_label([b for p, bits in conn.items()
                                         if directions.get(p) == "input" for b in bits])
                for port, direction in directions.items():
                    if direction == "output":
                        outputs[port] = value
            for port, value in outputs.items():
                for bit in conn.get(port, []):
                    update(bit, value)

    def check_cells(self, faults):
        counts = {"registers": 0, "gadgets": 0, "opening registers": 0}
        merge = self.facts["MERGE_OUTPUT"]
        merge_bits = set()
        if merge in self.ports:
            merge_bits = {b for b in self.ports[merge]["bits"] if not isinstance(b, str)}
        matched = set()

        for name, cell in self.cells.items():
            kind = cell["type"]
            conn = cell["connections"]
            opening = kind in FLOPS and self.is_opening(name)
            if kind in UNHANDLED:
                faults.append(f"storage cell {name} of type {kind} is not labelled")
            if kind in FLOPS:
                counts["registers"] += 1
                controls = self.flop_controls(conn)
                if controls:
                    faults.append(f"register {name} has controls that depend on "
                                  f"{sorted(controls)}")
                data = [self.flop_data(conn, i) for i in range(len(conn["Q"]))]
                if opening:
                    counts["opening registers"] += 1
                    matched |= {f for f in self.facts["OPENINGS"] if f in name}
                    if set().union(*data) != {0, 1}:
                        faults.append(f"opening {name} sees {sorted(set().union(*data))}")
                elif any(d == {0, 1} for d in data):
                    faults.append(f"register {name} depends on both shares")
            elif self.is_gadget(cell):
                counts["gadgets"] += 1
                for port, allowed in GADGET_PORTS.items():
                    got = self.bits_label(conn.get(port, []))
                    if not got <= allowed:
                        faults.append(f"gadget {kind} input {port} sees {sorted(got)}")

            # a value of both domains may only flow on to the merge output
            if merge is None or opening:
                continue
            for port, bits in conn.items():
                if self.direction(cell, port) != "input":
                    continue
                if not any(not isinstance(b, str) and self.label.get(b, set()) == {0, 1}
                           for b in bits):
                    continue
                ends = cell.get("port_directions", {}).get("Y") == "output" and all(
                    b in merge_bits for b in conn.get("Y", []) if not isinstance(b, str))
                if not ends:
                    faults.append(f"cell {name} ({kind}) reads a value of both shares")

        for fragment in self.facts["OPENINGS"]:
            if fragment not in matched:
                faults.append(f"opening {fragment} matches no register")
        return counts

    def check_outputs(self, faults):
        outputs = self.facts["OUTPUTS"]
        for name, port in self.ports.items():
            if port["direction"] != "output":
                continue
            allowed, width = outputs.get(name, (set(), 0))
            for index, bit in enumerate(port["bits"]):
                got = self.label.get(bit, set()) if not isinstance(bit, str) else set()
                if not got <= (allowed if index < width else set()):
                    part = "data" if index < width else "control"
                    faults.append(f"output {name} {part} bit {index} depends on {sorted(got)}")
                    break


def main(argv):
    if len(argv) != 3:
        sys.exit("FAIL domains: usage share_domains.py UNIT_FACTS NETLIST_JSON")
    facts = load_facts(argv[1])
    netlist = json.load(open(argv[2]))
    if facts["TOP"] not in netlist["modules"]:
        sys.exit(f"FAIL domains: module {facts['TOP']} is not in {argv[2]}")
    unit = Unit(netlist, facts)

    faults = []
    named = set(facts["SHARE_INPUTS"]) | set(facts["OUTPUTS"])
    for name in sorted(named - set(unit.ports)):
        faults.append(f"port {name} is not on {facts['TOP']}")
    for name, (domain, width) in facts["SHARE_INPUTS"].items():
        port = unit.ports.get(name)
        if port is not None and (port["direction"] != "input" or len(port["bits"]) < width):
            faults.append(f"share input {name} is not an input of at least {width} bits")
    for name, (allowed, width) in facts["OUTPUTS"].items():
        port = unit.ports.get(name)
        if port is not None and (port["direction"] != "output" or len(port["bits"]) < width):
            faults.append(f"output {name} is not an output of at least {width} bits")

    unit.seed()
    unit.propagate()
    counts = unit.check_cells(faults)
    unit.check_outputs(faults)
    for what, count in counts.items():
        if count == 0 and (what != "opening registers" or facts["OPENINGS"]):
            faults.append(f"no {what} found in {facts['TOP']}")

    for fault in faults[:MAX_PRINTED]:
        print(fault)
    summary = ", ".join(f"{count} {what}" for what, count in counts.items())
    print(f"{facts['TOP']}: {summary}, {len(faults)} faults")
    if faults:
        print("FAIL domains")
        sys.exit(1)
    print("PASS domains")


if __name__ == "__main__":
    main(sys.argv)
