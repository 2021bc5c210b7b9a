#!/usr/bin/env python3
import pathlib
import re
import sys

CORNERS = ("WC", "BC")
REPORT_KEYS = {
    "cells": ("logic", "physical"),
    "routing": ("signal_nets", "open_nets"),
    **{f"corner {corner}": ("setup", "hold") for corner in CORNERS},
    "electrical": ("max_slew", "max_capacitance"),
    "end": (),
}


class CheckFailed(Exception):
    pass


def read(path):
    if not path.is_file():
        raise CheckFailed(f"missing {path}")
    return path.read_text(errors="replace")


def last_match(pattern, text, what):
    found = re.findall(pattern, text, re.MULTILINE)
    if not found:
        raise CheckFailed(f"no {what}")
    return found[-1]


def sections(text, source):
    result = {}
    name = None
    for number, line in enumerate(text.splitlines(), 1):
        if not line.strip():
            continue
        if line.startswith("=== ") and line[4:].strip() in REPORT_KEYS:
            name = line[4:].strip()
            if name in result:
                raise CheckFailed(f"section {name} twice in {source}")
            result[name] = {}
            continue
        key, _, value = line.partition(" ")
        if name is None or key not in REPORT_KEYS[name] or key in result[name]:
            raise CheckFailed(f"unparsed line {number} of {source}: {line.strip()}")
        result[name][key] = value.strip()
    return result


def field(table, section, key):
    if section not in table or key not in table[section]:
        raise CheckFailed(f"no {key} in section {section}")
    return table[section][key]


def count(table, section, key):
    text = field(table, section, key)
    if not text.isdigit():
        raise CheckFailed(f"unparsed {key} in section {section}: {text}")
    return int(text)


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
    corners = sections(read(reports / "pnr_corners.rpt"), "pnr_corners.rpt")
    final_log = read(logs / "6_report.log")
    route_log = read(logs / "5_2_route.log")

    # The corners step writes the end section last, so a report without it comes from a step
    # that stopped part way.
    if "end" not in corners:
        raise CheckFailed("pnr_corners.rpt ends before its end section")

    synth_cells = last_match(
        r"^\s+(\d+)\s+\S+\s+cells$", read(reports / "synth_stat.txt"), "synthesis cell count"
    )
    logic = count(corners, "cells", "logic")
    physical = count(corners, "cells", "physical")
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

    signal_nets = count(corners, "routing", "signal_nets")
    open_nets = count(corners, "routing", "open_nets")
    drc = int(last_match(r"Number of violations = (\d+)", route_log, "router violation count"))
    lines += [f"signal_nets {signal_nets}", f"open_nets {open_nets}", f"drc {drc}"]
    if open_nets:
        failures.append(f"{open_nets} nets not routed")
    if drc:
        failures.append(f"{drc} router DRC violations")

    # A slack is written to 0.1 ps, so a slack less than 0.05 ps below zero reads -0.0 and is
    # failed by its sign.
    for corner in CORNERS:
        for check in ("setup", "hold"):
            text = field(corners, f"corner {corner}", check)
            found = re.fullmatch(r"(-?\d+\.\d+) \S+ \S+", text)
            if not found:
                raise CheckFailed(f"unparsed {check} at {corner}: {text}")
            slack = found.group(1)
            lines.append(f"{check}_{corner} {text}")
            if slack.startswith("-"):
                failures.append(f"{check} slack {slack} ps at {corner}")

    for check in ("max_slew", "max_capacitance"):
        violations = count(corners, "electrical", check)
        lines.append(f"{check}_violations {violations}")
        if violations:
            failures.append(f"{violations} {check} violations")

    # FLOW COMPLETION
    # make finish prints the Total line of its elapsed time table only after every step of the
    # flow was made, and make marks a failed recipe with ***.
    flow_log = read(work / "flow.log")
    if re.search(r"^make(\[\d+\])?: \*\*\* ", flow_log, re.MULTILINE):
        failures.append("a make recipe failed in flow.log")
    if not re.search(r"^Total\s+\d+\s+\d+", flow_log, re.MULTILINE):
        failures.append("flow.log ends before make finish")

    # FLOW TIME
    # The flow keeps the log of a failed step, and time writes the exit status or signal above
    # the elapsed time, so an elapsed time alone does not show that the step finished.
    steps = sorted(logs.glob("[1-6]_*.log"))
    for stage in "123456":
        if not any(step.name.startswith(f"{stage}_") for step in steps):
            failures.append(f"no step log of stage {stage}")
    total = 0.0
    peak = 0
    for step in steps:
        text = read(step)
        failed = r"^Command (exited with non-zero status|terminated by signal)"
        if re.search(failed, text, re.MULTILINE):
            failures.append(f"step {step.stem} failed")
        stamp, memory = last_match(
            r"Elapsed time: (\d+(?::\d+)*(?:\.\d+)?)\[h:\]min:sec\..*Peak memory: (\d+)KB",
            text,
            f"elapsed time in {step.name}",
        )
        total += seconds(stamp)
        peak = max(peak, int(memory))
    lines.append(f"wall_seconds {total:.0f}")
    lines.append(f"peak_memory_mb {peak // 1024}")

    lines.append("result " + ("FAIL " + "; ".join(failures) if failures else "PASS"))
    return lines, not failures


def main():
    work, unit, summary = pathlib.Path(sys.argv[1]), sys.argv[2], pathlib.Path(sys.argv[3])
    try:
        lines, passed = summarize(work, unit)
    except CheckFailed as error:
        lines, passed = [f"unit {unit}", f"result FAIL {error}"], False
    summary.write_text("\n".join(lines) + "\n")
    print("\n".join(lines))
    return 0 if passed else 1


if __name__ == "__main__":
    sys.exit(main())
