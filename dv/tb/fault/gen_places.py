#!/usr/bin/env python3
"""Writes top_fault_places.svh, the fault places of the top-level campaign.

Every flop under the dpk_cmp instance is listed from the elaborated design (Yosys with read_slang),
so no register is left out by hand. The sequencer, route and scratch places are the paths of the
verification hooks, given below. Run from the repository root:

    python3 dv/tb/fault/gen_places.py [--check]
"""
import argparse
import json
import pathlib
import re
import subprocess
import sys
import tempfile

OUT = pathlib.Path("dv/tb/fault/top_fault_places.svh")
INSTANCE = "u_cmp"
VALUE_W = 512

# Registers take their deposit by a plain write from the testbench, which holds exactly like a
# force released in the same time step. Verilator builds a force on a register of a gadget module
# into every forced copy of it, which made the whole shared build run at half speed.
DEPOSIT_BY_FORCE = False

# kinds: a register takes a deposit that holds until it is next written, a port is forced at the
# consumer while its source is read, and a net is forced in place and released to be read again
REG, PORT, NET = 0, 1, 2

# (group, kind, target, source) of the hooks
HOOKS = [
    ("seq pc", REG, "dut.u_seq.pc_q", None),
    ("seq step", REG, "dut.u_seq.step_q", None),
    ("seq step", REG, "dut.u_seq.step_next_q", None),
    ("seq cmp command", REG, "dut.u_seq.cmd_q.cmp", None),
    ("route selects", REG, "dut.u_seq.cmd_q.route.acc_to_cmp", None),
    ("route selects", REG, "dut.u_seq.cmd_q.route.ct_to_cmp", None),
    ("route selects", REG, "dut.u_seq.cmd_q.route.keccak_to_cmp", None),
    ("route selects", REG, "dut.u_seq.cmd_q.route.dma_wr_src", None),
    ("route selects", REG, "dut.u_seq.cmd_q.route.dma_share", None),
    ("route selects", REG, "dut.u_seq.cmd_q.route.scratch_to_cmp", None),
    ("route selects", REG, "dut.u_route.sqz_cmp_count_q", None),
    ("route selects", NET, "dut.u_route.sqz_to_cmp", None),
    ("route selects", NET, "dut.u_route.align_src", None),
    ("route selects", NET, "dut.u_route.cmp_from_scratch", None),
    ("scratch selects", REG, "dut.u_seq.cmd_q.route.scratch_rd_base", None),
    ("scratch selects", REG, "dut.u_seq.cmd_q.route.scratch_rd_words", None),
    ("scratch selects", REG, "dut.u_seq.cmd_q.route.scratch_rd_pass", None),
    ("scratch selects", REG, "dut.u_seq.cmd_q.route.scratch_src", None),
    ("scratch selects", REG, "dut.u_seq.cmd_q.route.scratch_wr_base", None),
    ("scratch selects", NET, "dut.u_route.scratch_rd_addr", None),
    ("scratch selects", NET, "dut.u_route.scratch_rd_cs0", None),
    ("scratch selects", NET, "dut.u_route.scratch_rd_cs1", None),
    ("scratch selects", REG, "dut.u_route.scratch_wr_addr_q", None),
    ("scratch selects", NET, "dut.u_route.scratch_wr_valid", None),
    ("scratch selects", REG, "dut.u_route.scratch_wr_busy_q", None),
    ("scratch selects", PORT, "dut.u_scratch0.cs_i", "dut.scratch0_req.cs"),
    ("scratch selects", PORT, "dut.u_scratch0.we_i", "dut.scratch0_req.we"),
    ("scratch selects", PORT, "dut.u_scratch0.addr_i", "dut.scratch0_req.addr"),
    ("scratch selects", PORT, "dut.u_scratch1.cs_i", "dut.scratch1_req.cs"),
    ("scratch selects", PORT, "dut.u_scratch1.we_i", "dut.scratch1_req.we"),
    ("scratch selects", PORT, "dut.u_scratch1.addr_i", "dut.scratch1_req.addr"),
    ("cmp streams", PORT, "dut.u_cmp.acc_cmp_strm0_i", "dut.acc_cmp_strm0"),
    ("cmp streams", PORT, "dut.u_cmp.acc_cmp_strm1_i", "dut.acc_cmp_strm1"),
    ("cmp streams", PORT, "dut.u_cmp.ct_cmp_strm_i", "dut.ct_cmp_strm"),
    ("cmp streams", PORT, "dut.u_cmp.keccak_cmp_strm0_i", "dut.keccak_cmp_strm0"),
    ("cmp streams", PORT, "dut.u_cmp.keccak_cmp_strm1_i", "dut.keccak_cmp_strm1"),
    ("cmp streams", PORT, "dut.u_cmp.scratch_cmp_strm0_i", "dut.scratch_cmp_strm0"),
    ("cmp streams", PORT, "dut.u_cmp.scratch_cmp_strm1_i", "dut.scratch_cmp_strm1"),
]

# dpk_cmp's flops by the names the enumeration gives them; a name that matches none is control
CMP_GROUPS = [
    ("cmp pass A", r"u_pass_a\."),
    ("cmp pass B", r"u_pass_b\."),
    ("cmp select", r"u_sel_"),
    ("cmp key registers", r"(bar|prime)[^.]*$"),
    ("cmp output register", r"out(_loads|[01])_q"),
    ("cmp control", r""),
]

# Yosys cannot read the alarm catch flop, which has two asynchronous controls, so it is read as a
# box. Only the flops under dpk_cmp are listed.
YOSYS_SCRIPT = """read_slang -f rtl/dpk.f --top dpk_top --blackboxed-module dpk_pulse_catch
hierarchy -top dpk_top
select -set keep t:$*dff* t:$*dlatch* t:$*sr* t:$mem* %u %u %u
select -set nets @keep %co1 w:* %i
delete t:* @keep %d
delete w:* @nets %d
write_json {json}
"""


def cmp_flops():
    """(variable, width) of every flop under the dpk_cmp instance."""
    with tempfile.TemporaryDirectory() as folder:
        json_path = pathlib.Path(folder) / "flops.json"
        script = pathlib.Path(folder) / "flops.ys"
        script.write_text(YOSYS_SCRIPT.format(json=json_path))
        run = subprocess.run(["yosys", "-q", "-s", str(script)], capture_output=True, text=True)
        if run.returncode != 0:
            sys.exit(f"yosys failed:\n{run.stdout[-3000:]}{run.stderr[-3000:]}")
        design = json.loads(json_path.read_text())
    module = design["modules"]["dpk_top"]
    owner = {}
    for name, net in module["netnames"].items():
        for bit in net["bits"]:
            if isinstance(bit, int):
                owner.setdefault(bit, set()).add(name)
    flops = {}
    for cell, body in module["cells"].items():
        outputs = body["connections"].get("Q", body["connections"].get("RD_DATA", []))
        nets = set().union(*(owner.get(bit, set()) for bit in outputs)) if outputs else set()
        if not any(net.startswith(INSTANCE + ".") for net in nets):
            continue
        if not body["type"].endswith("dff") or not cell.startswith("$driver$" + INSTANCE + "."):
            sys.exit(f"flop {cell} of type {body['type']} under {INSTANCE} cannot be named")
        variable = cell[len("$driver$"):]
        flops[variable] = flops.get(variable, 0) + len(outputs)
    if not flops:
        sys.exit(f"no flop found under {INSTANCE}")
    return sorted(flops.items(), key=lambda item: natural(item[0]))


def natural(name):
    return [int(part) if part.isdigit() else part for part in re.split(r"(\d+)", name)]


def cmp_group(variable):
    local = variable[len(INSTANCE) + 1:]
    for group, pattern in CMP_GROUPS:
        if re.search(pattern, local):
            return group
    return CMP_GROUPS[-1][0]


def render(places, flop_bits):
    groups = []
    for place in places:
        if place[0] not in groups:
            groups.append(place[0])
    lines = [
        "  // Generated by dv/tb/fault/gen_places.py from the elaborated design and the hook paths;",
        "  // run it again after a change of dpk_cmp's registers or of the hooks.",
        f"  localparam int unsigned FaultSignals = {len(places)};",
        f"  localparam int unsigned FaultGroups = {len(groups)};",
        f"  localparam int unsigned FaultValueW = {VALUE_W};",
        f"  localparam int unsigned FaultCmpFlopBits = {flop_bits};",
        "  localparam int unsigned FaultReg = 0;",
        "  localparam int unsigned FaultPort = 1;",
        "  localparam int unsigned FaultNet = 2;",
        "",
        "  typedef logic [FaultValueW-1:0] fault_value_t;",
        "",
        "  // right-hand sides of the forces, one per signal so that no force follows another's value",
        "  fault_value_t fault_drive[FaultSignals];",
        "",
    ]

    def case(header, body, default, footer):
        lines.append(header)
        lines.append("    case (signal)")
        for index, text in enumerate(body):
            lines.append(f"      {index}: {text}")
        lines.append(f"      default: {default}")
        lines.append("    endcase")
        lines.append(footer)
        lines.append("")

    case("  function automatic string fault_group_name(input int unsigned signal);",
         [f'return "{group}";' for group in groups], 'return "";', "  endfunction")
    case("  function automatic int unsigned fault_group(input int unsigned signal);",
         [f"return {groups.index(place[0])};" for place in places], "return 0;", "  endfunction")
    case("  function automatic int unsigned fault_kind(input int unsigned signal);",
         [f"return {['FaultReg', 'FaultPort', 'FaultNet'][place[1]]};" for place in places],
         "return FaultReg;", "  endfunction")
    case("  function automatic string fault_name(input int unsigned signal);",
         [f'return "{place[2]}";' for place in places], 'return "";', "  endfunction")
    case("  function automatic int unsigned fault_width(input int unsigned signal);",
         [f"return $bits({place[2]});" for place in places], "return 0;", "  endfunction")
    case("  // the value the fault starts from: the register, the port's source or the net itself\n"
         "  function automatic fault_value_t fault_read(input int unsigned signal);",
         [f"return fault_value_t'({place[3] or place[2]});" for place in places], "return '0;",
         "  endfunction")
    def put(index, place):
        target = place[2]
        if place[1] != REG:
            return f"force {target} = type({target})'(fault_drive[{index}]);"
        if DEPOSIT_BY_FORCE:
            return (f"begin force {target} = type({target})'(fault_drive[{index}]); "
                    f"release {target}; end")
        return f"{target} = type({target})'(value);"

    case("  // a register takes the value until the design next writes it, a port or net is forced\n"
         "  task automatic fault_put(input int unsigned signal, input fault_value_t value);\n"
         "    fault_drive[signal] = value;",
         [put(index, place) for index, place in enumerate(places)], ";", "  endtask")
    case("  task automatic fault_free(input int unsigned signal);",
         [f"release {place[2]};" if place[1] != REG else ";" for place in places], ";",
         "  endtask")
    return "\n".join(lines).rstrip() + "\n"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--check", action="store_true",
                        help="fail when the committed file differs from a fresh one")
    args = parser.parse_args()
    flops = cmp_flops()
    places = [(cmp_group(name), REG, f"dut.{name}", None) for name, _ in flops] + HOOKS
    text = render(places, sum(width for _, width in flops))
    if args.check:
        if not OUT.exists() or OUT.read_text() != text:
            sys.exit(f"{OUT} is not what the generator gives for this design; run {sys.argv[0]}")
        print(f"{OUT}: {len(places)} signals, {len(flops)} dpk_cmp registers, up to date")
        return 0
    OUT.write_text(text)
    print(f"{OUT}: {len(places)} signals, {len(flops)} dpk_cmp registers of "
          f"{sum(width for _, width in flops)} bits")
    return 0


if __name__ == "__main__":
    sys.exit(main())
