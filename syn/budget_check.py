#!/usr/bin/env python3
"""Budget check of the connections between blocks, from the .ports files of time_blocks.sh.

Usage: budget_check.py <timing folder> <wire allowance in ps>
"""
import collections
import pathlib
import re
import sys

# Bits of one port, and lanes of one filter, are reported as one connection
BIT = re.compile(r"\[\d+\]$")
LANE = re.compile(r"g_lane\[\d+\]")


def port_base(name):
    return LANE.sub("g_lane[*]", BIT.sub("", name))


def number(text):
    return int(text) if re.fullmatch(r"-?\d+", text) else None


def main():
    folder = pathlib.Path(sys.argv[1])
    wire = int(sys.argv[2])
    files = sorted(folder.glob("*.ports"))
    if not files:
        sys.exit(f"budget check: no .ports files in {folder}")

    # PORT FIGURES OF EVERY BLOCK
    # The worst bit of each port, because a black box gives no reliable bit order.
    blocks = {}
    links = []
    period = None
    for path in files:
        block = None
        for line in path.read_text().splitlines():
            field = line.split()
            if field[0] == "block":
                block = field[1]
                blocks.setdefault(block, {})
            elif field[0] == "period":
                period = int(field[1])
            elif field[0] == "port":
                key = (field[1], BIT.sub("", field[2]))
                value = number(field[3])
                old = blocks[block].get(key, 0)
                blocks[block][key] = None if value is None or old is None else max(old, value)
            elif field[0] == "link":
                links.append((path.stem, field[1:]))
            else:
                sys.exit(f"budget check: unparsed line in {path}: {line}")
    if period is None:
        sys.exit("budget check: no period in the .ports files")

    def box_figure(text, direction):
        _, module, port = text.split(":", 2)
        if module not in blocks:
            return None, f"no timing of {module}"
        value = blocks[module].get((direction, BIT.sub("", port)), "missing")
        if value == "missing" or value is None:
            return None, f"no figure of {module} {port}"
        return value, ""

    # CONNECTIONS
    groups = collections.defaultdict(lambda: {"bits": 0, "sum": None, "out": None, "in": None,
                                              "starts": set(), "problems": []})
    skipped = collections.Counter()
    for source, (driver_unit, driver_port, drive, unit, port, receive) in links:
        if drive in ("reset", "const", "port"):
            skipped[drive] += 1
            continue
        if receive == "unused":
            skipped["unused"] += 1
            continue
        group = groups[(source, driver_unit, port_base(driver_port), unit, port_base(port))]
        group["bits"] += 1
        problems = []
        if drive.startswith("box:"):
            out_figure, problem = box_figure(drive, "out")
        elif drive == "untimed":
            out_figure, problem = None, f"no arrival at {driver_port}"
        else:
            value, start = drive.split(":")
            out_figure, problem = int(value), ""
            group["starts"].add(start)
        problems += [problem] if problem else []
        if receive.startswith("box:"):
            in_figure, problem = box_figure(receive, "in")
        elif receive == "untimed":
            in_figure, problem = None, f"no required time at {port}"
        else:
            in_figure, problem = int(receive), ""
        problems += [problem] if problem else []
        group["problems"] += problems
        if out_figure is not None:
            group["out"] = max(out_figure, group["out"] or out_figure)
        if in_figure is not None:
            group["in"] = max(in_figure, group["in"] or in_figure)
        if not problems:
            total = out_figure + in_figure
            group["sum"] = max(total, group["sum"] or total)

    # REPORT
    limit = period - wire
    failed = 0
    rows = []
    for key, group in sorted(groups.items(), key=lambda item: -(item[1]["sum"] or 10**6)):
        source, driver_unit, driver_port, unit, port = key
        if group["problems"]:
            verdict = "FAIL " + group["problems"][0]
        elif group["sum"] > limit:
            verdict = "FAIL"
        else:
            verdict = "pass"
        failed += verdict != "pass"
        others = sorted(group["starts"] - {driver_unit})
        through = f" (from {', '.join(others)})" if others else ""
        figures = [group[name] if group[name] is not None else "-" for name in ("sum", "out", "in")]
        rows.append(f"{verdict:4} {figures[0]:>5} {figures[1]:>5} {figures[2]:>5} "
                    f"{group['bits']:>6} {source}: {driver_port}{through} -> {port}")
    print(f"budget: period {period} ps, wire allowance {wire} ps, limit {limit} ps")
    print("verdict sum out in bits block: driver -> receiver")
    for row in rows:
        print(row)
    print("not checked: " + ", ".join(f"{count} bits {what}" for what, count in sorted(skipped.items())))
    print(f"budget: {len(groups)} connections, {failed} failing")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
