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
    SHARE_INPUTS   input port to (domain, low bits that carry the share), or to a list of
                   (domain, lowest bit, bits) slices, all other input bits are public
    OUTPUTS        output port to (allowed domains, low bits that may carry them), or to a list
                   of (allowed domains, lowest bit, bits) slices, all other output bits are public
    GADGET         module name of the masked gadget, kept as a box
    OPENINGS       name fragments of registers that open a masked value on purpose, each must
                   see both domains and is labelled share 0
    MERGE_OUTPUT   the one output that carries both domains at different times, or None, and
                   when set a cell that reads a value of both domains may drive only this port

These names are optional:

    GADGET         may also be a tuple of module names, or None for a unit without gadgets
    DECISIONS      name fragments of registers that open a public decision on purpose, such as
                   the accept bit of a rejection sampler, each must see both domains and is public
    CLOCK_GATE     module name of the clock gate wrapper, kept as a box (dpk_clk_gate)
    ENTRY_REGISTERS  name fragments of registers that each hold one value of a group whose values
                   must never meet, such as the arithmetic shares of one multiplier chunk, each
                   fragment its own entry, or a dict of fragment to entry name where several
                   registers hold values that may meet
    ENTRY_BUSES    input port to low bits, and register name fragments, that carry every entry of
                   the group in turn and return to zero between them
    ENTRY_MASKED   name fragments of registers that add a fresh mask word to entries, whose
                   output carries no entry and whose input cone is left to the unit's checkers

The run fails when a register depends on both domains, when a gadget share input leaves its
domain, when a register enable, a reset or a control bit of an output depends on either domain,
when a gadget or clock gate enable or clear, or a register clock, depends on either domain,
when a mixed value reaches anything but the merge output, when the netlist holds a storage cell
that the labelling does not know, or when a named port, the gadget, a register or an opening is
missing. A register enable is an enable port or the select of any multiplexer on a path from the
register output back to its data input, so a hold multiplexer whose select depends on a share fails
even when the register and the select are of the same domain. With entries given, the run also
fails when the input cone of a register or an output reaches two entries, counting each
bus as one more entry, so a hold multiplexer between a bus and an entry register fails.
This is a check of dependence only. It trusts the gadgets and says nothing about glitches
inside a cone that stays in one domain, about randomness reuse or about transitions.
"""

import json
import runpy
import sys

FACTS = ("TOP", "SHARE_INPUTS", "OUTPUTS", "GADGET", "OPENINGS", "MERGE_OUTPUT")
OPTIONAL = {"DECISIONS": (), "CLOCK_GATE": "dpk_clk_gate", "ENTRY_REGISTERS": (), "ENTRY_BUSES": {},
            "ENTRY_MASKED": ()}
GADGET_PORTS = {"a0_i": {0}, "b0_i": {0}, "a1_i": {1}, "b1_i": {1}, "rand_i": set(),
                "ref_rand_i": set(), "mul_rand_i": set()}
GADGET_OUTPUTS = {"q0_o": 0, "q1_o": 1, "a0_o": 0, "a1_o": 1, "b0_o": 0, "b1_o": 1}
BOX_CLOCKS = ("clk_i", "rst_ni")
BUS = "bus"
FLOPS = {"$dff", "$adff", "$aldff", "$dffe", "$adffe", "$aldffe", "$sdff", "$sdffe", "$sdffce"}
FLOP_DATA = ("D", "AD")
FLOP_CONTROLS = ("EN", "SRST", "ARST", "ALOAD")
FLOP_CLOCK = "CLK"
MUXES = ("$mux", "$pmux")
MAX_MUX_DEPTH = 64
UNHANDLED = {"$dlatch", "$adlatch", "$dffsr", "$dffsre", "$sr", "$mem", "$mem_v2", "$memrd",
             "$memrd_v2", "$memwr", "$memwr_v2", "$meminit", "$meminit_v2"}
ROM_CELLS = {"$memrd", "$memrd_v2", "$meminit", "$meminit_v2"}
WRITE_CELLS = {"$memwr", "$memwr_v2", "$mem", "$mem_v2"}
BITWISE = {"$and", "$or", "$xor", "$xnor"}
MAX_PRINTED = 40


def slices(spec):
    """(label, lowest bit, bits) slices of a port from its facts entry."""
    if isinstance(spec, tuple) and len(spec) == 2 and isinstance(spec[1], int):
        return [(spec[0], 0, spec[1])]
    return [tuple(part) for part in spec]


def bit_label(spec, index, default):
    """Label of one bit of a port from its facts entry, default outside every slice."""
    for label, low, width in slices(spec):
        if low <= index < low + width:
            return label
    return default


def port_width(spec):
    return max(low + width for _, low, width in slices(spec))


def load_facts(path):
    """The unit's facts, or SystemExit when one is missing or of the wrong shape."""
    found = runpy.run_path(path)
    missing = [name for name in FACTS if name not in found]
    if missing:
        sys.exit(f"FAIL domains: {path} does not set {', '.join(missing)}")
    facts = {name: found[name] for name in FACTS}
    for name, default in OPTIONAL.items():
        facts[name] = found.get(name, default)
    gadget = facts["GADGET"]
    facts["GADGET"] = () if gadget is None else (gadget,) if isinstance(gadget, str) else gadget
    for name, spec in facts["SHARE_INPUTS"].items():
        for domain, low, width in slices(spec):
            if domain not in (0, 1) or width <= 0 or low < 0:
                sys.exit(f"FAIL domains: share input {name} has domain {domain}, width {width}")
    merge = facts["MERGE_OUTPUT"]
    for name, spec in facts["OUTPUTS"].items():
        for allowed, low, width in slices(spec):
            if not allowed or not allowed <= {0, 1} or width <= 0 or low < 0:
                sys.exit(f"FAIL domains: output {name} allows {sorted(allowed)}, width {width}")
            if allowed == {0, 1} and name != merge:
                sys.exit(f"FAIL domains: output {name} allows both domains but is not "
                         "MERGE_OUTPUT")
    if merge is not None and not any(a == {0, 1} for a, _, _ in
                                     slices(facts["OUTPUTS"].get(merge, []))):
        sys.exit(f"FAIL domains: MERGE_OUTPUT {merge} is not listed with both domains")
    entries = facts["ENTRY_REGISTERS"]
    if not isinstance(entries, dict):
        facts["ENTRY_REGISTERS"] = {fragment: fragment for fragment in entries}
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


def module_of(kind, names):
    """True when a cell of type kind is an instance of one of the named modules."""
    return any(kind == name or kind.startswith(name + "$") for name in names)


class Unit:
    """Labelled netlist of one unit.

    With entries False the labels are the share domains 0 and 1; with entries True they are the
    entry fragments and the bus, and gadgets pass every input label on to their outputs.
    """

    def __init__(self, netlist, facts, entries=False):
        self.facts = facts
        self.entries = entries
        top = netlist["modules"][facts["TOP"]]
        self.ports = top["ports"]
        self.cells = top["cells"]
        self.label = {}
        self.readers = {}
        self.driver = {}
        # a memory that is never written is a constant table, read like any other cell
        written = {c.get("parameters", {}).get("MEMID") for c in self.cells.values()
                   if c["type"] in WRITE_CELLS}
        self.tables = {name for name, c in self.cells.items() if c["type"] in ROM_CELLS
                       and c.get("parameters", {}).get("MEMID") not in written}

    def is_gadget(self, cell):
        return module_of(cell["type"], self.facts["GADGET"])

    def is_clock_gate(self, cell):
        return module_of(cell["type"], (self.facts["CLOCK_GATE"],))

    def is_opening(self, name):
        return any(fragment in name for fragment in self.facts["OPENINGS"])

    def is_decision(self, name):
        return any(fragment in name for fragment in self.facts["DECISIONS"])

    def entry_of(self, name):
        """Fixed label of a register that holds an entry or carries the bus, or None."""
        for fragment, entry in self.facts["ENTRY_REGISTERS"].items():
            if fragment in name:
                return entry
        for fragment in self.facts["ENTRY_BUSES"]:
            if fragment not in self.ports and fragment in name:
                return BUS
        return None

    def is_masked(self, name):
        return any(fragment in name for fragment in self.facts["ENTRY_MASKED"])

    def direction(self, cell, port):
        if self.is_gadget(cell):
            return "output" if port in GADGET_OUTPUTS else "input"
        if self.is_clock_gate(cell):
            return "output" if port == "clk_o" else "input"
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
        buses = self.facts["ENTRY_BUSES"]
        for name, port in self.ports.items():
            if port["direction"] != "input":
                continue
            if self.entries:
                width = buses.get(name) or 0
                for index, bit in enumerate(port["bits"]):
                    self.label[bit] = {BUS} if index < width else set()
                continue
            spec = shares.get(name, [])
            for index, bit in enumerate(port["bits"]):
                domain = bit_label(spec, index, None)
                self.label[bit] = {domain} if domain is not None else set()

        drivers = set()
        for name, cell in self.cells.items():
            for port, bits in cell["connections"].items():
                output = self.direction(cell, port) == "output"
                for index, bit in enumerate(bits):
                    if isinstance(bit, str):
                        continue
                    if output:
                        drivers.add(bit)
                        self.driver[bit] = (name, port, index)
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
            if self.is_clock_gate(cell):
                # a gated clock carries no data, its enable is checked on its own
                pass
            elif self.is_gadget(cell) and not self.entries:
                for port, domain in GADGET_OUTPUTS.items():
                    outputs[port] = {domain}
            elif self.is_gadget(cell):
                value = self.bits_label([b for p, bits in conn.items()
                                         if p not in GADGET_OUTPUTS for b in bits])
                for port in GADGET_OUTPUTS:
                    outputs[port] = value
            elif kind in FLOPS:
                # bit by bit, each output takes its own data bit and the shared controls
                fixed = self.entry_of(name) if self.entries else (
                    {0} if self.is_opening(name) else set() if self.is_decision(name) else None)
                if isinstance(fixed, str):
                    fixed = {fixed}
                elif self.entries and self.is_masked(name):
                    fixed = set()
                controls = self.flop_controls(conn)
                for index, bit in enumerate(conn["Q"]):
                    update(bit, fixed if fixed is not None
                           else controls | self.flop_data(conn, index))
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

    def hold_selects(self, flop_name, data_bit, own_bit):
        """Select bits of the multiplexers on paths from a register output back to one of its data
        input bits, found through multiplexer data inputs only."""
        selects = set()
        memo = {}

        def reaches(bit, depth):
            if isinstance(bit, str):
                return False
            if bit == own_bit:
                return True
            if bit in memo or depth > MAX_MUX_DEPTH:
                return memo.get(bit, False)
            memo[bit] = False
            source = self.driver.get(bit)
            if source is None:
                return False
            name, port, index = source
            cell = self.cells[name]
            if cell["type"] not in MUXES or port != "Y":
                return False
            conn = cell["connections"]
            width = len(conn["Y"])
            branches = [conn["A"][index]] + [conn["B"][k * width + index]
                                             for k in range(len(conn["B"]) // width)]
            found = False
            for branch in branches:
                if reaches(branch, depth + 1):
                    found = True
            if found:
                selects.update(b for b in conn["S"] if not isinstance(b, str))
            memo[bit] = found
            return found

        reaches(data_bit, 0)
        return selects

    def flop_enable(self, name, conn):
        """Labels of every enable of a register, its port and its hold multiplexers."""
        enable = self.bits_label(conn.get("EN", []))
        for port in FLOP_DATA:
            for data_bit, own_bit in zip(conn.get(port, []), conn["Q"]):
                enable |= self.bits_label(self.hold_selects(name, data_bit, own_bit))
        return enable

    def check_cells(self, faults):
        counts = {"registers": 0, "gadgets": 0, "opening registers": 0, "decision registers": 0}
        merge = self.facts["MERGE_OUTPUT"]
        merge_bits = set()
        if merge in self.ports:
            merge_bits = {b for b in self.ports[merge]["bits"] if not isinstance(b, str)}
        matched = set()

        for name, cell in self.cells.items():
            kind = cell["type"]
            conn = cell["connections"]
            opening = kind in FLOPS and self.is_opening(name)
            decision = kind in FLOPS and self.is_decision(name)
            if kind in UNHANDLED and name not in self.tables:
                faults.append(f"storage cell {name} of type {kind} is not labelled")
            if kind in FLOPS:
                counts["registers"] += 1
                controls = self.flop_controls(conn)
                if controls:
                    faults.append(f"register {name} has controls that depend on "
                                  f"{sorted(controls)}")
                enable = self.flop_enable(name, conn)
                if enable:
                    faults.append(f"register {name} has an enable that depends on "
                                  f"{sorted(enable)}")
                clock = self.bits_label(conn.get(FLOP_CLOCK, []))
                if clock:
                    faults.append(f"register {name} has a clock that depends on {sorted(clock)}")
                data = [self.flop_data(conn, i) for i in range(len(conn["Q"]))]
                if opening or decision:
                    counts["opening registers" if opening else "decision registers"] += 1
                    matched |= {f for f in tuple(self.facts["OPENINGS"]) + tuple(self.facts["DECISIONS"])
                                if f in name}
                    if set().union(*data) != {0, 1}:
                        faults.append(f"opening {name} sees {sorted(set().union(*data))}")
                elif any(d == {0, 1} for d in data):
                    faults.append(f"register {name} depends on both shares")
            elif self.is_gadget(cell):
                counts["gadgets"] += 1
                for port, bits in conn.items():
                    if self.direction(cell, port) != "input" or port in BOX_CLOCKS:
                        continue
                    got = self.bits_label(bits)
                    allowed = GADGET_PORTS.get(port, set())
                    if not got <= allowed:
                        what = "input" if port in GADGET_PORTS else "control"
                        faults.append(f"gadget {name} {what} {port} sees {sorted(got)}")
            elif self.is_clock_gate(cell):
                got = self.bits_label(conn.get("en_i", []))
                if got:
                    faults.append(f"clock gate {name} has an enable that depends on {sorted(got)}")

            # a value of both domains may only flow on to the merge output
            if merge is None or opening or decision:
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

        for fragment in tuple(self.facts["OPENINGS"]) + tuple(self.facts["DECISIONS"]):
            if fragment not in matched:
                faults.append(f"opening {fragment} matches no register")
        return counts

    def check_entries(self, faults):
        """Entry labelling only: no register input cone and no output reaches two entries."""
        counts = {entry: 0 for entry in self.facts["ENTRY_REGISTERS"].values()}
        counts[BUS] = 0
        masked = set()
        for name, cell in self.cells.items():
            kind = cell["type"]
            conn = cell["connections"]
            if kind in FLOPS:
                held = self.entry_of(name)
                if held is not None:
                    counts[held] += 1
                if self.is_masked(name):
                    masked |= {f for f in self.facts["ENTRY_MASKED"] if f in name}
                    continue
                for index in range(len(conn["Q"])):
                    seen = self.flop_controls(conn) | self.flop_data(conn, index)
                    seen |= self.bits_label(conn.get(FLOP_CLOCK, []))
                    if len(seen) > 1:
                        faults.append(f"register {name} has an input cone that reaches "
                                      f"{sorted(seen)}")
                        break
                continue
        for name, port in self.ports.items():
            if port["direction"] != "output":
                continue
            for bit in port["bits"]:
                seen = self.label.get(bit, set()) if not isinstance(bit, str) else set()
                if len(seen) > 1:
                    faults.append(f"output {name} reaches {sorted(seen)}")
                    break
        for fragment in self.facts["ENTRY_MASKED"]:
            if fragment not in masked:
                faults.append(f"masked register {fragment} matches no register")
        for entry, count in counts.items():
            if count == 0 and (entry != BUS or any(f not in self.ports
                                                   for f in self.facts["ENTRY_BUSES"])):
                faults.append(f"entry {entry} matches no register")
        return sum(counts.values())

    def check_outputs(self, faults):
        outputs = self.facts["OUTPUTS"]
        for name, port in self.ports.items():
            if port["direction"] != "output":
                continue
            spec = outputs.get(name, [])
            for index, bit in enumerate(port["bits"]):
                got = self.label.get(bit, set()) if not isinstance(bit, str) else set()
                allowed = bit_label(spec, index, None)
                if not got <= (allowed or set()):
                    part = "data" if allowed is not None else "control"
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
    for name, spec in facts["SHARE_INPUTS"].items():
        port = unit.ports.get(name)
        width = port_width(spec)
        if port is not None and (port["direction"] != "input" or len(port["bits"]) < width):
            faults.append(f"share input {name} is not an input of at least {width} bits")
    for name, spec in facts["OUTPUTS"].items():
        port = unit.ports.get(name)
        width = port_width(spec)
        if port is not None and (port["direction"] != "output" or len(port["bits"]) < width):
            faults.append(f"output {name} is not an output of at least {width} bits")

    for name, width in facts["ENTRY_BUSES"].items():
        port = unit.ports.get(name)
        if port is None and not width:
            continue
        if port is None:
            faults.append(f"entry bus {name} is not on {facts['TOP']}")
        elif (port["direction"] != "input" or len(port["bits"]) < width):
            faults.append(f"entry bus {name} is not an input of at least {width} bits")

    unit.seed()
    unit.propagate()
    counts = unit.check_cells(faults)
    unit.check_outputs(faults)
    for what, count in counts.items():
        optional = {"opening registers": "OPENINGS", "decision registers": "DECISIONS",
                    "gadgets": "GADGET"}
        if count == 0 and (what not in optional or facts[optional[what]]):
            faults.append(f"no {what} found in {facts['TOP']}")

    if facts["ENTRY_REGISTERS"]:
        entry_unit = Unit(netlist, facts, entries=True)
        entry_unit.seed()
        entry_unit.propagate()
        counts["entry registers"] = entry_unit.check_entries(faults)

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
