"""Share domains of every register and output of dpk_rm, from its elaborated netlist.

Each bit is labelled with the share domains it depends on: 0 for values computed from share 0
inputs, 1 for share 1 inputs, none for controls, parameters and randomness. Labels flow through
every cell until they settle, bit by bit through registers, multiplexers and bitwise cells, and
from all inputs to all outputs through the other cells. An HPC2 gadget is kept as a box and is the
only place where the domains meet: its inputs must keep to their own domains and its outputs start
afresh in them. The single other meeting point is the opening of x - r in the bit conversion,
whose register is labelled share 0 on purpose.

The run fails when a register or output port depends on both domains, when a gadget input leaves
its domain, when a register enable, an address, a handshake or done depends on either domain, or
when the netlist holds a storage cell that the labelling does not know. This is a check of
dependence only. It trusts the gadgets and says nothing about glitches inside a cone that stays in
one domain, about randomness reuse or about transitions.
"""

import json
import sys

# share inputs and how many of their low bits carry the share; valid and last of a symbol are
# controls
SHARE0_INPUTS = {"acc0_rm_rdata_i": 64, "rs_rm_sym0_i": 8}
SHARE1_INPUTS = {"acc1_rm_rdata_i": 64, "rs_rm_sym1_i": 8}
OUTPUT_DOMAIN = {
    "rm_rs_sym0_o": {0},
    "rm_rs_sym1_o": {1},
    "rm_acc0_wr_o": {0},
    "rm_acc1_wr_o": {1},
}
GADGET_PREFIX = "dpk_hpc2_and$"
GADGET_PORTS = {"a0_i": {0}, "b0_i": {0}, "a1_i": {1}, "b1_i": {1}, "rand_i": set()}
GADGET_OUTPUTS = {"q0_o": 0, "q1_o": 1}
# the opened x - r of each conversion lane belongs to share 0 by construction
OPENINGS = ("u_b2a.$driver$arith0_s4",)
FLOPS = {"$dff", "$adff", "$aldff", "$dffe", "$adffe", "$aldffe", "$sdff", "$sdffe", "$sdffce"}
FLOP_INPUTS = {"D", "EN", "AD", "SRST", "ARST", "ALOAD"}
UNHANDLED = {"$dlatch", "$adlatch", "$dffsr", "$dffsre", "$sr", "$mem", "$mem_v2", "$memrd",
             "$memrd_v2", "$memwr", "$memwr_v2", "$meminit", "$meminit_v2"}


BITWISE = {"$and", "$or", "$xor", "$xnor"}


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
    if kind in BITWISE and len(conn["A"]) == width and len(conn["B"]) == width:
        return [[conn["A"][i], conn["B"][i]] for i in range(width)]
    if kind in ("$not", "$pos", "$buf") and len(conn["A"]) == width:
        return [[conn["A"][i]] for i in range(width)]
    return None


def main():
    netlist = json.load(open(sys.argv[1]))
    top = netlist["modules"]["dpk_rm"]
    label = {}
    drivers = {}
    readers = {}
    for name, port in top["ports"].items():
        if port["direction"] != "input":
            continue
        domain, width = set(), 0
        if name in SHARE0_INPUTS:
            domain, width = {0}, SHARE0_INPUTS[name]
        elif name in SHARE1_INPUTS:
            domain, width = {1}, SHARE1_INPUTS[name]
        for index, bit in enumerate(port["bits"]):
            label[bit] = set(domain) if index < width else set()

    cells = top["cells"]
    for name, cell in cells.items():
        for port, bits in cell["connections"].items():
            direction = cell.get("port_directions", {}).get(port)
            if cell["type"].startswith(GADGET_PREFIX):
                direction = "output" if port in GADGET_OUTPUTS else "input"
            for bit in bits:
                if isinstance(bit, str):
                    continue
                if direction == "output":
                    drivers[bit] = (name, port)
                else:
                    readers.setdefault(bit, set()).add(name)

    def bits_label(bits):
        result = set()
        for bit in bits:
            if not isinstance(bit, str):
                result |= label.get(bit, set())
        return result

    # start every driven bit empty, then propagate to a fixed point
    for bit in drivers:
        label.setdefault(bit, set())
    pending = list(cells)
    queued = set(pending)

    def update(bit, value):
        if not value <= label[bit]:
            label[bit] |= value
            for reader in readers.get(bit, ()):
                if reader not in queued:
                    queued.add(reader)
                    pending.append(reader)
    while pending:
        name = pending.pop()
        queued.discard(name)
        cell = cells[name]
        kind = cell["type"]
        conn = cell["connections"]
        outputs = {}
        if kind.startswith(GADGET_PREFIX):
            for port, domain in GADGET_OUTPUTS.items():
                outputs[port] = {domain}
        elif kind in FLOPS:
            # bit by bit: each output takes its own data bit and the shared controls
            opening = any(o in name for o in OPENINGS)
            shared = bits_label([b for p in FLOP_INPUTS - {"D", "AD"} if p in conn
                                 for b in conn[p]])
            for index, bit in enumerate(conn["Q"]):
                if not isinstance(bit, str):
                    update(bit, {0} if opening else shared | bits_label(
                        [conn[p][index] for p in ("D", "AD") if p in conn]))
        elif bitwise_inputs(cell) is not None:
            for bit, sources in zip(conn["Y"], bitwise_inputs(cell)):
                if not isinstance(bit, str):
                    update(bit, bits_label(sources))
        else:
            directions = cell.get("port_directions", {})
            value = bits_label([b for p, bits in conn.items() if directions.get(p) == "input"
                                for b in bits])
            for port, direction in directions.items():
                if direction == "output":
                    outputs[port] = value
        for port, value in outputs.items():
            for bit in conn.get(port, []):
                if not isinstance(bit, str):
                    update(bit, value)

    faults = []
    flops = mixed_openings = 0
    for name, cell in cells.items():
        kind = cell["type"]
        conn = cell["connections"]
        if kind in UNHANDLED:
            faults.append(f"storage cell {name} of type {kind} is not labelled")
        if kind in FLOPS:
            flops += 1
            shared = bits_label([b for p in FLOP_INPUTS - {"D", "AD"} if p in conn
                                 for b in conn[p]])
            opening = any(o in name for o in OPENINGS)
            if shared:
                faults.append(f"register {name} has controls that depend on {sorted(shared)}")
            data = [bits_label([conn[p][i] for p in ("D", "AD") if p in conn])
                    for i in range(len(conn["Q"]))]
            if opening:
                mixed_openings += 1
                if set().union(*data) != {0, 1}:
                    faults.append(f"opening {name} sees {sorted(set().union(*data))}")
            elif any(d == {0, 1} for d in data):
                faults.append(f"register {name} depends on both shares")
        elif kind.startswith(GADGET_PREFIX):
            for port, allowed in GADGET_PORTS.items():
                got = bits_label(conn.get(port, []))
                if not got <= allowed:
                    faults.append(f"gadget {kind} input {port} sees {sorted(got)}")

    for name, port in top["ports"].items():
        if port["direction"] != "output":
            continue
        got = bits_label(port["bits"])
        allowed = OUTPUT_DOMAIN.get(name, set())
        if name in OUTPUT_DOMAIN:
            # valid and last of a symbol, and chip select and address of a write, are controls
            control_bits = port["bits"][-2:] if name.startswith("rm_rs_sym") else \
                port["bits"][-11:]
            control = bits_label(control_bits)
            if control:
                faults.append(f"output {name} controls depend on {sorted(control)}")
        if not got <= allowed:
            faults.append(f"output {name} depends on {sorted(got)}, allowed {sorted(allowed)}")

    for fault in faults[:40]:
        print(fault)
    print(f"{flops} registers, {mixed_openings} opening registers, {len(faults)} faults")
    if faults or flops == 0 or mixed_openings == 0:
        print("FAIL domains")
        sys.exit(1)
    print("PASS domains")


if __name__ == "__main__":
    main()
