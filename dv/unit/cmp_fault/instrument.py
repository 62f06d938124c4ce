#!/usr/bin/env python3
import argparse
import json
import re
import sys

REGISTER_TYPES = {"$dff", "$adff", "$aldff", "$dffsr"}
OTHER_STATE_TYPES = {
    "$dffe", "$adffe", "$aldffe", "$dffsre", "$sdff", "$sdffe", "$sdffce", "$dlatch", "$adlatch",
    "$dlatchsr", "$sr", "$ff",
}


def fail(message):
    print(f"FAIL instrument: {message}")
    sys.exit(1)


def width_param(value):
    return format(value, "032b")


def read_count(path):
    text = open(path).read()
    match = re.search(r"(\d+)\s+objects", text)
    if not match:
        fail(f"no register count in {path}")
    return int(match.group(1))


def best_names(module):
    names = {}
    for name, net in module["netnames"].items():
        hidden = net.get("hide_name", 0) or name.startswith("$")
        for offset, bit in enumerate(net["bits"]):
            if isinstance(bit, str):
                continue
            offset_value = offset + int(net.get("offset", 0))
            rank = (hidden, not name.endswith("_q"), name.count("."), len(name))
            if bit not in names or rank < names[bit][0]:
                names[bit] = (rank, name, offset_value)
    return {bit: (name, offset) for bit, (_, name, offset) in names.items()}


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--top", required=True)
    parser.add_argument("--flops", required=True, help="register bit count of the netlist")
    parser.add_argument("--module", required=True, help="name of the instrumented module")
    parser.add_argument("--out-json", required=True)
    parser.add_argument("--out-map", required=True)
    parser.add_argument("--out-list", required=True)
    parser.add_argument("--require", action="append", default=[],
                        help="register that must be among the fault places")
    args = parser.parse_args()

    design = json.load(open(args.netlist))
    if args.top not in design["modules"]:
        fail(f"no module {args.top} in {args.netlist}")
    module = design["modules"][args.top]

    clock_bits = module["ports"].get("clk_i", {}).get("bits", [])
    if len(clock_bits) != 1:
        fail("the unit has no one-bit clk_i")
    clock_bit = clock_bits[0]

    used = [0]
    for net in module["netnames"].values():
        used.extend(b for b in net["bits"] if isinstance(b, int))
    for cell in module["cells"].values():
        for bits in cell["connections"].values():
            used.extend(b for b in bits if isinstance(b, int))
    next_bit = max(used) + 1

    def new_bits(count):
        nonlocal next_bit
        bits = list(range(next_bit, next_bit + count))
        next_bit += count
        return bits

    registers = []
    for name, cell in module["cells"].items():
        kind = cell["type"]
        if kind in REGISTER_TYPES:
            if cell["connections"]["CLK"] != [clock_bit]:
                fail(f"register {name} is not clocked by clk_i")
            if int(cell["parameters"]["CLK_POLARITY"], 2) != 1:
                fail(f"register {name} takes the falling edge")
            registers.append(name)
        elif not kind.startswith("$"):
            fail(f"cell {name} of type {kind} was not flattened")
        elif (kind in OTHER_STATE_TYPES or kind.startswith("$mem")
              or (kind.startswith("$_") and any(part in kind for part in ("FF", "LATCH", "SR")))):
            fail(f"cell {name} of type {kind} holds state but is not a supported register")

    names = best_names(module)
    entries = []
    for name in registers:
        for bit in module["cells"][name]["connections"]["Q"]:
            register, offset = names.get(bit, (name, 0))
            entries.append((register, offset, name, bit))
    entries.sort(key=lambda e: (e[0], e[1]))
    total = len(entries)
    if total == 0:
        fail("the netlist has no register")

    reached = {register for register, _, _, _ in entries}
    for register in args.require:
        if register not in reached:
            fail(f"register {register} is not among the fault places")

    netlist_count = read_count(args.flops)
    if total < netlist_count:
        fail(f"{total} register bits reached, the netlist has {netlist_count}")

    # A load multiplexer goes in front of every D input and a stuck-at multiplexer behind every Q.
    # The testbench makes a flip by loading a saved state with one bit inverted, and only it reads
    # the raw Q of a register bit (fault_state_o), so a stuck bit hides its raw value from the unit.
    index_of = {(cell, bit): i for i, (_, _, cell, bit) in enumerate(entries)}
    load_bits = new_bits(1)
    state_in = new_bits(total)
    stuck = new_bits(total)
    value = new_bits(total)
    state_out = [None] * total

    added = {}
    for name in registers:
        cell = module["cells"][name]
        q_bits = cell["connections"]["Q"]
        d_bits = cell["connections"]["D"]
        width = len(q_bits)
        order = [index_of[(name, bit)] for bit in q_bits]
        raw = new_bits(width)
        load = new_bits(width)
        for position, index in enumerate(order):
            state_out[index] = raw[position]

        added[f"{name}$fault_load"] = {
            "hide_name": 1,
            "type": "$mux",
            "parameters": {"WIDTH": width_param(width)},
            "attributes": {},
            "port_directions": {"A": "input", "B": "input", "S": "input", "Y": "output"},
            "connections": {
                "A": d_bits,
                "B": [state_in[i] for i in order],
                "S": load_bits,
                "Y": load,
            },
        }
        added[f"{name}$fault_stuck"] = {
            "hide_name": 1,
            "type": "$bwmux",
            "parameters": {"WIDTH": width_param(width)},
            "attributes": {},
            "port_directions": {"A": "input", "B": "input", "S": "input", "Y": "output"},
            "connections": {
                "A": raw,
                "B": [value[i] for i in order],
                "S": [stuck[i] for i in order],
                "Y": q_bits,
            },
        }
        cell["connections"]["D"] = load
        cell["connections"]["Q"] = raw

    module["cells"].update(added)
    ports = {
        "fault_load_i": ("input", load_bits),
        "fault_state_i": ("input", state_in),
        "fault_stuck_i": ("input", stuck),
        "fault_value_i": ("input", value),
        "fault_state_o": ("output", state_out),
    }
    for port, (direction, bits) in ports.items():
        module["ports"][port] = {"direction": direction, "bits": bits}
        module["netnames"][port] = {"hide_name": 0, "bits": bits, "attributes": {}}

    design["modules"] = {args.module: module}
    with open(args.out_json, "w") as out:
        json.dump(design, out)

    with open(args.out_map, "w") as out:
        out.write(f"localparam int unsigned FaultBits = {total};\n")
        out.write(f"localparam int unsigned NetlistBits = {netlist_count};\n")
        out.write("localparam string FaultName[FaultBits] = '{\n")
        out.write(",\n".join(f'    "{register}[{offset}]"' for register, offset, _, _ in entries))
        out.write("\n};\n")

    with open(args.out_list, "w") as out:
        for index, (register, offset, _, _) in enumerate(entries):
            out.write(f"{index}\t{register}\t{offset}\n")

    print(f"instrument: {total} register bits of {args.top} reached, "
          f"the netlist has {netlist_count}")


if __name__ == "__main__":
    main()
