#!/usr/bin/env python3
import pathlib
import re
import sys


class MissingFigure(Exception):
    pass


def read(path):
    if not path.is_file():
        raise MissingFigure(f"missing {path}")
    return path.read_text(errors="replace")


def last_match(pattern, text, what):
    found = re.findall(pattern, text, re.MULTILINE)
    if not found:
        raise MissingFigure(f"no {what}")
    return found[-1]


def sections(text):
    result = {}
    name = None
    for line in text.splitlines():
        if line.startswith("=== "):
            name = line[4:].strip()
            result[name] = {}
        elif name and line.strip():
            key, _, value = line.partition(" ")
            result[name][key] = value.strip()
    return result


def field(table, section, key):
    if section not in table or key not in table[section]:
        raise MissingFigure(f"no {key} in section {section}")
    return table[section][key]


def seconds(stamp):
    total = 0.0
    for part in stamp.split(":"):
        total = total * 60 + float(part)
    return total


def summarize(work, unit):
    logs = work / "logs" / "asap7" / unit / "base"
    reports = work / "reports" / "asap7" / unit / "base"
    lines = [f"unit {unit}"]
    failures = []

    # REPORTED FIGURES
    corners = sections(read(reports / "pnr_corners.rpt"))
    final_log = read(logs / "6_report.log")
    route_log = read(logs / "5_2_route.log")

    synth_cells = last_match(
        r"^\s+(\d+)\s+\S+\s+cells$", read(reports / "synth_stat.txt"), "synthesis cell count"
    )
    logic = int(field(corners, "cells", "logic"))
    physical = int(field(corners, "cells", "physical"))
    area, utilization = last_match(
        r"^Design area ([\d.]+) um\^2 ([\d.]+)% utilization", final_log, "design area"
    )
    lines += [
        f"synth_cells {synth_cells}",
        f"cells {logic}",
        f"physical_cells {physical}",
        f"area_um2 {area}",
        f"utilization_percent {utilization}",
    ]

    signal_nets = int(field(corners, "routing", "signal_nets"))
    open_nets = int(field(corners, "routing", "open_nets"))
    drc = int(last_match(r"Number of violations = (\d+)", route_log, "router violation count"))
    lines += [f"signal_nets {signal_nets}", f"open_nets {open_nets}", f"drc {drc}"]
    if open_nets:
        failures.append(f"{open_nets} nets not routed")
    if drc:
        failures.append(f"{drc} router DRC violations")

    for corner in ("WC", "BC"):
        for check in ("setup", "hold"):
            text = field(corners, f"corner {corner}", check)
            slack, start, end = text.split()
            lines.append(f"{check}_{corner} {slack} {start} {end}")
            if float(slack) < 0:
                failures.append(f"{check} slack {slack} ps at {corner}")

    for check in ("max_slew", "max_capacitance"):
        lines.append(f"{check}_violations {field(corners, 'electrical', check)}")

    # FLOW TIME
    # Every step log ends with the elapsed time of its step, and a step without one did not
    # finish.
    steps = sorted(logs.glob("[1-6]_*.log"))
    total = 0.0
    peak = 0
    for step in steps:
        text = read(step)
        stamp = last_match(r"Elapsed time: ([\d:.]+)", text, f"elapsed time in {step.name}")
        total += seconds(stamp)
        memory = re.findall(r"Peak memory: (\d+)KB", text)
        if memory:
            peak = max(peak, int(memory[-1]))
    lines.append(f"wall_seconds {total:.0f}")
    lines.append(f"peak_memory_mb {peak // 1024}")

    lines.append("result " + ("FAIL " + "; ".join(failures) if failures else "PASS"))
    return lines, not failures


def main():
    work, unit, summary = pathlib.Path(sys.argv[1]), sys.argv[2], pathlib.Path(sys.argv[3])
    try:
        lines, passed = summarize(work, unit)
    except MissingFigure as error:
        lines, passed = [f"unit {unit}", f"result FAIL {error}"], False
    summary.write_text("\n".join(lines) + "\n")
    print("\n".join(lines))
    return 0 if passed else 1


if __name__ == "__main__":
    sys.exit(main())
