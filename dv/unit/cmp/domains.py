"""Share domains of every register and output of dpk_cmp, from its elaborated netlist.

Each bit is labelled with the share domains it depends on: 0 for values computed from share 0
inputs, 1 for share 1 inputs, none for controls, the received words and randomness. Labels flow
through every cell until they settle, bit by bit through registers, multiplexers and bitwise cells,
and from all inputs to all outputs through the other cells. An HPC3 gadget is kept as a box and is
the only place where the domains meet inside the unit: its inputs must keep to their own domains and
its outputs start afresh in them.

The key port's data bus carries share 0 and share 1 at different times, so it is the one output
allowed to depend on both. Every register behind it must still keep to one domain, and no cell
whose output depends on both domains may feed anything but that port.

The run fails when a register depends on both domains, when a gadget input leaves its domain, when
a register enable, a handshake, a draw, done or any control field of an output depends on either
domain, when a mixed value reaches anything but the key data port, or when the netlist holds a
storage cell that the labelling does not know. This is a check of dependence only. It trusts the
gadgets and says nothing about glitches inside a cone, about randomness reuse or about transitions.
"""

import json
import sys

TOP = "dpk_cmp"
DATA_W = 64
# stream inputs whose data bits carry a share; valid, last and strb are controls
SHARE0_INPUTS = {"acc_cmp_strm0_i", "scratch_cmp_strm0_i"}
SHARE1_INPUTS = {"acc_cmp_strm1_i", "scratch_cmp_strm1_i"}
# outputs and the domains their data bits may depend on; all other bits must be public
OUTPUT_DATA = {
    "cmp_scratch_strm0_o": ({0}, DATA_W),
    "cmp_scratch_strm1_o": ({1}, DATA_W),
    "key_data_o": ({0, 1}, 256),
}
MERGE_OUTPUT = "key_data_o"
GADGET_PREFIX = "dpk_hpc3_and$"
GADGET_PORTS = {"a0_i": {0}, "b0_i": {0}, "a1_i": {1}, "b1_i": {1}, "rand_i": set()}
GADGET_OUTPUTS = {"q0_o": 0, "q1_o": 1}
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
    if kind == "$bwmux" and len(conn["A"]) == width:
        return [[conn["A"][i], conn["B"][i], conn["S"][i]] for i in range(width)]
    if kind in BITWISE and len(conn["A"]) == width and len(conn["B"]) == width:
        return [[conn["A"][i], conn["B"][i]] for i in range(width)]
    if kind in ("$not", "$pos", "$buf") and len(conn["A"]) == width:
        return [[conn["A"][i]] for i in range(width)]
    return None


def main():
    netlist = json.load(open(sys.argv[1]))
    top = netlist["modules"][TOP]
    ports = top["ports"]
    label = {}
    drivers = {}
    readers = {}
    for name, port in ports.items():
        if port["direction"] != "input":
            continue
        domain = {0} if name in SHARE0_INPUTS else {1} if name in SHARE1_INPUTS else set()
        for index, bit in enumerate(port["bits"]):
            label[bit] = set(domain) if index < DATA_W else set()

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
            shared = bits_label([b for p in FLOP_INPUTS - {"D", "AD"} if p in conn
                                 for b in conn[p]])
            for index, bit in enumerate(conn["Q"]):
                if not isinstance(bit, str):
                    update(bit, shared | bits_label(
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
    flops = gadgets = 0
    merge_bits = set(b for b in ports[MERGE_OUTPUT]["bits"] if not isinstance(b, str))
    for name, cell in cells.items():
        kind = cell["type"]
        conn = cell["connections"]
        if kind in UNHANDLED:
            faults.append(f"storage cell {name} of type {kind} is not labelled")
        if kind in FLOPS:
            flops += 1
            shared = bits_label([b for p in FLOP_INPUTS - {"D", "AD"} if p in conn
                                 for b in conn[p]])
            if shared:
                faults.append(f"register {name} has controls that depend on {sorted(shared)}")
            data = [bits_label([conn[p][i] for p in ("D", "AD") if p in conn])
                    for i in range(len(conn["Q"]))]
            if any(d == {0, 1} for d in data):
                faults.append(f"register {name} depends on both shares")
        elif kind.startswith(GADGET_PREFIX):
            gadgets += 1
            for port, allowed in GADGET_PORTS.items():
                got = bits_label(conn.get(port, []))
                if not got <= allowed:
                    faults.append(f"gadget {kind} input {port} sees {sorted(got)}")
        # a value of both domains may only flow on to the key data port
        for port, bits in conn.items():
            direction = cell.get("port_directions", {}).get(port)
            if kind.startswith(GADGET_PREFIX):
                direction = "output" if port in GADGET_OUTPUTS else "input"
            if direction != "input":
                continue
            for bit in bits:
                if isinstance(bit, str) or label.get(bit, set()) != {0, 1}:
                    continue
                ends = cell.get("port_directions", {}).get("Y") == "output" and all(
                    b in merge_bits for b in conn.get("Y", []) if not isinstance(b, str))
                if not ends:
                    faults.append(f"cell {name} ({kind}) reads a value of both shares")
                    break

    for name, port in ports.items():
        if port["direction"] != "output":
            continue
        allowed, width = OUTPUT_DATA.get(name, (set(), 0))
        for index, bit in enumerate(port["bits"]):
            got = label.get(bit, set()) if not isinstance(bit, str) else set()
            if not got <= (allowed if index < width else set()):
                faults.append(f"output {name} bit {index} depends on {sorted(got)}")
                break

    for fault in faults[:40]:
        print(fault)
    print(f"{flops} registers, {gadgets} gadgets, {len(faults)} faults")
    if faults or flops == 0 or gadgets == 0:
        print("FAIL domains")
        sys.exit(1)
    print("PASS domains")


if __name__ == "__main__":
    main()
