import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
CHECKS = {"max": "setup", "min": "hold"}
GAPS = {"ports_without_delay": "ports without both delays", "unconstrained_endpoints": "unconstrained endpoints"}


def read(path, failures):
    if not path.is_file():
        failures.append(f"missing {path.name}")
        return None
    return path.read_text(errors="replace")


def synth_cells(text, unit, failures):
    # top module section of the flat synthesis statistics
    section = text.split(f"=== {unit} ===", 1)
    match = re.search(r"^\s*(\d+)\s+\S+\s+cells$", section[-1], re.M) if len(section) == 2 else None
    if not match:
        failures.append("cell count not found in synth_stat.txt")
        return None, None
    macros = sum(int(m) for m in re.findall(r"^\s*(\d+)\s+\S+\s+fake(?:ram|regfile)\w*$", section[1], re.M))
    return int(match.group(1)) - macros, macros


def drc_count(text):
    return len(re.findall(r"^\s*violation type:", text, re.M))


def signoff(text, failures):
    values = {}
    for line in text.splitlines():
        fields = line.split()
        if len(fields) == 2 and fields[0] in ("unrouted_nets", *GAPS) and re.fullmatch(r"[0-9]+", fields[1]):
            if fields[0] in values:
                failures.append(f"{fields[0]} given twice in 6_signoff.rpt")
            values[fields[0]] = int(fields[1])
        elif len(fields) == 4 and fields[0] == "slack" and fields[1] in CORNERS and fields[2] in CHECKS:
            if (fields[1], CHECKS[fields[2]]) in values:
                failures.append(f"slack {fields[1]} {fields[2]} given twice in 6_signoff.rpt")
            try:
                values[(fields[1], CHECKS[fields[2]])] = float(fields[3])
            except ValueError:
                failures.append(f"unparsed line in 6_signoff.rpt: {line}")
        elif line.strip():
            failures.append(f"unparsed line in 6_signoff.rpt: {line}")
    return values


def main():
    work, unit, flow_status = Path(sys.argv[1]), sys.argv[2], int(sys.argv[3])
    reports = work / "reports" / "asap7" / unit / "base"
    failures = []
    if flow_status != 0:
        failures.append(f"flow exited with status {flow_status}" + (" (time-out)" if flow_status == 124 else ""))

    cells = macros = None
    stat = read(reports / "synth_stat.txt", failures)
    if stat is not None:
        cells, macros = synth_cells(stat, unit, failures)

    drc = None
    drc_report = read(reports / "5_route_drc.rpt", failures)
    if drc_report is not None:
        drc = drc_count(drc_report)
        if drc:
            failures.append(f"{drc} router DRC violations")

    values = {}
    signoff_report = read(reports / "6_signoff.rpt", failures)
    if signoff_report is not None:
        values = signoff(signoff_report, failures)
        if "unrouted_nets" not in values:
            failures.append("unrouted net count missing from 6_signoff.rpt")
        elif values["unrouted_nets"]:
            failures.append(f"{values['unrouted_nets']} unrouted nets")
        for key, name in GAPS.items():
            if key not in values:
                failures.append(f"count of {name} missing from 6_signoff.rpt")
            elif values[key]:
                failures.append(f"{values[key]} {name}")
        for corner in CORNERS:
            for check in CHECKS.values():
                slack = values.get((corner, check))
                if slack is None:
                    failures.append(f"{check} slack at {corner} missing from 6_signoff.rpt")
                elif abs(slack) >= 1e20:
                    failures.append(f"no constrained {check} path at {corner}")
                elif slack < 0:
                    failures.append(f"negative {check} slack at {corner}: {slack} ps")

    elapsed = peak = None
    time_report = read(work / "time.txt", failures)
    if time_report is not None:
        match = re.search(r"elapsed ([\d.]+) s peak (\d+) KB", time_report)
        if match:
            elapsed, peak = float(match.group(1)), int(match.group(2))
        else:
            failures.append("unparsed time.txt")

    commit = read(work / "commit.txt", failures)
    commit = " ".join(commit.split()) if commit else "unknown"

    def show(value, form="{}"):
        return "-" if value is None else form.format(value)

    row = [
        unit,
        "FAIL" if failures else "PASS",
        f"cells {show(cells)}",
        f"macros {show(macros)}",
        f"drc {show(drc)}",
        f"unrouted {show(values.get('unrouted_nets'))}",
    ]
    row += [f"{key} {show(values.get(key))}" for key in GAPS]
    for corner in CORNERS:
        for check in CHECKS.values():
            row.append(f"{corner.lower()}_{check} {show(values.get((corner, check)))}")
    row += [
        f"minutes {show(elapsed and elapsed / 60, '{:.0f}')}",
        f"peak_gb {show(peak and peak / 2**20, '{:.1f}')}",
        f"commit {commit}",
    ]
    print(" ".join(row))
    for failure in failures:
        print(f"  {failure}")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
