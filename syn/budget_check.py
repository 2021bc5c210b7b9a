#!/usr/bin/env python3
"""Budget check of the connections between blocks, from the .ports files of time_blocks.sh.

Usage: budget_check.py <timing folder> <wire allowance in ps>
"""
import collections
import functools
import pathlib
import re
import sys

BIT = re.compile(r"\[\d+\]$")
LANE = re.compile(r"g_lane\[\d+\]")


def number(text):
    return int(text) if re.fullmatch(r"-?\d+", text) else None


def main():
    folder = pathlib.Path(sys.argv[1])
    wire = int(sys.argv[2])
    files = sorted(folder.glob("*.ports"))
    if not files:
        sys.exit(f"budget check: no .ports files in {folder}")

    # PORT FIGURES AND LINKS OF EVERY BLOCK
    inputs = collections.defaultdict(dict)  # block -> bit -> (figure, arrival at the port)
    outputs = collections.defaultdict(dict)  # block -> bit -> (figure, start)
    links = collections.defaultdict(list)
    vias = collections.defaultdict(list)  # block -> (input, shell pin, delay bound)
    period = None
    for path in files:
        block = None
        for line in path.read_text().splitlines():
            field = line.split()
            if field[0] == "block":
                block = field[1]
            elif field[0] == "period":
                period = int(field[1])
            elif field[0] == "port" and field[1] == "in" and len(field) == 5:
                figure = "unused" if field[3] == "unused" else number(field[3])
                inputs[block][field[2]] = (figure, number(field[4]))
            elif field[0] == "port" and field[1] == "out" and len(field) == 5:
                outputs[block][field[2]] = (number(field[3]), field[4])
            elif field[0] == "via" and len(field) == 4:
                vias[block].append((field[1], field[2], int(field[3])))
            elif field[0] == "link" and len(field) == 7:
                links[block].append(field[1:])
            else:
                sys.exit(f"budget check: unparsed line in {path}: {line}")
    if period is None:
        sys.exit("budget check: no period in the .ports files")

    # FIGURES OF A SHELL
    # A module timed on its own gives the figures of its shells in the blocks above it. An input
    # that reaches a shell inside the module without a flop adds the figure of that shell.
    def resolve_drive(drive):
        """(figure, start unit, problem) of the driver side of a link"""
        if drive.startswith("box:"):
            _, module, port = drive.split(":", 2)
            return box_out(module, port), "", "" if box_out(module, port) is not None \
                else f"no output figure of {module} {port}"
        if drive == "untimed":
            return None, "", "no arrival"
        value, start = drive.split(":", 1)
        if start.startswith("box:"):
            _, module, port, arrival = start.split(":")
            inner = box_out(module, port)
            if inner is None:
                return None, module, f"no output figure of {module} {port}"
            return int(value) - int(arrival) + inner, module, ""
        return int(value), start.split(":", 1)[0], ""

    def resolve_receive(receive):
        if receive.startswith("box:"):
            _, module, port = receive.split(":", 2)
            value = box_in(module, port)
            return value, "" if value is not None else f"no input figure of {module} {port}"
        if receive == "untimed":
            return None, "no required time"
        return int(receive), ""

    # An input that reaches only unused inputs of shells counts as unused itself.
    @functools.lru_cache(maxsize=None)
    def composed_inputs(module):
        composed = {}
        paths = [(pin, receive, delay) for pin, receive, delay in vias[module]]
        for _, _, drive, _, _, receive in links[module]:
            if drive.count(":") != 2:
                continue
            value, _, pin = drive.split(":")
            if pin not in inputs[module] or inputs[module][pin][1] is None:
                continue
            paths.append((pin, receive, int(value) - inputs[module][pin][1]))
        for pin, receive, delay in paths:
            inner, problem = resolve_receive(receive)
            if problem:
                continue
            if inner == "unused":
                composed.setdefault(pin, "unused")
                continue
            figure = delay + inner
            old = composed.get(pin)
            composed[pin] = figure if old in (None, "unused") else max(figure, old)
        return composed

    @functools.lru_cache(maxsize=None)
    def box_in(module, port):
        if module not in inputs:
            return None
        direct = inputs[module].get(port, (None, None))[0]
        composed = composed_inputs(module).get(port)
        found = [value for value in (direct, composed) if value not in (None, "unused")]
        if found:
            return max(found)
        return "unused" if "unused" in (direct, composed) else None

    @functools.lru_cache(maxsize=None)
    def box_out(module, port):
        value, start = outputs[module].get(port, (None, "-"))
        if value is None:
            return None
        if start.startswith("box:"):
            _, inner_module, inner_port, arrival = start.split(":")
            inner = box_out(inner_module, inner_port)
            return None if inner is None else value - int(arrival) + inner
        return value

    # CONNECTIONS
    # A link that starts at an input of a block timed as a shell is part of a connection of the
    # block above, where it is checked.
    shells = set()
    for block in links:
        for link in links[block]:
            shells |= {field.split(":")[1] for field in (link[2], link[5]) if field.startswith("box:")}
    groups = collections.defaultdict(lambda: {"bits": 0, "sum": None, "out": None, "in": None,
                                              "starts": set(), "problems": []})
    skipped = collections.Counter()
    for block in sorted(links):
        for driver_unit, driver_port, drive, unit, port, receive in links[block]:
            if drive in ("reset", "const", "port"):
                skipped[drive] += 1
                continue
            if receive == "unused":
                skipped["unused"] += 1
                continue
            if block in shells and drive.count(":") == 2 and drive.split(":")[2] in inputs[block]:
                skipped["from an input of a shell"] += 1
                continue
            # a shell flop as driver stands for the output port of its module
            if "/shell_q_" in driver_port and drive.count(":") == 4:
                driver_port = f"{driver_unit}/{drive.split(':')[3]}"
            key = (block, LANE.sub("g_lane[*]", driver_unit), LANE.sub("g_lane[*]", BIT.sub("", driver_port)),
                   LANE.sub("g_lane[*]", BIT.sub("", port)))
            group = groups[key]
            group["bits"] += 1
            in_figure, problem_in = resolve_receive(receive)
            if in_figure == "unused":
                skipped["unused"] += 1
                continue
            out_figure, start, problem = resolve_drive(drive)
            problems = [text for text in (problem, problem_in) if text]
            group["problems"] += [f"{text} at {port}" for text in problems]
            if start:
                group["starts"].add(LANE.sub("g_lane[*]", start))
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
        block, driver_unit, driver_port, port = key
        if group["problems"]:
            verdict = "FAIL " + group["problems"][0]
        elif group["sum"] > limit:
            verdict = "FAIL"
        else:
            verdict = "pass"
        failed += verdict != "pass"
        unit = LANE.sub("g_lane[*]", driver_unit)
        others = sorted(start for start in group["starts"] if start != unit)
        through = f" (from {', '.join(others)})" if others else ""
        figures = [group[name] if group[name] is not None else "-" for name in ("sum", "out", "in")]
        rows.append(f"{verdict:4} {figures[0]:>5} {figures[1]:>5} {figures[2]:>5} "
                    f"{group['bits']:>6} {block}: {driver_port}{through} -> {port}")
    print(f"budget: period {period} ps, wire allowance {wire} ps, limit {limit} ps")
    print("verdict sum out in bits block: driver -> receiver")
    for row in rows:
        print(row)
    print("not checked: " + ", ".join(f"{count} bits {what}" for what, count in sorted(skipped.items())))
    print(f"budget: {len(groups)} connections, {failed} failing")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
