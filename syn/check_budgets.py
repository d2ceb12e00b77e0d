#!/usr/bin/env python3
# =============================================================================
# check_budgets.py : port budgets of the connections between units
# =============================================================================

import argparse
import fnmatch
import json
import os
import re
import subprocess
import sys
import tempfile

# -----------------------------------------------------------------------------
# Table
# -----------------------------------------------------------------------------


def read_table(path):
    rows = []
    with open(path) as table:
        for number, line in enumerate(table, 1):
            line = re.sub(r"#.*$", "", line).strip()
            if not line:
                continue
            words = line.split()
            try:
                share = float(words[2]) if len(words) == 3 else None
            except ValueError:
                share = None
            if share is None or not 0 < share < 100:
                sys.exit(f"budgets: FAIL {path} line {number} is not a row")
            rows.append((words[0], words[1], share))
    return rows


def share(rows, unit, port):
    """Share of the first row that matches, as jm_ports.tcl takes it."""
    for pattern_unit, pattern_port, value in rows:
        if fnmatch.fnmatchcase(unit, pattern_unit) and fnmatch.fnmatchcase(port, pattern_port):
            return value
    return None


# -----------------------------------------------------------------------------
# Connectivity
# -----------------------------------------------------------------------------


def read_netlist(netlist, boxes, libraries, top):
    with tempfile.TemporaryDirectory() as folder:
        output = os.path.join(folder, "top.json")
        script = [f"read_liberty -lib {library}" for library in libraries]
        script += [f"read_verilog -lib {boxes}", f"read_verilog {netlist}",
                   f"hierarchy -top {top}", f"write_json {output}"]
        result = subprocess.run(["yosys", "-q", "-p", "; ".join(script)],
                                capture_output=True, text=True)
        if result.returncode != 0 or not os.path.exists(output):
            sys.exit("budgets: FAIL the netlist was not read\n" + result.stdout + result.stderr)
        with open(output) as design:
            return json.load(design)


def is_register(cell):
    return "CLK" in cell["connections"]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", required=True)
    parser.add_argument("--netlist", required=True, help="top level with the units as instances")
    parser.add_argument("--boxes", required=True, help="port declarations of the units")
    parser.add_argument("--lib", action="append", default=[], help="standard cell Liberty file")
    parser.add_argument("--top", default="jm_top")
    parser.add_argument("--period", type=float, default=2083.0)
    options = parser.parse_args()

    rows = read_table(options.table)
    design = read_netlist(options.netlist, options.boxes, options.lib, options.top)
    module = design["modules"][options.top]
    units = {cell["type"] for cell in module["cells"].values() if cell["type"].startswith("jm_")}
    failures = []

    # Pin directions of the units from their declarations. The engines are
    # declared once for each value of their index parameter.
    for cell in module["cells"].values():
        if "port_directions" not in cell:
            declared = [name for name in design["modules"]
                        if name == cell["type"] or name.startswith(cell["type"] + "__")]
            ports = design["modules"][declared[0]]["ports"] if declared else None
            if ports is None:
                sys.exit(f"budgets: FAIL no declaration of {cell['type']}")
            cell["port_directions"] = {name: port["direction"] for name, port in ports.items()}

    def need(unit, port):
        value = share(rows, unit, port)
        if value is None:
            failures.append(f"no row for port {port} of {unit}")
            return 0.0
        return value

    top_register = share(rows, "top", "register")
    top_gate = share(rows, "top", "gate")
    if top_register is None or top_gate is None:
        sys.exit("budgets: FAIL the table gives no share of the top level")

    # Driver of every net bit: a block input, a unit output or a top cell
    drivers = {}
    for name, port in module["ports"].items():
        if port["direction"] == "input":
            for bit in port["bits"]:
                drivers[bit] = ("port", name)
    instances = {}
    for name, cell in module["cells"].items():
        if cell["type"] in units:
            instances[name] = cell
        for pin, direction in cell["port_directions"].items():
            if direction == "output":
                for bit in cell["connections"][pin]:
                    if isinstance(bit, int):
                        drivers[bit] = ("unit", name, pin) if cell["type"] in units else ("cell", name)

    # Sources of a bit through the top level's gates, as (kind, name, through gates)
    def sources(bit, seen=()):
        if not isinstance(bit, int):
            return []
        driver = drivers.get(bit)
        if driver is None:
            failures.append(f"net bit {bit} has no driver")
            return []
        if driver[0] != "cell":
            return [driver + (False,)]
        cell = module["cells"][driver[1]]
        if is_register(cell):
            return [("register", driver[1], False)]
        found = []
        for pin, direction in cell["port_directions"].items():
            if direction == "input" and bit not in seen:
                for source in cell["connections"][pin]:
                    found += [item[:-1] + (True,) for item in sources(source, seen + (bit,))]
        return found

    def source_share(source):
        kind = source[0]
        if kind == "port":
            value = 100.0 - need(options.top, source[1])
        elif kind == "unit":
            value = need(module["cells"][source[1]]["type"], source[2])
        else:
            value = top_register
        return value + (top_gate if source[-1] and kind != "register" else 0.0)

    # Every connection into a unit input and into a block output
    checked = 0
    worst = None
    loads = []
    for name, cell in instances.items():
        for pin, direction in cell["port_directions"].items():
            if direction == "input" and pin != "clk":
                loads.append((f"{name}.{pin}", need(cell["type"], pin), cell["connections"][pin]))
            elif direction == "output":
                need(cell["type"], pin)
    for name, port in module["ports"].items():
        if port["direction"] == "output":
            loads.append((name, 100.0 - need(options.top, name), port["bits"]))

    for load, load_share, bits in loads:
        pairs = {}
        for bit in bits:
            for source in sources(bit):
                label = ".".join(source[1:3]) if source[0] == "unit" else source[1]
                total = source_share(source) + load_share
                pairs[label] = max(pairs.get(label, 0.0), total)
        for label, total in sorted(pairs.items()):
            checked += 1
            if worst is None or total > worst[0]:
                worst = (total, label, load)
            if total > 100.0 + 1e-9:
                failures.append(f"{label} -> {load} takes {total:.1f} % of the period")

    if checked == 0:
        failures.append("no connection found")
    for failure in failures:
        print(f"budgets: FAIL {failure}")
    if worst is not None:
        print(f"budgets: {checked} connections, the fullest {worst[1]} -> {worst[2]} "
              f"at {worst[0]:.1f} % of {options.period:.0f} ps")
    if failures:
        return 1
    print("budgets: ok")
    return 0


if __name__ == "__main__":
    sys.exit(main())
