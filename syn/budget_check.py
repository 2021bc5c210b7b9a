#!/usr/bin/env python3
"""Budget check of the connections between blocks, from the .ports files of time_blocks.sh.

Usage: budget_check.py <timing folder> <wire allowance in ps> <unit SDC> <unit config>
       budget_check.py --hold <skew allowance in ps> <unit SDC> [<core SDC>]
       budget_check.py --hold-top <core SDC>
"""
import collections
import fnmatch
import functools
import pathlib
import re
import sys

BIT = re.compile(r"\[\d+\]$")
LANE = re.compile(r"g_lane\[\d+\]")
BUDGET = re.compile(r"port_budget\s+(\S+)\s+(input|output)\s+(\{[^}]*\}|\S+)\s+(\d+)")

# Blocks that are not laid out on their own, whose side of a connection keeps its synthesis figure
NOT_LAID_OUT = {"(top)", "tic_rst_sync", "tic_clock_gate"}


def number(text):
    return int(text) if re.fullmatch(r"-?\d+", text) else None


def read_budgets(sdc):
    """Port budgets of the unit SDC, the default delay outside a port and the clock uncertainty"""
    text = pathlib.Path(sdc).read_text()
    budgets = collections.defaultdict(list)  # (module, direction) -> [(pattern, delay)]
    for line in text.splitlines():
        line = line.strip()
        if not line.startswith("port_budget "):
            continue
        match = BUDGET.fullmatch(line)
        if not match:
            sys.exit(f"budget check: unparsed budget in {sdc}: {line}")
        module, direction, pattern, delay = match.groups()
        budgets[(module, direction)].append((pattern.strip("{}"), int(delay)))
    default = re.search(r"set input_delay_max \[expr \{([\d.]+) \* \$clk_period\}\]", text)
    flop = re.search(r"set flop_launch_max \[expr \{([\d.]+) \* \$clk_period\}\]", text)
    uncertainty = re.search(r"set_clock_uncertainty (\d+) ", text)
    if not budgets or not default or not flop or not uncertainty:
        sys.exit(f"budget check: no port budgets, default delays or uncertainty in {sdc}")
    return budgets, float(default.group(1)), float(flop.group(1)), int(uncertainty.group(1))


# HOLD
# Every line that can change a hold check must be one of these, or the check fails. A port
# delay without -max sets the minimum as well, a false path, a disabled arc, a constant or a
# derate changes the hold check of a port, an unset or a sourced file can drop the minimum
# delays, and the ports and reference pin name what the minimum delays apply to.
HOLD_TOUCH = re.compile(r"-min\b|-hold\b|set_min_delay|set_clock_uncertainty|set_clock_latency|"
                        r"set_multicycle_path|^set \w+_min |^set clk_period |"
                        r"^set_(input|output)_delay\b(?!.*\s-max\b)|set_false_path|"
                        r"set_disable_timing|set_case_analysis|set_logic_(zero|one|dc)|"
                        r"set_timing_derate|set_clock_groups|set_data_check|set_(clock_)?sense|"
                        r"\b(unset|remove)_\w+|^source\b|read_sdc|"
                        r"^set (data_inputs|port_reference)\b|^(set|lappend) untimed\b")
HOLD_LINES = {
    "ports": re.compile(r"set data_inputs \[all_inputs -no_clocks\]"),
    "ideal reference": re.compile(r"set port_reference \{\}"),
    "layout reference": re.compile(r"set port_reference \[list -reference_pin "
                                   r"\[lindex \[all_registers -clock_pins\] 0\]\]"),
    "period": re.compile(r"set clk_period (\d+)"),
    "uncertainty": re.compile(r"set_clock_uncertainty (\d+) \[get_clocks \$clk_name\]"),
    "input": re.compile(r"set input_delay_min (-?\d+|\[expr \{([\d.]+) \* \$clk_period\}\])"),
    "output": re.compile(r"set output_delay_min (-?\d+|\[expr \{([\d.]+) \* \$clk_period\}\])"),
    "inputs": re.compile(r"set_input_delay -min \$input_delay_min -clock \$clk_name "
                         r"\{\*\}\$port_reference \$data_inputs"),
    "outputs": re.compile(r"set_output_delay -min \$output_delay_min -clock \$clk_name "
                          r"\{\*\}\$port_reference \[all_outputs\]"),
}

# The interference pad of tic_top enters tic_ingest through a synchronizer, and the unit reset
# is left untimed in synthesis only, so neither false path is a connection between units.
UNTIMED_LINES = {
    "set untimed [get_ports -quiet ext_interf_i]",
    "lappend untimed {*}[get_ports -quiet rst_ni]",
    "set_false_path -from $untimed",
}


# HOLD OF THE CORE
# The core SDC is scanned the same way, and its clock and every port delay must be its own
# lines too, because a second clock or another port delay can move the hold check of a port as
# well. Its one false path is that of the reset pins and ext_interf_i, which enter tic_top
# through synchronizers.
TOP_TOUCH = re.compile(HOLD_TOUCH.pattern + r"|create_(generated_)?clock|^set clk_name |"
                       r"^set_(input|output)_delay\b|^set \w+_max ")
TOP_LINES = {
    "clock name": re.compile(r"set clk_name core_clock"),
    "period": HOLD_LINES["period"],
    "clock": re.compile(r"create_clock -name \$clk_name -period \$clk_period \[get_ports clk_i\]"),
    "uncertainty": HOLD_LINES["uncertainty"],
    "input max": re.compile(r"set input_delay_max (\d+|\[expr \{[\d.]+ \* \$clk_period\}\])"),
    "input": HOLD_LINES["input"],
    "output max": re.compile(r"set output_delay_max (\d+|\[expr \{[\d.]+ \* \$clk_period\}\])"),
    "output": HOLD_LINES["output"],
    "ports": HOLD_LINES["ports"],
    "inputs max": re.compile(r"set_input_delay -max \$input_delay_max -clock \$clk_name "
                             r"\$data_inputs"),
    "inputs": re.compile(r"set_input_delay -min \$input_delay_min -clock \$clk_name \$data_inputs"),
    "outputs max": re.compile(r"set_output_delay -max \$output_delay_max -clock \$clk_name "
                              r"\[all_outputs\]"),
    "outputs": re.compile(r"set_output_delay -min \$output_delay_min -clock \$clk_name "
                          r"\[all_outputs\]"),
}
TOP_UNTIMED_LINES = {
    "set untimed [get_ports -quiet {rst_ni presetn_i ext_interf_i}]",
    "set_false_path -from $untimed",
}


def scan_hold(sdc, touch, lines, untimed):
    """Period, uncertainty and minimum delays from the lines, each of which must appear once"""
    found = {}
    for line in pathlib.Path(sdc).read_text().splitlines():
        line = line.strip()
        if line.startswith("#") or not touch.search(line) or line in untimed:
            continue
        names = [name for name, pattern in lines.items() if pattern.fullmatch(line)]
        if len(names) != 1 or names[0] in found:
            sys.exit(f"budget check: unparsed hold line in {sdc}: {line}")
        found[names[0]] = lines[names[0]].fullmatch(line)
    if len(found) != len(lines):
        sys.exit(f"budget check: no {', '.join(sorted(set(lines) - set(found)))} in {sdc}")
    period = int(found["period"].group(1))
    minimum = {kind: round(float(found[kind].group(2)) * period) if found[kind].group(2)
               else int(found[kind].group(1)) for kind in ("input", "output")}
    return period, int(found["uncertainty"].group(1)), minimum


def check_hold_top(sdc):
    """Hold lines of the core SDC, which syn/top_inputs.tcl times tic_top with"""
    period, uncertainty, minimum = scan_hold(sdc, TOP_TOUCH, TOP_LINES, TOP_UNTIMED_LINES)
    verdict = "pass" if min(minimum.values()) >= 0 else "FAIL"
    print(f"{verdict} hold top: period {period} ps, clock uncertainty {uncertainty} ps, minimum "
          f"delay {minimum['input']} ps at inputs and {minimum['output']} ps at outputs")
    return 1 if verdict != "pass" else 0


def check_hold(sdc, allowance, core_sdc):
    """Composes the hold checks of the two sides of every connection between units"""
    _, uncertainty, minimum = scan_hold(sdc, HOLD_TOUCH, HOLD_LINES, UNTIMED_LINES)

    # The output check lets the driver change no earlier than the uncertainty less its minimum
    # delay after its own clock, and the input check covers a change as early as the minimum
    # delay less the uncertainty after the receiver's clock. The assembled core charges its own
    # uncertainty on the hold check of the receiving flop again, so the skew between the two
    # clocks that the connection tolerates is the difference less that uncertainty.
    _, core, _ = scan_hold(core_sdc, TOP_TOUCH, TOP_LINES, TOP_UNTIMED_LINES)
    earliest = uncertainty - minimum["output"]
    assumed = minimum["input"] - uncertainty
    skew = earliest - assumed - core
    verdict = "pass" if skew >= allowance else "FAIL"
    print(f"hold: clock uncertainty {uncertainty} ps in a unit and {core} ps in the core, minimum "
          f"delay {minimum['input']} ps at inputs and {minimum['output']} ps at outputs, skew "
          f"allowance {allowance} ps")
    print("verdict skew earliest assumed core: driver -> receiver")
    print(f"{verdict:4} {skew:>5} {earliest:>8} {assumed:>7} {core:>4} "
          f"every unit output -> every unit input")
    return 1 if verdict != "pass" else 0


def read_flop_inputs(config):
    """Inputs that the unit config declares driven straight from a flop, by module"""
    text = pathlib.Path(config).read_text()
    tops = dict(re.findall(r"^top_(\S+)\s*:=\s*(\S+)", text, re.MULTILINE))
    flops = {}
    for unit, ports in re.findall(r"^flops_(\S+)\s*:=\s*(.*)$", text, re.MULTILINE):
        module = tops.get(unit, unit)
        if flops.setdefault(module, set(ports.split())) != set(ports.split()):
            sys.exit(f"budget check: two lists of flop inputs for {module} in {config}")
    if not flops:
        sys.exit(f"budget check: no flop inputs in {config}")
    return flops


def main():
    if sys.argv[1] == "--hold-top":
        return check_hold_top(sys.argv[2])
    if sys.argv[1] == "--hold":
        core_sdc = sys.argv[4] if len(sys.argv) > 4 else \
            pathlib.Path(__file__).with_name("constraint.sdc")
        return check_hold(sys.argv[3], int(sys.argv[2]), core_sdc)
    folder = pathlib.Path(sys.argv[1])
    wire = int(sys.argv[2])
    budgets, default_share, flop_share, uncertainty = read_budgets(sys.argv[3])
    flop_inputs = read_flop_inputs(sys.argv[4])
    files = sorted(folder.glob("*.ports"))
    if not files:
        sys.exit(f"budget check: no .ports files in {folder}")

    # PORT FIGURES AND LINKS OF EVERY BLOCK
    inputs = collections.defaultdict(dict)  # block -> bit -> (figure, arrival at the port)
    outputs = collections.defaultdict(dict)  # block -> bit -> (figure, start)
    links = collections.defaultdict(list)
    vias = collections.defaultdict(list)  # block -> (input, shell pin, delay bound)
    modules = collections.defaultdict(dict)  # block -> unit -> module
    glues = collections.defaultdict(list)  # block -> (unit output, unit input, delay bound)
    throughs = collections.defaultdict(lambda: collections.defaultdict(set))  # output -> inputs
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
            elif field[0] == "unit" and len(field) == 3:
                modules[block][field[1]] = field[2]
            elif field[0] == "glue" and len(field) == 4:
                glues[block].append((field[1], field[2], int(field[3])))
            elif field[0] == "through" and len(field) == 3:
                throughs[block][field[2]].add(field[1])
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

    # PORT BUDGETS
    # A unit layout sees the delay outside each port, its budget of its own, the flop delay of
    # an input that the unit config declares driven by a flop, or the default. It may take the
    # period less that delay on its side, so the figure of its own side must fit that share at
    # every port. A connection with a budget of its own on either side composes when both
    # shares and the wire allowance fit one period. A side that is not laid out keeps its
    # synthesis figure, and a unit crossed without a flop adds the delay outside the input it
    # is crossed from.
    default = round(default_share * period)
    flop_delay = round(flop_share * period)
    used = set()

    def module_budget(module, direction, name):
        """(delay outside the port, its kind) for a module and a port name without the unit"""
        base = BIT.sub("", name)
        for pattern, delay in budgets.get((module, direction), []):
            # a bit is named whole, a port by a pattern
            if any(item == name if "[" in item else fnmatch.fnmatchcase(base, item)
                   for item in pattern.split()):
                used.add((module, direction, pattern))
                return delay, "budget"
        if direction == "input" and any(base.startswith(item) for item in flop_inputs.get(module, ())):
            return flop_delay, "flop"
        return default, "default"

    def budget_of(block, unit, direction, pin):
        module = modules[block].get(unit)
        if module is None:
            return None
        delay, kind = module_budget(module, direction, pin[len(unit) + 1:])
        return delay if kind == "budget" else None

    def outside(block, unit, direction, pin):
        module = modules[block].get(unit)
        return module_budget(module or "", direction, pin[len(unit) + 1:])[0]

    def laid_out(block, unit):
        return unit not in NOT_LAID_OUT and modules[block].get(unit) not in NOT_LAID_OUT

    budget_groups = collections.defaultdict(lambda: {"bits": 0, "sum": None, "glue": None,
                                                     "problems": set()})
    own_groups = collections.defaultdict(lambda: {"bits": 0, "worst": None, "share": None})

    def note(key, total, problems, glue=None):
        group = budget_groups[key]
        group["bits"] += 1
        group["sum"] = total if group["sum"] is None else max(total, group["sum"])
        if glue is not None:
            group["glue"] = glue if group["glue"] is None else max(glue, group["glue"])
        group["problems"] |= problems

    def note_own(key, need, share):
        """the figure of one side of a port bit against its share of the period"""
        group = own_groups[key]
        group["bits"] += 1
        if group["worst"] is None or need - share > group["worst"] - group["share"]:
            group["worst"], group["share"] = need, share

    for block in sorted(links):
        arrivals = collections.defaultdict(list)  # (unit, start unit) -> [(input, arrival)]
        drives = {}  # unit output -> (driver unit, figure, start unit)
        for driver_unit, driver_port, drive, unit, port, _ in links[block]:
            if drive.count(":") == 2 and not drive.startswith("box:"):
                value, start, _ = drive.split(":")
                arrivals[(unit, start)].append((port, int(value)))
                drives[driver_port] = (driver_unit, int(value), start)

        def drive_side(driver_unit, driver_port, out_figure, start, own=True):
            """share, problems and whether the driver side is checked against budgets"""
            crossing = driver_unit not in NOT_LAID_OUT and start != driver_unit
            budget = budget_of(block, driver_unit, "output", driver_port) \
                if driver_unit != "(top)" else None
            problems = set()
            segment = out_figure
            if crossing:
                # the inputs that reach this output, or every input from the start unit
                reach = throughs[block].get(driver_port, set())
                entry = [outside(block, driver_unit, "input", pin) - arrival
                         for pin, arrival in arrivals[(driver_unit, start)]
                         if pin in reach or not reach]
                if not entry:
                    problems.add(f"no input of {driver_unit} from {start}")
                segment = out_figure + max(entry, default=0)
            if budget is not None:
                share = period - budget
                if segment + uncertainty > share:
                    problems.add(f"{driver_port} needs {segment + uncertainty}")
            elif laid_out(block, driver_unit):
                share = period - default
                if crossing:
                    problems.add(f"no budget at {driver_port}")
            else:
                share = out_figure
            if own and laid_out(block, driver_unit):
                note_own((block, "out", BIT.sub("", driver_port)), segment + uncertainty, share)
            return share, problems, budget is not None or crossing

        def receive_side(unit, port, in_figure, own=True):
            budget = budget_of(block, unit, "input", port) if unit != "(top)" else None
            problems = set()
            if budget is not None:
                share = period - budget
                if in_figure > share:
                    problems.add(f"{port} needs {in_figure}")
            elif laid_out(block, unit):
                share = period - outside(block, unit, "input", port)
            else:
                share = in_figure
            if own and laid_out(block, unit):
                note_own((block, "in", BIT.sub("", port)), in_figure, share)
            return share, problems, budget is not None

        receivers = {}  # unit input -> input figure
        for driver_unit, driver_port, drive, unit, port, receive in links[block]:
            if drive in ("reset", "const", "port") or receive == "unused":
                continue
            if drive.startswith("box:") or receive.startswith("box:"):
                # a filter or stage of the corrector against its own run
                for side, direction, pin in ((drive, "output", driver_port), (receive, "input", port)):
                    if not side.startswith("box:"):
                        continue
                    _, module, name = side.split(":", 2)
                    figure = box_out(module, name) if direction == "output" else box_in(module, name)
                    if figure in (None, "unused"):
                        continue
                    delay = module_budget(module.split("$")[0], direction, name)[0]
                    key = (block, direction[:-3], LANE.sub("g_lane[*]", BIT.sub("", pin)))
                    note_own(key, figure + (uncertainty if direction == "output" else 0),
                             period - delay)
                continue
            out_figure, start, problem = resolve_drive(drive)
            in_figure, problem_in = resolve_receive(receive)
            if problem or problem_in or in_figure == "unused":
                continue
            receivers[port] = in_figure
            drive_share, drive_problems, drive_budgeted = drive_side(driver_unit, driver_port,
                                                                     out_figure, start)
            receive_share, receive_problems, receive_budgeted = receive_side(unit, port, in_figure)
            if drive_budgeted or receive_budgeted:
                key = (block, LANE.sub("g_lane[*]", BIT.sub("", driver_port)), BIT.sub("", port), "")
                note(key, drive_share + wire + receive_share, drive_problems | receive_problems)

        # across logic of the block from one unit into another
        for output, load, delay in glues[block]:
            if output not in drives or load not in receivers:
                continue
            driver_unit, out_figure, start = drives[output]
            drive_share, drive_problems, drive_budgeted = drive_side(driver_unit, output, out_figure,
                                                                     start, own=False)
            receive_share, receive_problems, receive_budgeted = receive_side(
                load.split("/")[0], load, receivers[load], own=False)
            if drive_budgeted or receive_budgeted:
                key = (block, BIT.sub("", output), BIT.sub("", load), " (glue)")
                note(key, drive_share + wire + delay + receive_share,
                     drive_problems | receive_problems, delay)

    unused = [f"{module} {direction} {pattern}" for (module, direction), entries in budgets.items()
              for pattern, _ in entries if (module, direction, pattern) not in used]
    print(f"port budgets: default {default} ps outside a port, clock uncertainty {uncertainty} ps")
    print("verdict sum bits block: driver -> receiver")
    for key, group in sorted(budget_groups.items(), key=lambda item: -item[1]["sum"]):
        block, driver_port, port, glue = key
        if group["glue"] is not None:
            glue = f" (glue of {block}, {group['glue']} ps)"
        verdict = "FAIL" if group["problems"] or group["sum"] > period else "pass"
        failed += verdict != "pass"
        problem = f", {sorted(group['problems'])[0]}" if group["problems"] else ""
        print(f"{verdict:4} {group['sum']:>5} {group['bits']:>6} {block}: {driver_port} -> {port}{glue}"
              f"{problem}")
    print("verdict need share bits block: port of a laid-out block, its own side")
    own_failed = 0
    for key, group in sorted(own_groups.items(), key=lambda item: item[1]["share"] - item[1]["worst"]):
        block, direction, port = key
        verdict = "FAIL" if group["worst"] > group["share"] else "pass"
        own_failed += verdict != "pass"
        print(f"{verdict:4} {group['worst']:>5} {group['share']:>5} {group['bits']:>6} {block}: "
              f"{direction} {port}")
    failed += own_failed
    for text in unused:
        print(f"FAIL budget of {text} matches no port")
    failed += len(unused)
    print(f"budget: {len(groups)} connections, {len(budget_groups)} with port budgets, "
          f"{len(own_groups)} ports of laid-out blocks ({own_failed} over their share), {failed} failing")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
