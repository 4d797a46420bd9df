import argparse
import re
import sys

TOP = "cht_llc"
UNITS = ["cht_up_port", "cht_tag_pipe", "cht_mshr", "cht_data_path", "cht_salt_mgr", "cht_apb_regs"]
INSTANCES = {"u_up": "cht_up_port", "u_tag": "cht_tag_pipe", "u_mshr": "cht_mshr", "u_dp": "cht_data_path",
             "u_salt": "cht_salt_mgr", "u_regs": "cht_apb_regs"}
MACRO = re.compile(r"fake(ram|regfile)")
GAPS = {"ports_without_delay": "ports without both delays", "unconstrained_endpoints": "unconstrained endpoints"}


class ReportError(Exception):
    pass


# leaf cells and submodules of every module in the yosys report
def read_stat(path):
    modules = {}
    module = None
    group = None
    with open(path) as report:
        for number, line in enumerate(report, 1):
            text = line.rstrip("\n")
            header = re.fullmatch(r"=== (.+) ===", text)
            if header:
                if header.group(1) == "design hierarchy":
                    break
                module = modules.setdefault(header.group(1), {"cells": {}, "submodules": {}})
                group = None
                continue
            if module is None or not text.strip():
                continue
            if re.fullmatch(r"\s+(\+-+|\|).*", text) or re.match(r"\s+(Chip area|of which)", text):
                continue
            row = re.fullmatch(r"\s+(\d+|-)\s+(\S+)( +)(\S.*)", text)
            if not row:
                raise ReportError(f"{path}:{number}: cannot parse '{text.strip()}'")
            if len(row.group(3)) == 1:
                group = row.group(4) if row.group(4) in ("cells", "submodules") else None
            elif group is not None and row.group(1) != "-":
                module[group][row.group(4)] = int(row.group(1))
            else:
                raise ReportError(f"{path}:{number}: entry outside a cell list '{text.strip()}'")
    if not modules:
        raise ReportError(f"{path}: no module sections")
    return modules


# standard cells and macros of a module and everything below it
def count(modules, name, seen=()):
    if name not in modules or name in seen:
        raise ReportError(f"module {name} missing from the cell report")
    cells = 0
    macros = 0
    for kind, number in modules[name]["cells"].items():
        if kind.startswith("$"):
            raise ReportError(f"unmapped cell {kind} in {name}")
        if MACRO.match(kind):
            macros += number
        else:
            cells += number
    for child, number in modules[name]["submodules"].items():
        child_cells, child_macros = count(modules, child, seen + (name,))
        cells += number * child_cells
        macros += number * child_macros
    return cells, macros


def read_keys(path, keys):
    values = {}
    try:
        with open(path) as report:
            for number, line in enumerate(report, 1):
                row = re.fullmatch(r"(\w+) (-?[0-9]+(?:\.[0-9]+)?)( ps)?", line.strip())
                if not row:
                    raise ReportError(f"{path}:{number}: cannot parse '{line.strip()}'")
                if row.group(1) in values:
                    raise ReportError(f"{path}:{number}: {row.group(1)} given twice")
                values[row.group(1)] = float(row.group(2))
    except OSError as error:
        raise ReportError(str(error))
    missing = [key for key in keys if key not in values]
    if missing:
        raise ReportError(f"{path}: missing {', '.join(missing)}")
    return values


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", required=True)
    parser.add_argument("--stat", required=True)
    parser.add_argument("--buffer", required=True)
    parser.add_argument("--timing", nargs=2, required=True)
    parser.add_argument("--limit", type=int)
    args = parser.parse_args()

    try:
        modules = read_stat(args.stat)
        total, macros = count(modules, TOP)
        buffer = read_keys(args.buffer, ["cells_before", "cells", "macros"])
        timing = [read_keys(path, ["worst_slack", "worst_hold_slack", "tns", *GAPS]) for path in args.timing]

        # both tools must count the same synthesized netlist
        if buffer["cells_before"] != total or buffer["macros"] != macros:
            raise ReportError(f"yosys counts {total} cells and {macros} macros, openroad "
                              f"{buffer['cells_before']:.0f} and {buffer['macros']:.0f}")

        # Synthesis may flatten a unit's own logic into the top level and keep its submodules, which
        # then hang below the top level. They are given to their unit by instance path.
        units = {unit: 0 for unit in UNITS}
        flattened = set(UNITS)
        for child, number in modules[TOP]["submodules"].items():
            module, _, path = child.partition("$")
            parts = path.split(".")
            unit = INSTANCES.get(parts[1]) if len(parts) > 1 and parts[0] == TOP else None
            if unit is None or number != 1:
                raise ReportError(f"unexpected child {child} of {TOP}")
            if module == unit and len(parts) == 2:
                flattened.discard(unit)
            units[unit] += count(modules, child)[0]
        if args.limit and flattened:
            raise ReportError(f"cannot count the cells of {', '.join(sorted(flattened))}, flattened into {TOP}")
    except ReportError as error:
        print(f"{args.build}: {error}")
        return 1

    status = 0
    for step, cells, report in (("synthesis", total, timing[0]), ("buffered", buffer["cells"], timing[1])):
        print(f"{args.build:8} {step:10} {cells:>9,.0f} cells {macros:>4} macros  setup "
              f"{report['worst_slack']:>9.1f} ps  hold {report['worst_hold_slack']:>7.1f} ps  "
              f"tns {report['tns']:>12.1f} ps")
    # the buffered netlist is the sign-off point, so negative slack there fails the build
    for key, name in (("worst_slack", "setup"), ("worst_hold_slack", "hold")):
        if timing[1][key] < 0:
            print(f"{args.build:8} buffered   negative {name} slack")
            status = 1
    # a port or endpoint left untimed fails either step, since its slack is not in the figures
    for step, report in (("synthesis", timing[0]), ("buffered", timing[1])):
        for key, name in GAPS.items():
            if report[key]:
                print(f"{args.build:8} {step:10} {report[key]:.0f} {name}")
                status = 1
    glue = total - sum(units.values())
    for unit in UNITS + ["top level"]:
        cells = glue if unit == "top level" else units[unit]
        verdict = ""
        if unit in flattened:
            verdict = "  in its submodules, its own logic is counted in the top level"
        elif args.limit and unit != "top level" and cells > args.limit:
            verdict = f"  over the {args.limit:,} limit"
            status = 1
        print(f"{args.build:8} synthesis  {cells:>9,} cells in {unit}{verdict}")
    return status


if __name__ == "__main__":
    sys.exit(main())
