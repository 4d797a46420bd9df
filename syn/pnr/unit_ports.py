#!/usr/bin/env python3
"""Write the port classes of the units of the 256 KiB build for syn/pnr/unit.sdc.

usage: syn/pnr/unit_ports.py OUTPUT [--json NETLIST]
"""
import argparse
import json
import os
import subprocess
import sys
import tempfile
from collections import defaultdict
from pathlib import Path

UNITS = ("cht_up_port", "cht_tag_pipe", "cht_mshr", "cht_data_path", "cht_salt_mgr", "cht_apb_regs")
MACROS = ("fakeram7_256x256", "fakeram7_64x256", "fakeregfile_32x46", "fakeregfile_64x64", "fakeregfile_128x64")
CHIP_PREFIXES = ("i_rst_n", "i_s_", "i_m_", "i_apb_", "i_trng_", "o_s_", "o_m_", "o_apb_", "o_trng_", "o_irq")
IGNORED = ("i_clk",)

# share of the period for a register's clock-to-output or setup and the wire to the other unit
REGISTER_SHARE = 0.2

# pins of the mapped flip-flops
FLOP_PREFIXES = ("$_DFF", "$_SDFF", "$_DFFE", "$_SDFFE", "$_SDFFCE", "$_DFFSR", "$_ALDFF")
FLOP_CAPTURE = {"D", "E", "R", "S"}
FLOP_LAUNCH = "Q"


def run_yosys(root, netlist):
    libraries = Path(os.environ["FLOW_HOME"]) / "platforms" / "asap7" / "lib" / "NLDM"
    commands = [f"read_liberty -lib {libraries / (macro + '.lib')}" for macro in MACROS]
    commands += [
        "read_slang --keep-hierarchy -D CHT_ASAP7_MACROS -D CHT_CAPACITY_KIB=256 -I rtl -f rtl/cht_llc_syn.f "
        "--top cht_llc",
        "hierarchy -check -top cht_llc",
        "proc",
        "setattr -mod -set keep_hierarchy 1 " + " ".join(f"{unit}$*" for unit in UNITS),
        "flatten",
        "opt_clean",
        "memory",
        "techmap",
        "opt_clean",
        f"write_json {netlist}",
    ]
    log = Path(netlist).with_suffix(".log")
    result = subprocess.run(["yosys", "-q", "-l", str(log), "-p", "; ".join(commands)], cwd=root)
    if result.returncode:
        sys.exit("yosys failed:\n" + "\n".join(log.read_text(errors="replace").splitlines()[-20:]))


def unit_type(module_name):
    return module_name.split("$", 1)[0]


def facing(name):
    return name not in IGNORED and not name.startswith(CHIP_PREFIXES)


class Unit:
    """One unit at bit level: the driver of every bit and the pins every bit reaches."""

    def __init__(self, module):
        self.ports = module["ports"]
        self.cells = module["cells"]
        self.driver = {}
        self.sinks = defaultdict(list)
        for name, cell in self.cells.items():
            for pin, bits in cell["connections"].items():
                output = cell["port_directions"].get(pin) == "output"
                for bit in bits:
                    if isinstance(bit, int):
                        if output:
                            self.driver[bit] = (name, pin)
                        else:
                            self.sinks[bit].append((name, pin))
        self.inputs = self.port_bits("input")
        self.outputs = self.port_bits("output")

    def port_bits(self, direction):
        bits = defaultdict(list)
        for name, port in self.ports.items():
            if port["direction"] == direction and facing(name):
                for index, bit in enumerate(port["bits"]):
                    if isinstance(bit, int):
                        bits[bit].append((name, index))
        return bits

    def kind(self, cell):
        cell_type = self.cells[cell]["type"]
        if cell_type.startswith(FLOP_PREFIXES):
            return "flop"
        if cell_type in MACROS:
            return "macro"
        return "logic"

    def launched(self, bit):
        if bit not in self.driver:
            return False
        cell, pin = self.driver[bit]
        return self.kind(cell) == "macro" or (self.kind(cell) == "flop" and pin == FLOP_LAUNCH)

    def captured(self, bit):
        if bit in self.outputs:
            return False
        for cell, pin in self.sinks.get(bit, []):
            kind = self.kind(cell)
            if not (kind == "macro" or (kind == "flop" and pin in FLOP_CAPTURE)):
                return False
        return True

    def through(self):
        """Output port bits reached from each input port bit through logic alone."""
        reach = {}
        for start in self.inputs:
            seen = {start}
            stack = [start]
            found = set()
            while stack:
                bit = stack.pop()
                if bit in self.outputs:
                    found.add(bit)
                for cell, _pin in self.sinks.get(bit, []):
                    if self.kind(cell) != "logic":
                        continue
                    for pin, bits in self.cells[cell]["connections"].items():
                        if self.cells[cell]["port_directions"].get(pin) == "output":
                            for out in bits:
                                if isinstance(out, int) and out not in seen:
                                    seen.add(out)
                                    stack.append(out)
            if found:
                reach[start] = found
        return reach


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("output")
    parser.add_argument("--json", help="read this netlist instead of running Yosys")
    args = parser.parse_args()
    root = Path(__file__).resolve().parents[2]

    if args.json:
        design = json.loads(Path(args.json).read_text())["modules"]
    else:
        with tempfile.TemporaryDirectory(dir="/tmp") as folder:
            netlist = os.path.join(folder, "cht_llc.json")
            run_yosys(root, netlist)
            design = json.loads(Path(netlist).read_text())["modules"]

    top = design["cht_llc"]
    instances = {name: cell for name, cell in top["cells"].items() if unit_type(cell["type"]) in UNITS}
    found = {unit_type(cell["type"]) for cell in instances.values()}
    if found != set(UNITS) or len(instances) != len(UNITS):
        sys.exit(f"expected one instance of each unit in cht_llc, found {sorted(found)}")

    # per port bit of each unit: (unit, port, index)
    launched, captured, arcs = {}, {}, defaultdict(set)
    for cell in instances.values():
        unit = unit_type(cell["type"])
        view = Unit(design[cell["type"]])
        for bit, keys in view.outputs.items():
            for port, index in keys:
                launched[(unit, port, index)] = view.launched(bit)
        for bit, keys in view.inputs.items():
            for port, index in keys:
                captured[(unit, port, index)] = view.captured(bit)
        for start, ends in view.through().items():
            for port, index in view.inputs[start]:
                for end in ends:
                    for out_port, out_index in view.outputs[end]:
                        arcs[(unit, port, index)].add((unit, out_port, out_index))

    # nets of the slice between units
    source, sinks = {}, defaultdict(list)
    for cell in instances.values():
        unit = unit_type(cell["type"])
        for port, bits in cell["connections"].items():
            if not facing(port):
                continue
            for index, bit in enumerate(bits):
                if not isinstance(bit, int):
                    continue
                if cell["port_directions"][port] == "output":
                    source[bit] = (unit, port, index)
                else:
                    sinks[bit].append((unit, port, index))
    net_of_sink = {key: bit for bit, keys in sinks.items() for key in keys}
    nets_of_source = defaultdict(list)
    for bit, key in source.items():
        nets_of_source[key].append(bit)
    feeds = defaultdict(list)
    for start, ends in arcs.items():
        for end in ends:
            feeds[end].append(start)

    # a constant output bit launches nothing, so it is taken as launched
    def net_launched(bit):
        return bit in source and launched.get(source[bit], True)

    def net_captured(bit):
        return bool(sinks.get(bit)) and all(captured.get(key, True) for key in sinks[bit])

    # units crossed through logic before and after a net, along the longest chain of them
    before_memo, after_memo = {}, {}

    def before(bit):
        if bit not in before_memo:
            before_memo[bit] = 1
            count = 0
            if not net_launched(bit):
                count = 1
                for start in feeds.get(source.get(bit), []):
                    if start in net_of_sink:
                        count = max(count, 1 + before(net_of_sink[start]))
            before_memo[bit] = count
        return before_memo[bit]

    def after(bit):
        if bit not in after_memo:
            after_memo[bit] = 1
            count = 0
            if not net_captured(bit):
                count = 1
                for key in sinks.get(bit, []):
                    for end in arcs.get(key, ()):
                        for next_bit in nets_of_source.get(end, []):
                            count = max(count, 1 + after(next_bit))
            after_memo[bit] = count
        return after_memo[bit]

    # Each net is valid at a share of the period: a register's fifth after the clock when a
    # register launches it, a fifth before the next clock when one captures it, and otherwise
    # where the units crossed before it end, the period being split evenly between the units
    # of its longest chain.
    delays = {}
    for bit in set(source) | set(sinks):
        up, down = before(bit), after(bit)
        if not up and not down:
            delays[bit] = (REGISTER_SHARE, REGISTER_SHARE, "register", "register")
        elif not up:
            delays[bit] = (REGISTER_SHARE, 1 - REGISTER_SHARE, "register", "rest")
        elif not down:
            delays[bit] = (1 - REGISTER_SHARE, REGISTER_SHARE, "rest", "register")
        else:
            time = round(up / (up + down), 3)
            kind = "shared" if up == down == 1 else "chain"
            delays[bit] = (time, round(1 - time, 3), kind, kind)

    ports = {}
    for bit, key in source.items():
        _, output_share, _, output_class = delays[bit]
        ports[key] = ("output", output_class, output_share)
    for bit, keys in sinks.items():
        input_share, _, input_class, _ = delays[bit]
        for key in keys:
            ports[key] = ("input", input_class, input_share)

    # every unit crossed combinationally keeps a positive share
    for start, ends in arcs.items():
        for end in ends:
            if start in ports and end in ports and ports[start][2] + ports[end][2] >= 1:
                sys.exit(f"no share left for {start} to {end}")

    write(args.output, ports, design, instances)


def write(output, ports, design, instances):
    widths = {}
    for cell in instances.values():
        unit = unit_type(cell["type"])
        for name, port in design[cell["type"]]["ports"].items():
            widths[(unit, name)] = (len(port["bits"]), port.get("offset", 0), port.get("upto", 0))

    groups = defaultdict(lambda: defaultdict(list))
    for (unit, port, index), value in ports.items():
        groups[unit][value].append((port, index))

    lines = [
        "# generated by syn/pnr/unit_ports.py from the RTL of the 256 KiB build, do not edit",
        "# per unit: direction, class, share of the period, port bits, ports",
    ]
    for unit in UNITS:
        lines.append(f"set cht_unit_ports({unit}) {{")
        for (direction, kind, share), members in sorted(groups[unit].items()):
            names = bus_names(unit, members, widths)
            lines.append(f"  {{{direction} {kind} {share:.3f} {len(members)} {{")
            row = "   "
            for name in names:
                if len(row) + len(name) > 110:
                    lines.append(row)
                    row = "   "
                row += " " + name
            lines.append(row)
            lines.append("  }}")
        lines.append("}")
    Path(output).write_text("\n".join(lines) + "\n")


def bus_names(unit, members, widths):
    """Whole buses by name, parts of buses bit by bit."""
    indices = defaultdict(set)
    for port, index in members:
        indices[port].add(index)
    names = []
    for port in sorted(indices):
        width, offset, upto = widths[(unit, port)]
        if width == 1 or len(indices[port]) == width:
            names.append(port)
        else:
            for index in sorted(indices[port]):
                number = offset + (width - 1 - index if upto else index)
                names.append(f"{port}[{number}]")
    return names


if __name__ == "__main__":
    main()
