import argparse
import bisect
import json
import os
import re
import sys
from collections import defaultdict

CONTROL_OUTPUTS = (
    "o_s_awready o_s_wready o_s_bvalid o_s_arready o_s_rvalid o_m_awvalid o_m_wvalid o_m_bready "
    "o_m_arvalid o_m_rready o_apb_pready o_apb_pslverr o_irq o_trng_ready"
).split()

UNKNOWN = "xz"

# read port, enable pins and write port of each macro model in dv/gls
MACRO_PORTS = {
    "fakeram7": {
        "read_enable": ("ce_in",),
        "read_address": "addr_in",
        "write_enable": ("ce_in", "we_in"),
        "write_address": "addr_in",
        "write_data": "wd_in",
        "write_mask": None,
        "clock": "clk",
    },
    "fakeregfile": {
        "read_enable": ("ren_in",),
        "read_address": "raddr_in",
        "write_enable": ("wen_in",),
        "write_address": "waddr_in",
        "write_data": "wdata_in",
        "write_mask": "wmask_in",
        "clock": "wclk",
    },
}


def plain(name):
    return name.replace("\\", "").strip()


# the hierarchical netlist flattened, with one id for every net bit
class Netlist:
    def __init__(self, path, top):
        with open(path) as handle:
            self.modules = json.load(handle)["modules"]
        self.parent = []
        self.names = {}
        self.cells = []
        self.scopes = []
        self.constant = {}
        self.sources = {}
        top_module = self.modules[top]
        mapping = {}
        for port in top_module["ports"].values():
            for bit in port["bits"]:
                if isinstance(bit, int) and bit not in mapping:
                    mapping[bit] = self.new_id()
        self.top_ports = {
            name: [self.find(mapping[b]) if isinstance(b, int) else b for b in port["bits"]]
            for name, port in top_module["ports"].items()
        }
        self.expand((), top, mapping)
        self.canonical()

    def new_id(self):
        self.parent.append(len(self.parent))
        return len(self.parent) - 1

    def find(self, bit):
        while self.parent[bit] != bit:
            self.parent[bit] = self.parent[self.parent[bit]]
            bit = self.parent[bit]
        return bit

    def union(self, first, second):
        first, second = self.find(first), self.find(second)
        if first != second:
            self.parent[second] = first

    def local(self, mapping, bit):
        if not isinstance(bit, int):
            return bit
        if bit not in mapping:
            mapping[bit] = self.new_id()
        return mapping[bit]

    def expand(self, path, module_name, mapping):
        module = self.modules[module_name]
        self.scopes.append(path)
        for name, net in module["netnames"].items():
            bits = [self.local(mapping, b) for b in net["bits"]]
            self.names[".".join(path + (plain(name),))] = bits
        for cell_name, cell in module["cells"].items():
            instance = path + (plain(cell_name),)
            kind = self.modules.get(cell["type"])
            connections = {
                pin: [self.local(mapping, b) for b in bits] for pin, bits in cell["connections"].items()
            }
            if kind is None or kind.get("attributes", {}).get("blackbox"):
                directions = cell.get("port_directions") or {
                    pin: port["direction"] for pin, port in (kind or {}).get("ports", {}).items()
                }
                self.cells.append((instance, cell["type"], connections, directions))
                self.sources[instance] = cell.get("attributes", {}).get("src", "")
                continue
            inner = {}
            for pin, port in kind["ports"].items():
                for inner_bit, outer_bit in zip(port["bits"], connections.get(pin, [])):
                    if not isinstance(inner_bit, int):
                        if isinstance(outer_bit, int):
                            self.constant[outer_bit] = inner_bit
                    elif not isinstance(outer_bit, int):
                        if inner_bit in inner:
                            self.constant[inner[inner_bit]] = outer_bit
                        else:
                            inner[inner_bit] = self.new_id()
                            self.constant[inner[inner_bit]] = outer_bit
                    elif inner_bit in inner:
                        self.union(inner[inner_bit], outer_bit)
                    else:
                        inner[inner_bit] = outer_bit
            self.expand(instance, cell["type"], inner)

    def canonical(self):
        def fix(bits):
            return [self.find(b) if isinstance(b, int) else b for b in bits]

        self.names = {name: fix(bits) for name, bits in self.names.items()}
        self.cells = [
            (instance, kind, {pin: fix(bits) for pin, bits in connections.items()}, directions)
            for instance, kind, connections, directions in self.cells
        ]
        self.constant = {self.find(bit): value for bit, value in self.constant.items()}
        self.top_ports = {name: fix(bits) for name, bits in self.top_ports.items()}
        self.driver = {}
        for index, (instance, kind, connections, directions) in enumerate(self.cells):
            for pin, bits in connections.items():
                if directions.get(pin) == "output":
                    for position, bit in enumerate(bits):
                        if isinstance(bit, int):
                            self.driver[bit] = (index, pin, position)
        self.net_names = defaultdict(list)
        for name, bits in self.names.items():
            for position, bit in enumerate(bits):
                if isinstance(bit, int):
                    self.net_names[bit].append((name, position, len(bits)))


# value changes of every dumped net bit
class Waves:
    def __init__(self, path, netlist, prefix):
        self.times = defaultdict(list)
        self.values = defaultdict(list)
        codes = defaultdict(list)
        claimed = set()
        scope = []
        with open(path) as handle:
            for line in handle:
                fields = line.split()
                if not fields:
                    continue
                if fields[0] == "$scope":
                    scope.append(plain(fields[2]))
                elif fields[0] == "$upscope":
                    scope.pop()
                elif fields[0] == "$var":
                    width, code, name = int(fields[2]), fields[3], plain(fields[4])
                    full = ".".join(scope + [name])
                    if not full.startswith(prefix):
                        continue
                    bits = netlist.names.get(full[len(prefix) :].lstrip("."))
                    if bits is None or len(bits) != width:
                        continue
                    for position, bit in enumerate(bits):
                        if isinstance(bit, int) and bit not in claimed:
                            claimed.add(bit)
                            codes[code].append((position, width, bit))
                elif fields[0] == "$enddefinitions":
                    break
            self.read_changes(handle, codes)
        self.dumped = claimed

    def read_changes(self, handle, codes):
        time = 0
        for line in handle:
            head = line[0]
            if head == "#":
                time = int(line[1:])
                continue
            if head in "01xzXZ":
                value, code = line[0].lower(), line[1:].strip()
                entries = codes.get(code)
                if entries:
                    for _position, _width, bit in entries:
                        self.add(bit, time, value)
            elif head == "b":
                value, code = line[1:].split()
                entries = codes.get(code)
                if not entries:
                    continue
                value = value.lower()
                width = entries[0][1]
                if len(value) < width:
                    fill = value[0] if value[0] in UNKNOWN else "0"
                    value = fill * (width - len(value)) + value
                for position, _width, bit in entries:
                    self.add(bit, time, value[width - 1 - position])

    def add(self, bit, time, value):
        times = self.times[bit]
        values = self.values[bit]
        if times and times[-1] == time:
            values[-1] = value
        elif not values or values[-1] != value:
            times.append(time)
            values.append(value)

    def value(self, bit, time):
        if not isinstance(bit, int):
            return bit
        times = self.times.get(bit)
        if not times:
            return "x"
        index = bisect.bisect_right(times, time) - 1
        return self.values[bit][index] if index >= 0 else "x"

    def changed(self, bit, time):
        times = self.times.get(bit, [])
        index = bisect.bisect_right(times, time) - 1
        return times[index] if index >= 0 else None

    def word(self, bits, time):
        text = "".join(self.value(b, time) for b in reversed(bits))
        return None if any(c in UNKNOWN for c in text) else int(text, 2)


def register_name(instance):
    # flop cells are named after their register, with the bit and the yosys cell kind appended
    name = re.sub(r"\$_.*$", "", instance)
    return re.sub(r"\[\d+\]$", "", name)


class Tracer:
    def __init__(self, netlist, waves, released, source_root=".", rtl="rtl"):
        self.released = released
        self.source_root = source_root
        self.rtl = rtl
        self.netlist = netlist
        self.waves = waves
        self.roots = {}
        self.visited = set()
        self.victims = {}

    def root(self, key, kind, time, detail=""):
        entry = self.roots.setdefault(key, {"kind": kind, "bits": set(), "first": time})
        entry["bits"].add(detail)
        entry["first"] = min(entry["first"], time)

    def trace(self, bit, time):
        # the sources that an unknown value at time came from
        stack = [(bit, time)]
        reached = set()
        while stack:
            bit, time = stack.pop()
            if not isinstance(bit, int) or (bit, time) in self.visited:
                continue
            self.visited.add((bit, time))
            if self.waves.value(bit, time) not in UNKNOWN:
                continue
            stack.extend(self.step(bit, time, reached))
        return reached

    def step(self, bit, time, reached):
        netlist, waves = self.netlist, self.waves
        if bit not in waves.dumped:
            key = ("not dumped", self.describe(bit))
            self.root(key, "net not in the dump", time)
            reached.add(key)
            return []
        if bit in netlist.constant:
            key = ("constant", self.describe(bit))
            self.root(key, "tied to " + netlist.constant[bit], time)
            reached.add(key)
            return []
        driver = netlist.driver.get(bit)
        if driver is None:
            key = ("undriven", self.describe(bit))
            self.root(key, "undriven or top-level input", time)
            reached.add(key)
            return []
        index, pin, position = driver
        instance, kind, connections, directions = netlist.cells[index]
        inputs = [(p, bits) for p, bits in connections.items() if directions.get(p) == "input"]
        if kind.startswith("DFF"):
            changed = waves.changed(bit, time)
            if changed is None or changed <= self.released:
                key = self.register(instance, source=self.netlist.sources.get(instance, ""))
                self.root(key, self.reset_kind(instance), time, instance)
                reached.add(key)
                return []
            # the flop took the unknown value at the clock edge at changed
            name = group(self.register(instance, source=self.netlist.sources.get(instance, "")))
            if name not in self.victims or changed < self.victims[name][0]:
                self.victims[name] = (changed, index)
            return [(b, changed - 1) for p, bits in inputs for b in bits if p != "CLK"]
        if kind.startswith("fake"):
            return self.macro(instance, kind, connections, position, bit, time, reached)
        return [(b, time) for p, bits in inputs for b in bits if waves.value(b, time) in UNKNOWN]

    def feeders(self, index, time):
        # flops and macros whose unknown outputs reach the data input of a flop through gates alone
        netlist, waves = self.netlist, self.waves
        _instance, _kind, connections, _directions = netlist.cells[index]
        stack = [b for b in connections.get("D", []) if isinstance(b, int)]
        seen, found = set(), set()
        while stack:
            bit = stack.pop()
            if bit in seen or waves.value(bit, time) not in UNKNOWN:
                continue
            seen.add(bit)
            driver = netlist.driver.get(bit)
            if driver is None:
                continue
            instance, kind, pins, directions = netlist.cells[driver[0]]
            if kind.startswith("DFF") or kind.startswith("fake"):
                suffix = " read data" if kind.startswith("fake") else None
                found.add(group(self.register(instance, suffix, netlist.sources.get(instance, ""))))
                continue
            stack.extend(
                b for p, bits in pins.items() if directions.get(p) == "input" for b in bits if isinstance(b, int)
            )
        return found

    def macro(self, instance, kind, connections, position, bit, time, reached):
        waves = self.waves
        ports = MACRO_PORTS[kind.split("_")[0]]
        changed = waves.changed(bit, time)
        if changed is None or changed <= self.released:
            key = self.register(instance, " read data")
            self.root(key, "macro output unknown since reset", time)
            reached.add(key)
            return []
        before = changed - 1
        control = [b for p in ports["read_enable"] for b in connections[p]] + connections[ports["read_address"]]
        unknown = [(b, before) for b in control if waves.value(b, before) in UNKNOWN]
        if unknown:
            return unknown
        row = waves.word(connections[ports["read_address"]], before)
        return self.last_write(instance, kind, connections, ports, row, position, changed, reached)

    def last_write(self, instance, kind, connections, ports, row, position, before, reached):
        waves = self.waves
        clock = connections[ports["clock"]][0]
        times = waves.times.get(clock, [])
        values = waves.values.get(clock, [])
        edges = [t for t, v in zip(times, values) if v == "1" and t < before]
        enable = [b for p in ports["write_enable"] for b in connections[p]]
        address = connections[ports["write_address"]]
        for edge in reversed(edges):
            sample = edge - 1
            levels = [waves.value(b, sample) for b in enable]
            if "0" in levels:
                continue
            unknown_control = [(b, sample) for b in enable + address if waves.value(b, sample) in UNKNOWN]
            if unknown_control:
                # the model marks every row unknown after a write with an unknown enable or address
                return unknown_control
            if waves.word(address, sample) != row:
                continue
            if ports["write_mask"]:
                mask = connections[ports["write_mask"]][position]
                level = waves.value(mask, sample)
                if level in UNKNOWN:
                    return [(mask, sample)]
                if level == "0":
                    continue
            return [(connections[ports["write_data"]][position], sample)]
        key = self.register(instance, f" row {row}")
        self.root(key, "macro row read before it was written", before)
        reached.add(key)
        return []

    @staticmethod
    def register(instance, suffix=None, source=""):
        # unit, then the register or macro below it
        unit = instance[0] if len(instance) > 1 else "top"
        inner = list(instance[1:-1])
        if suffix is not None:
            inner.append(instance[-1] + suffix)
        elif re.fullmatch(r"_\d+_", instance[-1]) and re.match(r".*\.sv:\d+", source):
            # flops that synthesis left unnamed are known by their source line
            match = re.match(r"(.*\.sv):(\d+)", source)
            inner.append(f"({os.path.basename(match.group(1))}:{match.group(2)})")
        else:
            inner.append(register_name(instance[-1]))
        return unit, ".".join(inner)

    def reset_kind(self, instance):
        # a register of a block that starts with the reset branch is reset in the RTL
        source = self.netlist.sources.get(instance, "")
        match = re.match(r"(.*\.sv):(\d+)", source)
        if not match:
            return "unknown since reset, no source line"
        path = os.path.normpath(os.path.join(self.source_root, match.group(1)))
        if not os.path.isfile(path):
            path = os.path.join(self.rtl, os.path.basename(match.group(1)))
        try:
            with open(path) as handle:
                lines = handle.readlines()
        except OSError:
            return "unknown since reset, source not found"
        line = int(match.group(2))
        block = "".join(lines[line - 1 : line + 2])
        if "!i_rst_n" in block:
            return "unknown since reset, reset in the RTL"
        return "unknown since reset, not reset in the RTL"

    def describe(self, bit):
        names = sorted(self.netlist.net_names.get(bit, []), key=lambda n: (n[0].count("."), n[0]))
        if not names:
            return f"net {bit}"
        name, position, width = names[0]
        return name if width == 1 else f"{name}[{position}]"


def dump_include(netlist, prefix):
    lines = [
        "initial begin",
        "  string dump_file;",
        '  dump_file = "trace.vcd";',
        '  void\'($value$plusargs("dump=%s", dump_file));',
        "  $dumpfile(dump_file);",
    ]
    for scope in sorted(netlist.scopes):
        path = prefix + "".join(f".\\{part} " for part in scope)
        lines.append(f"  $dumpvars(1, {path});")
    lines.append("end")
    return "\n".join(lines) + "\n"


def mask_include(netlist, prefix, path):
    # diagnostic only: the listed registers are set to 0 when reset is released, to find the sources they hide
    with open(path) as handle:
        wanted = {tuple(line.split()[:2]) for line in handle if len(line.split()) >= 2}
    lines = ["initial begin", "  @(posedge rst_n);"]
    found = set()
    for instance, kind, _connections, _directions in netlist.cells:
        key = Tracer.register(instance)
        if kind.startswith("DFF") and key in wanted:
            found.add(key)
            path = prefix + "".join(f".\\{part} " for part in instance)
            lines.append(f"  {path}.Q = 1'b0;")
    lines.append("end")
    for unit, register in sorted(wanted - found):
        print(f"mask: no flop of {unit} {register}")
    return "\n".join(lines) + "\n", len(lines) - 3


def cycle_of(time, period):
    return time // period


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--json", required=True)
    parser.add_argument("--top", default="cht_llc")
    parser.add_argument("--prefix", default="cht_gls_tb.u_dut")
    parser.add_argument("--dump-include")
    parser.add_argument("--vcd")
    parser.add_argument("--mask")
    parser.add_argument("--mask-include")
    parser.add_argument("--period", type=int, default=1000)
    parser.add_argument("--outputs", nargs="*", default=CONTROL_OUTPUTS)
    parser.add_argument("--source-root", default=".", help="folder the netlist's source paths start from")
    parser.add_argument("--rtl", default="rtl")
    parser.add_argument("--victims", type=int, default=12)
    args = parser.parse_args()

    netlist = Netlist(args.json, args.top)
    if args.dump_include:
        with open(args.dump_include, "w") as handle:
            handle.write(dump_include(netlist, args.prefix))
        print(f"{len(netlist.scopes)} scopes, {len(netlist.cells)} cells")
        if args.mask:
            text, count = mask_include(netlist, args.prefix, args.mask)
            with open(args.mask_include, "w") as handle:
                handle.write(text)
            print(f"{count} flops masked")
        if not args.vcd:
            return 0

    waves = Waves(args.vcd, netlist, args.prefix)
    reset = netlist.top_ports["i_rst_n"][0]
    released = next((t for t, v in zip(waves.times.get(reset, []), waves.values.get(reset, [])) if v == "1"), None)
    if released is None:
        print("FAIL: reset never released in the dump")
        return 1
    tracer = Tracer(netlist, waves, released, args.source_root, args.rtl)
    outputs = 0
    for name in args.outputs:
        bits = netlist.top_ports.get(name)
        if bits is None:
            print(f"FAIL: output {name} not in the netlist")
            return 1
        tracer.visited = set()
        sources = set()
        start = None
        for bit in bits:
            if not isinstance(bit, int):
                continue
            if bit not in waves.dumped:
                print(f"FAIL: output {name} not in the dump")
                return 1
            times = waves.times.get(bit, [])
            values = waves.values.get(bit, [])
            if waves.value(bit, released) in UNKNOWN:
                first = released
            else:
                first = next((t for t, v in zip(times, values) if t > released and v in UNKNOWN), None)
            if first is None:
                continue
            start = first if start is None else min(start, first)
            sources |= tracer.trace(bit, first)
        if start is None:
            continue
        outputs += 1
        groups = sorted({group(key) for key in sources})
        print(f"{name} unknown from cycle {cycle_of(start, args.period)}, {len(groups)} source groups:")
        for unit, register in groups:
            print(f"  {unit} {register}")

    groups = len(set(map(group, tracer.roots)))
    print(f"{outputs} control outputs unknown after reset, {len(tracer.roots)} sources in {groups} groups")
    summary = {}
    for key, entry in tracer.roots.items():
        item = summary.setdefault(group(key), {"kind": set(), "count": 0, "bits": 0, "first": entry["first"]})
        item["kind"].add(entry["kind"])
        item["count"] += 1
        item["bits"] += len(entry["bits"] - {""})
        item["first"] = min(item["first"], entry["first"])
    print(f"  {'unit':<8} {'register':<44} {'copies':>6} {'bits':>6} {'used':>5}  kind")
    for (unit, register), item in sorted(summary.items(), key=lambda pair: (pair[1]["first"], pair[0])):
        used = cycle_of(item["first"], args.period)
        kind = "; ".join(sorted(item["kind"]))
        print(f"  {unit:<8} {register:<44} {item['count']:>6} {item['bits']:>6} {used:>5}  {kind}")
    print("first registers to lose a known value, with the unknown registers feeding them at that edge")
    for name, (time, index) in sorted(tracer.victims.items(), key=lambda pair: pair[1][0])[: args.victims]:
        feeding = sorted(tracer.feeders(index, time - 1))
        print(f"  cycle {cycle_of(time, args.period):>5}  {name[0]} {name[1]}")
        for unit, register in feeding:
            print(f"               from {unit} {register}")
    return 0


def group(key):
    # copies of a register in generate blocks and arrays count as one source
    unit, register = key
    return unit, re.sub(r"\[\d+\]", "[*]", register)


if __name__ == "__main__":
    sys.exit(main())
