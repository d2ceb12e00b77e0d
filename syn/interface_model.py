#!/usr/bin/env python3
# =============================================================================
# interface_model.py : interface logic of a unit netlist for block timing
# =============================================================================

"""Keeps the logic of a flat unit netlist that lies between its ports and
its first or last registers, with every load of the nets it keeps."""

import argparse
import gzip
import re
import sys
from collections import defaultdict

# Nets that are not traced: the clock is ideal before placement and the
# reset pins are false paths, so both stay connected to kept cells only
RESET = "rst_n"
UNTRACED = {"clk", RESET}

# Pins of a register that the model does not trace back
DATA_PINS = {"D", "CLK"}

CELL_RE = re.compile(r"^  (\S+) (\\\S+ |\S+) \($")
PIN_RE = re.compile(r"^    \.(\w+)\((.*)\),?$")
PORT_RE = re.compile(r"^  (input|output) (?:\[(\d+):(\d+)\] )?(\S+);$")


# -----------------------------------------------------------------------------
# Liberty
# -----------------------------------------------------------------------------

def read_liberty(path, macro, directions, sequential, areas, macros):
    opener = gzip.open if path.endswith(".gz") else open
    cell = None
    pin = None
    with opener(path, "rt") as text:
        for line in text:
            line = line.strip()
            match = re.match(r"cell\s*\(\s*\"?([\w$]+)\"?\s*\)", line)
            if match:
                cell = match.group(1)
                pin = None
                directions[cell] = {}
                if macro:
                    sequential.add(cell)
                    macros.add(cell)
                continue
            if cell is None:
                continue
            match = re.match(r"(pin|bus)\s*\(\s*\"?([\w$]+)\"?\s*\)", line)
            if match:
                pin = match.group(2)
                continue
            match = re.match(r"area\s*:\s*([0-9.eE+-]+)", line)
            if match and pin is None:
                areas[cell] = float(match.group(1))
                continue
            match = re.match(r"direction\s*:\s*\"?(\w+)\"?", line)
            if match and pin is not None and pin not in directions[cell]:
                directions[cell][pin] = match.group(1)
                continue
            if re.match(r"(ff|latch|ff_bank|latch_bank|statetable)\s*\(", line):
                sequential.add(cell)


# -----------------------------------------------------------------------------
# Netlist
# -----------------------------------------------------------------------------

def split_nets(value):
    value = value.strip()
    if value.startswith("{"):
        return [net.strip() for net in value[1:-1].split(",") if net.strip()]
    return [value] if value else []


def read_netlist(path):
    header = []
    ports = []
    cells = []
    state = "header"
    current = None
    with open(path) as text:
        for line in text:
            line = line.rstrip("\n")
            if state == "header":
                header.append(line)
                if line.endswith(");") and line.startswith(("module", "    ")):
                    state = "ports"
                continue
            match = PORT_RE.match(line)
            if match:
                ports.append(line)
                continue
            if line.startswith("  wire "):
                continue
            match = CELL_RE.match(line)
            if match:
                current = [match.group(1), match.group(2), []]
                cells.append(current)
                continue
            match = PIN_RE.match(line)
            if match and current is not None:
                current[2].append((match.group(1), match.group(2)))
                continue
            if line == "  );":
                current = None
                continue
            if line not in ("", "endmodule"):
                sys.exit(f"interface_model: {path}: line not read: {line[:80]}")
    return header, ports, cells


def port_bits(ports):
    inputs = []
    outputs = []
    for line in ports:
        direction, high, low, name = PORT_RE.match(line).groups()
        if high is None:
            bits = [name]
        else:
            step = 1 if int(high) >= int(low) else -1
            bits = [f"{name}[{index}]" for index in range(int(low), int(high) + step, step)]
        (inputs if direction == "input" else outputs).extend(bits)
    return inputs, outputs


# -----------------------------------------------------------------------------
# Cones
# -----------------------------------------------------------------------------

def interface(cells, inputs, outputs, directions, sequential, macros):
    driver = {}
    loads = defaultdict(list)
    for index, (kind, _name, pins) in enumerate(cells):
        if kind not in directions:
            sys.exit(f"interface_model: no library cell {kind}")
        for pin, value in pins:
            direction = directions[kind].get(pin)
            if direction is None:
                sys.exit(f"interface_model: no pin {kind}/{pin}")
            for net in split_nets(value):
                if direction == "output":
                    driver[net] = index
                else:
                    loads[net].append(index)

    # Forward from the inputs to the first registers
    kept = set()
    stack = [net for net in inputs if net not in UNTRACED]
    seen = set(stack)
    while stack:
        net = stack.pop()
        for index in loads.get(net, ()):
            if index in kept:
                continue
            kept.add(index)
            kind, _name, pins = cells[index]
            if kind in sequential:
                continue
            for pin, value in pins:
                if directions[kind][pin] == "output":
                    for out in split_nets(value):
                        if out not in seen:
                            seen.add(out)
                            stack.append(out)

    # Backward to registers, ports and tie cells: from the outputs, from
    # every input of the logic kept so far, and from the set and reset pins
    # of registers. An input left open would read as a constant and could
    # hold a register in reset or block a path.
    def traced_pins(index):
        kind, _name, pins = cells[index]
        if kind in macros:
            return []
        if kind in sequential:
            return [value for pin, value in pins
                    if directions[kind][pin] != "output" and pin not in DATA_PINS]
        return [value for pin, value in pins if directions[kind][pin] != "output"]

    stack = list(outputs)
    for index in kept:
        for value in traced_pins(index):
            stack.extend(split_nets(value))
    seen = set()
    backward = set()
    while stack:
        net = stack.pop()
        if net in seen or net in UNTRACED:
            continue
        seen.add(net)
        index = driver.get(net)
        if index is None or index in backward:
            continue
        backward.add(index)
        kept.add(index)
        for value in traced_pins(index):
            stack.extend(split_nets(value))

    # Every load of a net that the kept logic drives stays, as a load alone.
    # Registers that only capture an input path drive nothing that counts.
    driven = set()
    for index in kept:
        kind, _name, pins = cells[index]
        if kind in sequential and index not in backward:
            continue
        for pin, value in pins:
            if directions[kind][pin] == "output":
                driven.update(split_nets(value))
    driven.update(net for net in inputs if net not in UNTRACED)
    load_only = set()
    for net in driven:
        for index in loads.get(net, ()):
            if index not in kept:
                load_only.add(index)
    return kept, load_only, driven


# -----------------------------------------------------------------------------
# Output
# -----------------------------------------------------------------------------

def write_model(out, header, ports, cells, kept, load_only, driven, directions, areas, filler, macros,
                sequential, tie_high):
    nets = set()
    body = []
    for index in sorted(kept | load_only):
        kind, name, pins = cells[index]
        connections = []
        for pin, value in pins:
            bits = split_nets(value)
            if index in load_only:
                # A load keeps only its pins on driven nets, so that a
                # register kept as a load has no clock and ends no path
                if directions[kind][pin] == "output":
                    continue
                if not any(bit in driven for bit in bits):
                    continue
            elif kind in sequential and kind not in macros and value == RESET:
                # Asynchronous pins on the block reset are held off, so that
                # the reset net, which layout buffers, loads only logic
                value = "model_reset_off"
            nets.update(bit for bit in bits if not bit.startswith(("1'", "0'")))
            connections.append(f"    .{pin}({value})")
        body.append(f"  {kind} {name} (\n" + ",\n".join(connections) + "\n  );")
    port_names = set()
    for line in ports:
        port_names.add(PORT_RE.match(line).group(4))
    with open(out, "w") as text:
        text.write("\n".join(header) + "\n")
        text.write("\n".join(ports) + "\n")
        for net in sorted(nets):
            base = net.split("[")[0] if not net.startswith("\\") else net
            if base in port_names or net in port_names:
                continue
            text.write(f"  wire {net};\n" if not net.startswith("\\") else f"  wire {net} ;\n")
        tie_cell, tie_pin = tie_high.split(":")
        text.write(f"  wire model_reset_off;\n  {tie_cell} model_reset_tie (\n    .{tie_pin}(model_reset_off)\n  );\n")
        text.write("\n".join(body) + "\n")
        # Cells without connections make up the area of the rest, because
        # the timer's wire estimate follows the area of the design. Macros
        # stand for themselves, and the filler for the standard cells.
        rest = 0.0
        for index, (kind, name, _pins) in enumerate(cells):
            if index in kept or index in load_only:
                continue
            if kind in macros:
                text.write(f"  {kind} {name} ();\n")
            else:
                rest += areas[kind]
        count = int(round(rest / areas[filler])) if rest > 0 else 0
        for number in range(count):
            text.write(f"  {filler} rest_{number} ();\n")
        text.write("endmodule\n")
    return count


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--lib", action="append", default=[], help="standard cell Liberty file")
    parser.add_argument("--macro-lib", action="append", default=[], help="macro Liberty file")
    parser.add_argument("--filler", required=True, help="cell that stands for the area left out")
    parser.add_argument("--tie-high", required=True, help="tie cell and pin, as CELL:PIN")
    parser.add_argument("netlist")
    parser.add_argument("output")
    arguments = parser.parse_args()

    directions = {}
    sequential = set()
    areas = {}
    macros = set()
    for path in arguments.lib:
        read_liberty(path, False, directions, sequential, areas, macros)
    for path in arguments.macro_lib:
        read_liberty(path, True, directions, sequential, areas, macros)
    if arguments.filler not in areas:
        sys.exit(f"interface_model: no area for {arguments.filler}")

    header, ports, cells = read_netlist(arguments.netlist)
    inputs, outputs = port_bits(ports)
    kept, load_only, driven = interface(cells, inputs, outputs, directions, sequential, macros)
    fillers = write_model(arguments.output, header, ports, cells, kept, load_only, driven,
                          directions, areas, arguments.filler, macros, sequential, arguments.tie_high)
    print(f"interface_model: {len(cells)} cells, {len(kept)} kept, {len(load_only)} kept as loads, "
          f"{fillers} {arguments.filler} without connections")


if __name__ == "__main__":
    main()
