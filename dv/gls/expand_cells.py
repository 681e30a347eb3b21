#!/usr/bin/env python3
# Gate-level netlist cell expansion

import argparse
import re
import sys

CELL_START = re.compile(r"^\s*cell\s*\(\s*\"?([A-Za-z0-9_]+)\"?\s*\)\s*\{")
PIN_START = re.compile(r"^\s*pin\s*\(\s*\"?([A-Za-z0-9_]+)\"?\s*\)\s*\{")
STATE_START = re.compile(r"^\s*(ff|latch|ff_bank|latch_bank|statetable|clock_gating_integrated_cell)\b")
FLOP_START = re.compile(r"^\s*ff\s*\(\s*\"?([A-Za-z0-9_]+)\"?\s*,\s*\"?([A-Za-z0-9_]+)\"?\s*\)\s*\{")
ATTRIBUTE = re.compile(r"^\s*(clocked_on|next_state|clear|preset|clear_preset_var1)\s*:\s*\"?([^\";]*)\"?\s*;")
ACTIVE_LOW = re.compile(r"^!\s*([A-Za-z0-9_]+)$")
FUNCTION = re.compile(r"^\s*function\s*:\s*\"([^\"]*)\"")
INSTANCE = re.compile(r"^  ([A-Za-z0-9_]+) (\S+|\\\S+ ) \($")
CONNECTION = re.compile(r"^    \.([A-Za-z0-9_]+)\((.*)\),?$")
TOKEN = re.compile(r"\s*([A-Za-z_][A-Za-z0-9_]*|[01]|[!*+^()])")


def read_liberty(paths):
    """Return the output functions of every cell, and the flip-flop of each sequential cell."""
    functions = {}
    flops = {}
    stateful = set()
    for path in paths:
        cell = pin = flop = None
        depth = cell_depth = pin_depth = flop_depth = 0
        with open(path) as liberty:
            for line in liberty:
                match = CELL_START.match(line)
                if match:
                    cell, cell_depth = match.group(1), depth
                    functions.setdefault(cell, {})
                match = PIN_START.match(line)
                if cell and match:
                    pin, pin_depth = match.group(1), depth
                if cell and STATE_START.match(line):
                    stateful.add(cell)
                    match = FLOP_START.match(line)
                    if match and cell not in flops:
                        flop, flop_depth = {"state": match.group(1), "inverse": match.group(2)}, depth
                        flops[cell] = flop
                    else:
                        flops[cell] = None
                match = ATTRIBUTE.match(line)
                if flop is not None and match:
                    flop[match.group(1)] = match.group(2).strip()
                match = FUNCTION.match(line)
                if cell and pin and match:
                    functions[cell][pin] = match.group(1)
                depth += line.count("{") - line.count("}")
                if flop is not None and depth <= flop_depth:
                    flop = None
                if pin and depth <= pin_depth:
                    pin = None
                if cell and depth <= cell_depth:
                    cell = None

    # Keep as instances the cells whose state this script does not model: latches, clock
    # gates, several state groups, and asynchronous controls other than one low pin
    combinational = {name: pins for name, pins in functions.items() if pins and name not in stateful}
    sequential = {}
    for name, flop in flops.items():
        if not flop or not functions.get(name) or "clocked_on" not in flop or "next_state" not in flop:
            continue
        if flop["clocked_on"] not in ("CLK", "!CLK"):
            continue
        if any(key in flop and not ACTIVE_LOW.match(flop[key]) for key in ("clear", "preset")):
            continue
        if "clear" in flop and "preset" in flop and flop.get("clear_preset_var1") not in ("L", "H"):
            continue
        sequential[name] = (functions[name], flop)
    return combinational, sequential


def translate(function, connections, cell, instance, states=None):
    """Write a Liberty function as a Verilog expression of the nets on the cell's inputs."""
    states = states or {}
    text = function.strip()
    position = 0
    parts = []
    while position < len(text):
        match = TOKEN.match(text, position)
        if not match:
            sys.exit(f"expand_cells: cannot read function \"{function}\" of {cell}")
        token = match.group(1)
        position = match.end()
        if token == "!":
            parts.append("~")
        elif token == "*":
            parts.append(" & ")
        elif token == "+":
            parts.append(" | ")
        elif token == "^":
            parts.append(" ^ ")
        elif token in "()":
            parts.append(token)
        elif token in ("0", "1"):
            parts.append(f"1'b{token}")
        elif token in states:
            parts.append(states[token])
        elif token in connections and connections[token]:
            parts.append(f"({connections[token]} )")
        else:
            sys.exit(f"expand_cells: input {token} of {instance} ({cell}) is not connected")
    return "".join(parts)


def flop_block(cell, instance, connections, flop, number):
    """Write one flip-flop as a register with its clock edge, asynchronous controls and output."""
    state = f"expanded_state_{number}"
    states = {flop["state"]: state, flop["inverse"]: f"(~{state})"}
    edge = "posedge" if flop["clocked_on"] == "CLK" else "negedge"
    clock = connections.get("CLK", "")
    if not clock:
        sys.exit(f"expand_cells: clock of {instance} ({cell}) is not connected")
    events = [f"{edge} {clock} "]
    branches = []
    controls = [("clear", "1'b0"), ("preset", "1'b1")]
    if flop.get("clear_preset_var1") == "H":
        controls.reverse()
    for key, value in controls:
        if key in flop:
            pin = ACTIVE_LOW.match(flop[key]).group(1)
            net = connections.get(pin, "")
            if not net:
                sys.exit(f"expand_cells: {pin} of {instance} ({cell}) is not connected")

            # Leave out a control tied inactive, and keep one tied active without an event
            if re.fullmatch(r"1'[bh]1", net):
                continue
            if not re.fullmatch(r"1'[bh]0", net):
                events.append(f"negedge {net} ")
            branches.append((f"!({net} )", value))
    lines = [f"  reg {state};\n", f"  always @({' or '.join(events)})\n"]
    for index, (condition, value) in enumerate(branches):
        lines.append(f"    {'if' if index == 0 else 'else if'} ({condition}) {state} <= {value};\n")
    next_state = translate(flop["next_state"], connections, cell, instance)
    lines.append(f"    {'else ' if branches else ''}{state} <= {next_state};\n")
    return lines, states


def expand(netlist, output, functions, flops):
    expanded = kept = 0
    with open(netlist) as source, open(output, "w") as target:
        lines = iter(source)
        for line in lines:
            # Drop attributes, which only name sources
            if line.startswith("  (*") and line.rstrip().endswith("*)"):
                continue

            match = INSTANCE.match(line)
            if not match or (match.group(1) not in functions and match.group(1) not in flops):
                if match:
                    kept += 1
                target.write(line)
                continue

            # Collect the connections of one cell instance
            cell, instance = match.group(1), match.group(2).strip()
            connections = {}
            for line in lines:
                if line.strip() == ");":
                    break
                pin = CONNECTION.match(line.rstrip("\n"))
                if not pin:
                    sys.exit(f"expand_cells: cannot read connection \"{line.strip()}\" of {instance}")
                connections[pin.group(1)] = pin.group(2).strip()

            # Drive each connected output with the cell's function of its inputs or state
            states = {}
            if cell in flops:
                pins, flop = flops[cell]
                block, states = flop_block(cell, instance, connections, flop, expanded)
                target.writelines(block)
            else:
                pins = functions[cell]
            for pin, function in pins.items():
                net = connections.get(pin, "")
                if net:
                    target.write(f"  assign {net} = {translate(function, connections, cell, instance, states)};\n")
            expanded += 1
    return expanded, kept


def main():
    parser = argparse.ArgumentParser(
        description="Replace each standard cell of a netlist by assignments of its Liberty "
        "functions and, for a flip-flop, a register. Latches, clock gates and macros stay instances."
    )
    parser.add_argument("netlist")
    parser.add_argument("output")
    parser.add_argument("liberty", nargs="+")
    arguments = parser.parse_args()

    functions, flops = read_liberty(arguments.liberty)
    print(f"expand_cells: {len(functions)} combinational cells and {len(flops)} flip-flops read "
          f"from {len(arguments.liberty)} libraries")
    expanded, kept = expand(arguments.netlist, arguments.output, functions, flops)
    print(f"expand_cells: {expanded} instances expanded, {kept} kept")
    if expanded == 0:
        sys.exit("expand_cells: no cell was expanded")


if __name__ == "__main__":
    main()
