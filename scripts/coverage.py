#!/usr/bin/env python3

import argparse
import collections
import os
import re
import subprocess
import sys

TARGET = 90.0


class ToolError(Exception):
    pass


def tool(*arguments):
    command = ["verilator_coverage", *arguments]
    try:
        result = subprocess.run(command, capture_output=True, text=True, check=False)
    except OSError as error:
        raise ToolError(f"cannot run verilator_coverage: {error}") from error
    if result.returncode:
        last = (result.stderr or result.stdout).strip().splitlines()[-1:]
        raise ToolError(f"{' '.join(command[:3])} ... exit {result.returncode}: "
                        + " ".join(last))
    return result.stdout


def read_records(path):
    """The points of a data file that verilator_coverage wrote, as (fields, key, count)."""
    records = []
    with open(path, encoding="utf-8") as handle:
        for line in handle:
            if not line.startswith("C '"):
                continue
            key, _, count = line[3:].rstrip("\n").rpartition("' ")
            fields = dict(item.partition("\002")[::2] for item in key.split("\001")[1:])
            records.append((fields, key, count))
    return records


def write_records(path, records):
    with open(path, "w", encoding="utf-8") as handle:
        handle.write("# SystemC::Coverage-3\n")
        for _, key, count in records:
            handle.write(f"C '{key}' {count}\n")


# Verilator keeps a point per parameter set (page v_line/tic_lane_fold__I10_O11) and per group
# of instances (hier), so both are reduced to the file's name and verilator_coverage then adds
# the counts of one source position.
def by_position(fields, key):
    unit = os.path.splitext(fields["f"])[0]
    parts = []
    for item in key.split("\001")[1:]:
        name, _, value = item.partition("\002")
        if name == "page":
            value = value.split("/")[0] + "/" + unit
        elif name == "h":
            value = unit
        parts.append(f"\001{name}\002{value}")
    return "".join(parts)


def read_info(path):
    """Line counts per file from the lcov file of verilator_coverage --write-info."""
    lines = collections.defaultdict(dict)
    source = None
    with open(path, encoding="utf-8") as handle:
        for text in handle:
            text = text.strip()
            if text.startswith("SF:"):
                source = text[3:]
            elif text.startswith("DA:"):
                number, count = text[3:].split(",")[:2]
                lines[source][int(number)] = int(count)
    return lines


SUMMARY = re.compile(r"^\s*(\w+)\s*:\s*[\d.]+%\s*\(\s*(\d+)\s*/\s*(\d+)\s*\)\s*$")


def summary(report):
    """Hit and total per point type of the first 'Coverage Summary' of a report."""
    totals = {}
    for text in report.splitlines():
        match = SUMMARY.match(text)
        if match:
            totals.setdefault(match.group(1), (int(match.group(2)), int(match.group(3))))
        elif totals:
            break
    return totals


def per_unit(report):
    """Hit and total per unit and point type of the hierarchy part of a report."""
    units = collections.defaultdict(dict)
    unit = None
    section = False
    for text in report.splitlines():
        if text.startswith("Hierarchy Coverage Summary"):
            section = True
        elif section and text and not text.startswith(" "):
            break
        elif section and text.startswith("  ") and not text.startswith("    "):
            unit = text.strip()
        elif section and unit:
            match = SUMMARY.match(text)
            if match:
                units[unit][match.group(1)] = (int(match.group(2)), int(match.group(3)))
    return units


def read_exclusions(path):
    exclusions = []
    with open(path, encoding="utf-8") as handle:
        for number, text in enumerate(handle, 1):
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            parts = [part.strip() for part in text.split("|")]
            if len(parts) != 3 or not all(parts):
                sys.exit(f"{path}:{number}: expected 'file | source text | reason'")
            exclusions.append({"file": parts[0], "text": parts[1], "reason": parts[2],
                               "where": f"{path}:{number}", "at": set(), "lines": 0,
                               "branches": 0})
    return exclusions


def find_exclusions(exclusions):
    by_file = collections.defaultdict(set)
    for exclusion in exclusions:
        if not os.path.isfile(exclusion["file"]):
            continue
        with open(exclusion["file"], encoding="utf-8") as handle:
            for number, text in enumerate(handle, 1):
                if exclusion["text"] in text:
                    exclusion["at"].add(number)
        by_file[exclusion["file"]] |= exclusion["at"]
    return by_file


def fail(text):
    print(f"FAIL   coverage: {text}")
    print("0 passed, 1 failed")
    return 1


def main():
    parser = argparse.ArgumentParser(
        description="Merge the coverage data of the last top-level test run.")
    parser.add_argument("--build", default="build/tb", help="build folder of dv/run_tests.sh")
    parser.add_argument("--exclusions", default="dv/coverage_exclusions.txt")
    parser.add_argument("--rtl", default="rtl/", help="prefix of the files that count")
    parser.add_argument("--plan", default="dv/tb/", help="prefix of the test-plan cover points")
    parser.add_argument("--uncovered", action="store_true",
                        help="list every uncovered line and branch")
    args = parser.parse_args()

    data_dir = os.path.join(args.build, "coverage")
    runs_file = os.path.join(data_dir, "runs.txt")
    if not os.path.isfile(runs_file):
        return fail(f"no {runs_file}, run the tests with COVERAGE=1 first")

    # RUN DATA
    inputs = []
    missing = []
    with open(runs_file, encoding="utf-8") as handle:
        for entry in handle:
            if not entry.strip():
                continue
            name, seed = entry.split()[:2]
            path = os.path.join(data_dir, f"{name}_{seed}.dat")
            if os.path.isfile(path):
                inputs.append(path)
            else:
                missing.append(f"{name} seed {seed}")
    if missing or not inputs:
        for run in missing:
            print(f"FAIL   coverage: no data from {run}")
        print("0 passed, 1 failed")
        return 1

    try:
        return report(args, data_dir, inputs)
    except ToolError as error:
        return fail(str(error))


def report(args, data_dir, inputs):
    # MERGE
    merged_file = os.path.join(data_dir, "merged.dat")
    tool("--write", merged_file, *inputs)
    records = read_records(merged_file)
    print(f"{len(inputs)} runs merged into {merged_file}")

    # SELECTION
    # The RTL's lines and branches, the branches without those on excluded lines, and the cover
    # points of the test plan and of the RTL, each written as its own data file.
    exclusions = read_exclusions(args.exclusions)
    excluded = find_exclusions(exclusions)
    code = []
    branches = []
    plan = []
    for fields, key, count in records:
        path = fields.get("f", "")
        kind = fields.get("t")
        if kind in ("line", "branch") and path.startswith(args.rtl):
            code.append((fields, by_position(fields, key), count))
            line = int(fields["l"])
            if kind == "branch" and line not in excluded.get(path, ()):
                branches.append((fields, by_position(fields, key), count))
            elif kind == "branch":
                for exclusion in exclusions:
                    if exclusion["file"] == path and line in exclusion["at"]:
                        exclusion["branches"] += 1
        elif kind == "covergroup" and path.startswith(args.plan):
            plan.append((fields, key, count))
        elif kind == "user" and path.startswith((args.plan, args.rtl)):
            plan.append((fields, key, count))
    code_file = os.path.join(data_dir, "rtl_code.dat")
    branch_file = os.path.join(data_dir, "rtl_branches.dat")
    plan_file = os.path.join(data_dir, "plan.dat")
    write_records(code_file, code)
    write_records(branch_file, branches)
    write_records(plan_file, plan)
    # The branch counts are a tool merge of the positions above, so the holes are read back.
    merged_branches = os.path.join(data_dir, "rtl_branches_merged.dat")
    tool("--write", merged_branches, branch_file)

    # LINES
    # A source line counts once, hit when any point on it or spanning it was hit.
    info_file = os.path.join(data_dir, "rtl_code.info")
    tool("--write-info", info_file, code_file)
    line_counts = read_info(info_file)
    for exclusion in exclusions:
        found = line_counts.get(exclusion["file"], {})
        exclusion["lines"] = sum(1 for number in exclusion["at"] if number in found)
    for path, numbers in excluded.items():
        for number in numbers:
            line_counts.get(path, {}).pop(number, None)

    # BRANCHES
    branch_report = tool("--report", "summary,hier", branch_file)
    branch_hit, branch_count = summary(branch_report).get("branch", (0, 0))
    branch_units = per_unit(branch_report)

    # TABLE
    status = 0
    line_hit = 0
    line_count = 0
    holes = []
    missed = collections.defaultdict(list)
    for fields, _, count in read_records(merged_branches):
        if not int(count):
            missed[fields["f"]].append((int(fields["l"]), fields.get("o", "")))
    print(f"{'file':28} {'lines':>15} {'branches':>15}")
    for path in sorted(set(line_counts) | set(missed)):
        counts = line_counts.get(path, {})
        hit = sum(1 for count in counts.values() if count)
        line_hit += hit
        line_count += len(counts)
        unit = os.path.splitext(path)[0]
        unit_hit, unit_count = branch_units.get(unit, {}).get("branch", (0, 0))
        print(f"{path[len(args.rtl):]:28} {ratio(hit, len(counts)):>15} "
              f"{ratio(unit_hit, unit_count):>15}")
        missed_lines = sorted(number for number, count in counts.items() if not count)
        holes.append((len(missed_lines) + len(missed[path]), path, missed_lines,
                      sorted(missed[path])))
    print(f"{'total':28} {ratio(line_hit, line_count):>15} "
          f"{ratio(branch_hit, branch_count):>15}")
    if sum(unit.get("branch", (0, 0))[1] for unit in branch_units.values()) != branch_count:
        print("FAIL   coverage: branch counts per file do not add up to the total")
        status = 1
    line_total = 100.0 * line_hit / max(line_count, 1)
    branch_total = 100.0 * branch_hit / max(branch_count, 1)

    # HOLES
    shown = holes if args.uncovered else sorted(holes, reverse=True)[:8]
    print("uncovered lines and branches" + ("" if args.uncovered else ", largest files"))
    for count, path, missed_lines, missed_branches in shown:
        if not count:
            continue
        print(f"  {path}: lines {compress(missed_lines) or '-'}")
        if missed_branches:
            print("    branches " + ", ".join(f"{n} {o}" for n, o in missed_branches))

    # EXCLUSIONS
    stale = [e for e in exclusions if not e["lines"] and not e["branches"]]
    print(f"{len(exclusions)} exclusions, {sum(e['lines'] for e in exclusions)} lines and "
          f"{sum(e['branches'] for e in exclusions)} branches excluded")
    for exclusion in stale:
        print(f"FAIL   exclusion {exclusion['where']} matches no coverage point: "
              f"{exclusion['file']} | {exclusion['text']}")

    # COVER POINTS
    # The test plan's covergroups from dv/tb, and the cover properties of dv/tb and the RTL.
    plan_totals = summary(tool("--report", "summary", plan_file))
    plan_hit = sum(plan_totals.get(kind, (0, 0))[0] for kind in ("covergroup", "user"))
    plan_count = sum(plan_totals.get(kind, (0, 0))[1] for kind in ("covergroup", "user"))
    plan_dir = os.path.join(data_dir, "plan_annotated")
    tool("--annotate", plan_dir, "--annotate-points", "--annotate-all", "--annotate-min", "1",
         plan_file)
    never = never_hit(plan_dir)
    print(f"cover points: {plan_hit}/{plan_count} hit")
    for name in never:
        print(f"  never hit: {name}")
    if len(never) != plan_count - plan_hit:
        print(f"FAIL   coverage: {len(never)} cover points listed as never hit, "
              f"{plan_count - plan_hit} in the summary")
        status = 1
    if not plan_count:
        print("FAIL   no cover points in the data")

    # RESULT
    results = [("lines", line_count and line_total >= TARGET,
                f"{line_total:.1f} %, target {TARGET:.0f} %"),
               ("branches", branch_count and branch_total >= TARGET,
                f"{branch_total:.1f} %, target {TARGET:.0f} %"),
               ("cover points", plan_count and plan_hit == plan_count,
                f"{plan_hit} of {plan_count} hit"),
               ("exclusions", not stale, f"{len(stale)} match nothing")]
    passed = 0
    for name, good, text in results:
        print(f"{'PASS' if good else 'FAIL'}   coverage {name}, {text}")
        passed += 1 if good else 0
    failed = len(results) - passed + status
    print(f"{passed} passed, {failed} failed")

    # ANNOTATED SOURCES
    tool("--annotate", os.path.join(data_dir, "annotated"), "--annotate-min", "1", merged_file)
    return 1 if failed else 0


def never_hit(folder):
    """Names of the points that an annotation with --annotate-points marks as not covered."""
    names = {}
    point = re.compile(r"^-0+\s+point: type=(\w+) comment=(\S*) hier=(\S+)")
    for name in sorted(os.listdir(folder)):
        with open(os.path.join(folder, name), encoding="utf-8") as handle:
            for text in handle:
                match = point.match(text)
                if not match:
                    continue
                # A point is listed on every line that its statement spans.
                kind, comment, hier = match.groups()
                if kind == "covergroup":
                    names[(name, hier)] = hier.removeprefix("__vlAnonCG_")
                else:
                    names[(name, hier)] = os.path.splitext(name)[0] + "." + comment
    return sorted(names.values())


def ratio(hit, total):
    if not total:
        return "-"
    return f"{hit}/{total} {100.0 * hit / total:5.1f} %"


def compress(numbers):
    parts = []
    for number in numbers:
        if parts and parts[-1][1] == number - 1:
            parts[-1][1] = number
        else:
            parts.append([number, number])
    return ", ".join(f"{a}" if a == b else f"{a}-{b}" for a, b in parts)


if __name__ == "__main__":
    sys.exit(main())
