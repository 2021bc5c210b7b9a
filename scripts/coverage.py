#!/usr/bin/env python3

import argparse
import collections
import os
import subprocess
import sys

TARGET = 90.0


def parse_key(key):
    fields = {}
    for item in key.split("\001")[1:]:
        name, _, value = item.partition("\002")
        fields[name] = value
    return fields


def read_data(path, merged):
    with open(path, encoding="utf-8") as handle:
        for line in handle:
            if not line.startswith("C '"):
                continue
            key, _, count = line[3:].rpartition("' ")
            merged[key] += int(count)


def line_span(fields):
    lines = set()
    for part in fields.get("S", fields.get("l", "")).split(","):
        if not part:
            continue
        first, _, last = part.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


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
                               "where": f"{path}:{number}", "lines": 0, "branches": 0})
    return exclusions


def excluded_lines(exclusions, sources):
    by_file = collections.defaultdict(set)
    for exclusion in exclusions:
        lines = sources.get(exclusion["file"], [])
        for number, text in enumerate(lines, 1):
            if exclusion["text"] in text:
                by_file[exclusion["file"]].add(number)
                exclusion.setdefault("at", []).append(number)
    return by_file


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
        print(f"FAIL   coverage: no {runs_file}, run the tests with COVERAGE=1 first")
        print("0 passed, 1 failed")
        return 1

    # MERGE
    merged = collections.Counter()
    missing = []
    runs = 0
    with open(runs_file, encoding="utf-8") as handle:
        for entry in handle:
            if not entry.strip():
                continue
            name, seed = entry.split()[:2]
            path = os.path.join(data_dir, f"{name}_{seed}.dat")
            if not os.path.isfile(path):
                missing.append(f"{name} seed {seed}")
                continue
            read_data(path, merged)
            runs += 1
    if missing:
        for run in missing:
            print(f"FAIL   coverage: no data from {run}")
        print("0 passed, 1 failed")
        return 1
    merged_file = os.path.join(data_dir, "merged.dat")
    with open(merged_file, "w", encoding="utf-8") as handle:
        handle.write("# SystemC::Coverage-3\n")
        for key in sorted(merged):
            handle.write(f"C '{key}' {merged[key]}\n")

    # POINTS BY FILE
    # Points of every instance and parameter set of a module merge by source position.
    files = collections.defaultdict(lambda: {"line": {}, "branch": collections.Counter()})
    plan = []
    for key, count in merged.items():
        fields = parse_key(key)
        path = fields.get("f", "")
        kind = fields.get("t")
        if kind == "covergroup" and path.startswith(args.plan):
            plan.append((fields["h"].removeprefix("__vlAnonCG_"), count))
        elif kind == "user" and path.startswith((args.plan, args.rtl)):
            plan.append((fields["page"].split("/")[-1].split("__")[0] + "." + fields["o"], count))
        elif path.startswith(args.rtl) and kind in ("line", "branch"):
            entry = files[path]
            for number in line_span(fields):
                entry["line"][number] = entry["line"].get(number, 0) + count
            if kind == "branch":
                entry["branch"][(int(fields["l"]), int(fields.get("n", 0)), fields.get("o", ""))] \
                    += count

    sources = {}
    for path in files:
        with open(path, encoding="utf-8") as handle:
            sources[path] = handle.read().splitlines()
    exclusions = read_exclusions(args.exclusions)
    excluded = excluded_lines(exclusions, sources)

    # LINES AND BRANCHES
    status = 0
    totals = [0, 0, 0, 0]
    holes = []
    print(f"{runs} runs merged into {merged_file}")
    print(f"{'file':28} {'lines':>15} {'branches':>15}")
    for path in sorted(files):
        skip = excluded.get(path, set())
        lines = {n: c for n, c in files[path]["line"].items() if n not in skip}
        branches = [(n, o, c) for (n, _, o), c in files[path]["branch"].items() if n not in skip]
        for exclusion in exclusions:
            if exclusion["file"] != path:
                continue
            at = set(exclusion.get("at", []))
            exclusion["lines"] += sum(1 for n in files[path]["line"] if n in at)
            exclusion["branches"] += sum(1 for b in files[path]["branch"] if b[0] in at)
        line_hit = sum(1 for c in lines.values() if c)
        branch_hit = sum(1 for b in branches if b[2])
        totals[0] += line_hit
        totals[1] += len(lines)
        totals[2] += branch_hit
        totals[3] += len(branches)
        line_text = ratio(line_hit, len(lines))
        branch_text = ratio(branch_hit, len(branches))
        print(f"{path[len(args.rtl):]:28} {line_text:>15} {branch_text:>15}")
        missed_lines = sorted(n for n, c in lines.items() if not c)
        missed_branches = sorted((n, o) for n, o, c in branches if not c)
        holes.append((len(missed_lines) + len(missed_branches), path, missed_lines,
                      missed_branches))
    line_total = 100.0 * totals[0] / max(totals[1], 1)
    branch_total = 100.0 * totals[2] / max(totals[3], 1)
    print(f"{'total':28} {ratio(totals[0], totals[1]):>15} {ratio(totals[2], totals[3]):>15}")

    # HOLES
    shown = holes if args.uncovered else sorted(holes, reverse=True)[:8]
    print("uncovered lines and branches" + ("" if args.uncovered else ", largest files"))
    for count, path, missed_lines, missed_branches in shown:
        if not count:
            continue
        ranges = compress(missed_lines)
        print(f"  {path}: lines {ranges or '-'}")
        if missed_branches:
            print("    branches " + ", ".join(f"{n} {o}" for n, o in missed_branches))

    # EXCLUSIONS
    stale = [e for e in exclusions if not e["lines"] and not e["branches"]]
    print(f"{len(exclusions)} exclusions, {sum(e['lines'] for e in exclusions)} lines and "
          f"{sum(e['branches'] for e in exclusions)} branches excluded")
    for exclusion in stale:
        print(f"FAIL   exclusion {exclusion['where']} matches no coverage point: "
              f"{exclusion['file']} | {exclusion['text']}")
        status = 1

    # COVER POINTS
    # The test plan's from dv/tb, and the RTL's own cover properties.
    plan.sort()
    plan_hit = sum(1 for _, c in plan if c)
    print(f"cover points: {plan_hit}/{len(plan)} hit")
    for name, count in plan:
        if not count:
            print(f"  never hit: {name}")
    if not plan:
        print("FAIL   no cover points in the data")
        status = 1

    # RESULT
    results = [("lines", line_total >= TARGET, f"{line_total:.1f} %, target {TARGET:.0f} %"),
               ("branches", branch_total >= TARGET, f"{branch_total:.1f} %, target {TARGET:.0f} %"),
               ("cover points", plan and plan_hit == len(plan), f"{plan_hit} of {len(plan)} hit"),
               ("exclusions", not stale, f"{len(stale)} match nothing")]
    passed = 0
    for name, good, text in results:
        print(f"{'PASS' if good else 'FAIL'}   coverage {name}, {text}")
        passed += 1 if good else 0
        status |= 0 if good else 1
    print(f"{passed} passed, {len(results) - passed} failed")

    # ANNOTATED SOURCES
    annotated = os.path.join(data_dir, "annotated")
    subprocess.run(["verilator_coverage", "--annotate", annotated, "--annotate-min", "1",
                    merged_file], stdout=subprocess.DEVNULL, stderr=subprocess.DEVNULL,
                   check=False)
    return status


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
