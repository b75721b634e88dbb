#!/usr/bin/env python3
"""Writes the kind of every unit port for the SDC, from the RTL as Yosys reads it.

  python3 syn/gd_port_kinds.py [--check] OUT.tcl

An input between units is a register port when every bit that drives it leaves a register of
the driving unit and reaches it through wires alone, so an input fed by the registered field of a
mixed output is a register port. An output takes the kind of its whole port. Anything else between units is a
combinational crossing, and each such crossing must be listed with its reason in
syn/gd_crossings.txt. Ports that reach the switch's own ports are external.

A crossing is listed as UNIT.OUTPUT->UNIT.INPUT. Both ends can name one unit, where the top
hands an output of every instance of a unit to every instance. A path inside a unit from the far
end of one crossing to the near end of another has two budgets of 55% around it and cannot meet
the period. Each such path must be listed in syn/gd_crossings.txt as UNIT.INPUT->UNIT.OUTPUT,
with its reason. The two are told apart by the direction of their ports, never by unit names.
"""

import argparse
import json
import re
import subprocess
import sys
import tempfile
from collections import defaultdict
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
UNITS = ["gd_rst_sync", "gd_rx", "gd_route", "gd_drop", "gd_voq", "gd_ibuf", "gd_alloc",
         "gd_xbar", "gd_tx", "gd_reconf", "gd_csr"]

# The kinds do not depend on the sizes, so the small build is read, which takes seconds
DEFINES = ["SYNTHESIS", "GD_NUM_PORTS=4", "GD_FLIT_BYTES=64", "GD_CELLS=64", "GD_NUM_VLS=2",
           "GD_UC_ENTRIES=64", "GD_MC_GROUPS=16"]

REGISTERS = {"$dff", "$dffe", "$adff", "$adffe", "$aldff", "$aldffe", "$sdff", "$sdffe",
             "$sdffce", "$dffsr", "$dffsre"}

# Lines of gd_crossings.txt: a crossing from an output to an input, and a path through one unit
# from an input to an output
CROSSING = re.compile(r"\w+\.\w+_o->\w+\.\w+_i")
THROUGH = re.compile(r"(\w+)\.\w+_i->\1\.\w+_o")

# Share of the period by kind: input delay, output delay
SHARES = {"external": (30, 30), "register": (20, 90), "combinational": (55, 55)}


def read_design():
    sources = []
    for line in (ROOT / "rtl" / "gd_switch.f").read_text().split():
        if not line.startswith("+"):
            sources.append(str(ROOT / line))
    keep = " ".join(f"{unit}$*" for unit in UNITS)
    with tempfile.TemporaryDirectory() as work:
        netlist = Path(work) / "switch.json"
        script = (
            "read_slang --keep-hierarchy -I {rtl} {defines} {sources} --top gd_switch; "
            "hierarchy -top gd_switch; proc; "
            "setattr -mod -set keep_hierarchy 1 {keep}; flatten; opt_clean; "
            "write_json {netlist}"
        ).format(rtl=ROOT / "rtl", defines=" ".join(f"-D {d}" for d in DEFINES),
                 sources=" ".join(sources), keep=keep, netlist=netlist)
        subprocess.run(["yosys", "-q", "-p", script], check=True)
        return json.loads(netlist.read_text())["modules"]


def unit_of(module_name):
    base = module_name.split("$", 1)[0]
    return base if base in UNITS else None


def drivers(module):
    """Map of each bit to what drives it: ('port', name), ('cell', name, type, port)."""
    driven = {}
    for name, port in module["ports"].items():
        if port["direction"] == "input":
            for bit in port["bits"]:
                driven[bit] = ("port", name)
    for name, cell in module["cells"].items():
        for pin, direction in cell.get("port_directions", {}).items():
            if direction == "output":
                for index, bit in enumerate(cell["connections"][pin]):
                    driven[bit] = ("cell", name, cell["type"], pin, index)
    return driven


def is_register(cell):
    if cell["type"] in REGISTERS:
        return True
    # Memory read ports with a clock leave a register of the array
    if cell["type"].startswith("$mem"):
        return any(ch == "1" for ch in str(cell["parameters"].get("RD_CLK_ENABLE", "0")))
    return False


def output_bits(module):
    """Per output bit of a unit, by port and index: True where it leaves a register or is constant."""
    driven = drivers(module)
    kinds = {}
    for name, port in module["ports"].items():
        if port["direction"] != "output":
            continue
        for index, bit in enumerate(port["bits"]):
            if isinstance(bit, str):
                kinds[(name, index)] = True
                continue
            source = driven.get(bit)
            kinds[(name, index)] = (source is not None and source[0] == "cell"
                                    and is_register(module["cells"][source[1]]))
    return kinds


def through_paths(module, inputs, outputs):
    """Pairs of an input and an output port that a path of logic without a register joins."""
    fanout = defaultdict(set)
    for cell in module["cells"].values():
        if is_register(cell):
            continue
        ins, outs = [], []
        for pin, direction in cell.get("port_directions", {}).items():
            bits = [bit for bit in cell["connections"][pin] if not isinstance(bit, str)]
            (ins if direction == "input" else outs).extend(bits)
        for bit in ins:
            fanout[bit].update(outs)
    port_of = {}
    for name in outputs:
        for bit in module["ports"][name]["bits"]:
            if not isinstance(bit, str):
                port_of[bit] = name
    pairs = set()
    for name in inputs:
        start = [bit for bit in module["ports"][name]["bits"] if not isinstance(bit, str)]
        seen = set(start)
        stack = list(start)
        while stack:
            bit = stack.pop()
            if bit in port_of:
                pairs.add((name, port_of[bit]))
            for nxt in fanout[bit]:
                if nxt not in seen:
                    seen.add(nxt)
                    stack.append(nxt)
    return pairs


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--check", action="store_true",
                        help="fail if OUT differs from what would be written")
    parser.add_argument("out")
    args = parser.parse_args()

    modules = read_design()
    top = modules["gd_switch"]
    registered_bit = {}
    registered = {}
    for name, module in modules.items():
        unit = unit_of(name)
        if unit:
            for (port, index), flag in output_bits(module).items():
                key = (unit, port, index)
                registered_bit[key] = registered_bit.get(key, True) and flag
                registered[(unit, port)] = registered.get((unit, port), True) and flag

    driven = drivers(top)
    loads = defaultdict(list)
    for name, cell in top["cells"].items():
        for pin, direction in cell.get("port_directions", {}).items():
            if direction == "input":
                for bit in cell["connections"][pin]:
                    loads[bit].append((name, pin))
    top_outputs = {bit for port in top["ports"].values() if port["direction"] == "output"
                   for bit in port["bits"]}

    def sources(bit, seen):
        """Unit output bits and switch inputs behind a bit, and whether top logic lies between."""
        if isinstance(bit, str) or bit in seen:
            return set(), False
        seen.add(bit)
        source = driven.get(bit)
        if source is None:
            return set(), False
        if source[0] == "port":
            return {("external", source[1])}, False
        cell = top["cells"][source[1]]
        unit = unit_of(cell["type"])
        if unit:
            return {(unit, source[3], source[4])}, False
        found = set()
        for pin, direction in cell["port_directions"].items():
            if direction == "input":
                for upstream in cell["connections"][pin]:
                    found |= sources(upstream, seen)[0]
        return found, True

    def sinks(bit, seen):
        """Unit inputs and switch outputs that a bit reaches, and whether top logic lies between."""
        if bit in seen:
            return set()
        seen.add(bit)
        found = set()
        if bit in top_outputs:
            found.add(("external", False))
        for name, pin in loads[bit]:
            cell = top["cells"][name]
            unit = unit_of(cell["type"])
            if unit:
                found.add(((unit, pin), False))
                continue
            for out_pin, direction in cell["port_directions"].items():
                if direction == "output":
                    for downstream in cell["connections"][out_pin]:
                        found |= {(sink, True) for sink, _ in sinks(downstream, seen)}
        return found

    input_kind = defaultdict(set)
    output_kind = defaultdict(set)
    crossings = defaultdict(set)
    for name, cell in top["cells"].items():
        unit = unit_of(cell["type"])
        if not unit:
            continue
        for pin, direction in cell["port_directions"].items():
            if pin == "clk_i":
                continue
            for index, bit in enumerate(cell["connections"][pin]):
                if direction == "input":
                    found, logic = sources(bit, set())
                    for source in found:
                        if source[0] == "external":
                            input_kind[(unit, pin)].add("external")
                        elif logic or not registered_bit[source]:
                            input_kind[(unit, pin)].add("combinational")
                            crossings[(source[:2], (unit, pin))].add(logic)
                        else:
                            input_kind[(unit, pin)].add("register")
                else:
                    for sink, logic in sinks(bit, set()):
                        if sink == "external":
                            output_kind[(unit, pin)].add("external")
                        elif logic or not registered_bit[(unit, pin, index)]:
                            output_kind[(unit, pin)].add("combinational")
                            crossings[((unit, pin), sink)].add(logic)
                        elif not registered[(unit, pin)]:
                            # A registered bit of a mixed port, whose output delay is the port's
                            output_kind[(unit, pin)].add("combinational")
                        else:
                            output_kind[(unit, pin)].add("register")

    # A port that meets several kinds takes the largest delay of them, so that both sides of
    # every crossing keep their budget within the period.
    def pick(kinds, column):
        return max(kinds, key=lambda kind: SHARES[kind][column])

    failed = False
    listed = {}
    for line in (ROOT / "syn" / "gd_crossings.txt").read_text().splitlines():
        if line.strip() and not line.startswith("#"):
            fields = line.split(None, 1)
            if len(fields) != 2 or not (CROSSING.fullmatch(fields[0]) or
                                        THROUGH.fullmatch(fields[0])):
                print(f"gd_port_kinds: cannot read gd_crossings.txt line: {line}", file=sys.stderr)
                failed = True
                continue
            listed[fields[0]] = fields[1].strip()
    derived = {f"{a[0]}.{a[1]}->{b[0]}.{b[1]}": logic for (a, b), logic in crossings.items()}

    # Paths through a unit from one crossing to another
    crossing_in = defaultdict(set)
    crossing_out = defaultdict(set)
    for (a, b) in crossings:
        crossing_out[a[0]].add(a[1])
        crossing_in[b[0]].add(b[1])
    for name, module in modules.items():
        unit = unit_of(name)
        if unit and crossing_in[unit] and crossing_out[unit]:
            for port_in, port_out in through_paths(module, crossing_in[unit], crossing_out[unit]):
                derived[f"{unit}.{port_in}->{unit}.{port_out}"] = True

    # Every unit port is named _i or _o, so the direction tells the two kinds apart
    for pair in sorted(derived):
        if not (CROSSING.fullmatch(pair) or THROUGH.fullmatch(pair)):
            print(f"gd_port_kinds: {pair} is neither a crossing nor a path through a unit",
                  file=sys.stderr)
            failed = True

    for pair in sorted(set(derived) - set(listed)):
        what = "path through two crossings" if THROUGH.fullmatch(pair) else "combinational crossing"
        print(f"gd_port_kinds: {what} {pair} has no reason in gd_crossings.txt", file=sys.stderr)
        failed = True
    for pair in sorted(set(listed) - set(derived)):
        what = "joins no two crossings" if THROUGH.fullmatch(pair) else "is no longer combinational"
        print(f"gd_port_kinds: {pair} in gd_crossings.txt {what}", file=sys.stderr)
        failed = True

    lines = ["# Kind of every unit port, written by syn/gd_port_kinds.py from the RTL; do not edit",
             "set port_kind {"]
    for unit in UNITS:
        entries = []
        for (name, port), kinds in sorted(input_kind.items()):
            if name == unit and kinds:
                entries.append(f"{port} {pick(kinds, 0)}")
        for (name, port), kinds in sorted(output_kind.items()):
            if name == unit and kinds:
                entries.append(f"{port} {pick(kinds, 1)}")
        lines.append(f"  {unit} {{")
        lines += [f"    {entry}" for entry in entries]
        lines.append("  }")
    lines.append("}")
    lines.append("")
    lines.append("# Combinational crossings")
    for pair in sorted(derived):
        if pair in listed:
            lines.append(f"#   {pair}: {listed[pair]}")
    text = "\n".join(lines) + "\n"

    out = Path(args.out)
    if args.check:
        if not out.is_file() or out.read_text() != text:
            print(f"gd_port_kinds: {out} is not up to date with the RTL", file=sys.stderr)
            failed = True
    elif not failed:
        out.write_text(text)
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
