#!/usr/bin/env python3
"""Draw one-line RTL mutants into the table, or run the table's mutants against their unit tests."""
import argparse
import concurrent.futures
import os
import re
import shutil
import signal
import subprocess
import sys
import threading
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
WORK = ROOT / "build" / "mutants"
MAX_WAIVED = 2
COLUMNS = ["id", "unit", "class", "file", "line", "old", "new", "test", "waiver"]

# unit: (control files, datapath files, test), longest build and runs first. A unit with no
# testbench of its own names a top-level test of dv/run_tests.sh, and all top-level rows share
# one build.
TOP_TESTS = "dv/run_tests.sh"
UNITS = {
    "top": (["rtl/tic_top.sv"], [], f"{TOP_TESTS} cal_commit"),
    "core_cfg": (["rtl/tic_core_cfg.sv"], [], f"{TOP_TESTS} apb_reset_batch"),
    "batch_align": (["rtl/tic_batch_align.sv"], [], f"{TOP_TESTS} cal_valid_drop"),
    "qual": (["rtl/tic_qual.sv", "rtl/tic_qual_flags.sv", "rtl/tic_qual_reject.sv"],
             ["rtl/tic_qual_power.sv", "rtl/tic_qual_spread.sv"], "dv/unit/qual/run.sh"),
    "coef": (["rtl/tic_coef.sv"], ["rtl/tic_coef_builder.sv"], "dv/unit/coef/run.sh"),
    "skew_est": (["rtl/tic_skew_est_seq.sv"], ["rtl/tic_skew_est.sv"], "dv/unit/skew_est/run.sh"),
    "skewcorr": ([], ["rtl/tic_skewcorr.sv", "rtl/tic_skew_filter.sv", "rtl/tic_skew_stage.sv",
                      "rtl/tic_skew_tree.sv", "rtl/tic_skew_window.sv", "rtl/tic_skew_line.sv"],
                 "dv/unit/skewcorr/run.sh"),
    "regs": (["rtl/tic_reg_file.sv", "rtl/tic_core_ctrl.sv"], [], "dv/unit/regs/run.sh"),
    "capture": (["rtl/tic_capture.sv"], [], "dv/unit/capture/run.sh"),
    "lms": (["rtl/tic_lms.sv"], ["rtl/tic_lms_step.sv"], "dv/unit/lms/run.sh"),
    "ingest": ([], ["rtl/tic_ingest.sv", "rtl/lib/tic_sync2.sv"], "dv/unit/ingest/run.sh"),
    "framer": (["rtl/tic_framer.sv"], [], "dv/unit/ingest/run.sh"),
    "gain_est": (["rtl/tic_batch_window.sv"], ["rtl/tic_gain_est.sv"], "dv/unit/gain_est/run.sh"),
    "off_est": ([], ["rtl/tic_off_est.sv", "rtl/tic_lane_fold.sv"], "dv/unit/off_est/run.sh"),
    "div": ([], ["rtl/tic_div.sv"], "dv/unit/div/run.sh"),
    "gocorr": ([], ["rtl/tic_gocorr.sv"], "dv/unit/gocorr/run.sh"),
    "lib": (["rtl/lib/tic_rst_sync.sv", "rtl/lib/tic_clock_gate.sv"], ["rtl/lib/tic_ram_sp.sv"],
            "dv/unit/lib/run.sh"),
}

# Fixed operator list, old text and its replacement.
OPERATORS = [
    ("==", "!="),
    ("!=", "=="),
    ("&&", "||"),
    ("||", "&&"),
    (" + ", " - "),
    (" - ", " + "),
    (" & ", " | "),
    (" | ", " & "),
    (">>>", ">>"),
    (" < ", " <= "),
    (" > ", " >= "),
    (" >= ", " > "),
    ("1'b1", "1'b0"),
    ("1'b0", "1'b1"),
    ("'0", "'1"),
    ("!", ""),
    ("~", ""),
]

SKIP = re.compile(r"^\s*(//|`|import|localparam|parameter|typedef|input|output|module|endmodule|"
                  r"package|endpackage|function|endfunction|assert|cover|initial|\$)")


def code_part(line):
    return line.split("//", 1)[0]


def applicable(line):
    code = code_part(line)
    found = []
    for old, new in OPERATORS:
        if old == "!" and re.search(r"!(?!=)", code):
            found.append((old, new))
        elif old == "~" and "~" in code:
            found.append((old, new))
        elif old not in ("!", "~") and old in code:
            found.append((old, new))
    return found


def mutate(line, old, new):
    code = code_part(line)
    rest = line[len(code):]
    if old == "!":
        return re.sub(r"!(?!=)", "", code, count=1) + rest
    return code.replace(old, new, 1) + rest


def candidates(files):
    """Lines of design logic, leaving out assertions and simulation-only blocks."""
    rows = []
    for name in files:
        depth = 0  # open parentheses of an assertion macro
        hidden = 0  # nesting of `ifndef SYNTHESIS
        for number, text in enumerate((ROOT / name).read_text().splitlines(), start=1):
            code = code_part(text)
            if re.match(r"\s*`ifndef\s+SYNTHESIS", code):
                hidden += 1
            elif hidden and re.match(r"\s*`if", code):
                hidden += 1
            elif hidden and re.match(r"\s*`endif", code):
                hidden -= 1
                continue
            if "`TIC_" in code or depth:
                depth += code.count("(") - code.count(")")
                depth = max(depth, 0)
                continue
            if hidden or SKIP.match(text) or not text.strip():
                continue
            if applicable(text):
                rows.append(f"{name}:{number}")
    return rows


def shuf(items, count, seed):
    source = WORK / f"random-{seed}"
    source.parent.mkdir(parents=True, exist_ok=True)
    source.write_bytes((f"{seed}" * 4096).encode())
    result = subprocess.run(["shuf", "-n", str(count), f"--random-source={source}"],
                            input="\n".join(items), capture_output=True, text=True, check=True)
    return [line for line in result.stdout.split("\n") if line]


def read_table():
    rows = []
    if TABLE.exists():
        for text in TABLE.read_text().splitlines():
            if text.startswith("#") or not text.strip():
                continue
            fields = text.split("\t")
            if fields[0] == "id":
                continue
            rows.append(dict(zip(COLUMNS, fields + [""] * (len(COLUMNS) - len(fields)))))
    return rows


def write_table(rows):
    TABLE.parent.mkdir(parents=True, exist_ok=True)
    lines = ["# Deliberate test bugs. Each row is applied to a copy of the RTL, never to the product,",
             "# and run against the named test. Rows are only added, except one that does not build",
             "# or whose line is gone. A survivor's last column names its equivalence proof",
             "# (eqy FILE: reason, or sby FILE: reason), which every run repeats, or waives it",
             "# (waived: reason), at most two rows.",
             "\t".join(COLUMNS)]
    lines += ["\t".join(row.get(column, "") for column in COLUMNS) for row in rows]
    TABLE.write_text("\n".join(lines) + "\n")


def draw(args):
    rows = read_table()
    taken = {(row["file"], row["line"]) for row in rows}
    next_id = max((int(row["id"]) for row in rows), default=0) + 1
    known = {name for unit in args.units for name in UNITS[unit][0] + UNITS[unit][1]}
    for name in args.files:
        if name not in known:
            sys.exit(f"{name} is not a file of the units asked for")
    for kind, index in (("control", 0), ("datapath", 1)):
        pool = []
        owner = {}
        for unit in args.units:
            files = [name for name in UNITS[unit][index] if not args.files or name in args.files]
            for place in candidates(files):
                if tuple(place.split(":")) not in taken:
                    pool.append(place)
                    owner[place] = unit
        for place in shuf(pool, args.count, f"{args.seed}{kind}"):
            name, number = place.split(":")
            text = (ROOT / name).read_text().splitlines()[int(number) - 1]
            choices = [f"{old}\u2192{new}" for old, new in applicable(text)]
            pick = shuf(choices, 1, f"{args.seed}{place}")[0] if len(choices) > 1 else choices[0]
            old, new = pick.split("\u2192")
            rows.append({"id": str(next_id), "unit": owner[place], "class": kind, "file": name,
                         "line": number, "old": text.strip(), "new": mutate(text, old, new).strip(),
                         "test": UNITS[owner[place]][2], "waiver": ""})
            next_id += 1
    write_table(rows)
    print(f"{len(rows)} rows in {TABLE.relative_to(ROOT)}")


def locate(lines, row):
    hint = int(row["line"]) - 1
    matches = [index for index, text in enumerate(lines) if text.strip() == row["old"]]
    if not matches:
        return None
    return min(matches, key=lambda index: abs(index - hint))


def make_copy(name):
    copy = WORK / name
    if copy.exists():
        shutil.rmtree(copy)
    for part in ("rtl", "dv", "scripts", "syn"):
        shutil.copytree(ROOT / part, copy / part, ignore=shutil.ignore_patterns("mutants"))
    return copy


def child_env(**values):
    env = dict(os.environ)
    env["JOBS"] = "1"
    env["COVERAGE"] = "0"
    env.update(values)
    return env


def script_of(test):
    """The script that builds and runs a test: a unit's run.sh, or dv/run_tests.sh followed by
    the name of a top-level test."""
    return test.split()[0]


def top_names(rows):
    return " ".join(sorted({row["test"].split()[1] for row in rows}))


def test_env(rows, **values):
    if script_of(rows[0]["test"]) == TOP_TESTS:
        values["ONLY"] = top_names(rows)
    return child_env(**values)


# A failed top-level run is a kill unless it only ran out of time, or nothing was built.
TOP_FAILED = re.compile(r"^FAIL\s+\S+\s+seed\s+\d+\s+\d+ s\s+(.*)$", re.M)
TOP_TIME_OUT = ("wall-clock timeout", "CPU time limit")


def top_outcome(status, text):
    if status is None:
        return "survived (wall-clock time-out)"
    if "build failed" in text:
        return "no build"
    if status == 0:
        return "survived"
    reasons = TOP_FAILED.findall(text)
    if not reasons:
        return "no verdict"
    if all(reason.startswith(TOP_TIME_OUT) for reason in reasons):
        return "survived (time-out)"
    return "killed"


def run_one(row, timeout, jobs=1):
    copy = make_copy(f"m{row['id']}")
    target = copy / row["file"]
    lines = target.read_text().splitlines()
    index = locate(lines, row)
    if index is None:
        return row, "gone"
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"]
    target.write_text("\n".join(lines) + "\n")
    if script_of(row["test"]) == TOP_TESTS:
        env = test_env([row], JOBS=str(jobs))
        status, text = watched(["bash", str(copy / TOP_TESTS)], copy, env, timeout)
        outcome = top_outcome(status, text)
        (copy / "build").mkdir(exist_ok=True)
        (copy / "build" / "mutant.log").write_text(text)
        if outcome == "killed":
            shutil.rmtree(copy, ignore_errors=True)
        return row, outcome
    try:
        # A lint step fails on warnings that the build accepts, so only build and run.
        result = subprocess.run(["bash", str(copy / row["test"])], cwd=copy, capture_output=True,
                                text=True, timeout=timeout,
                                env=child_env(UNIT_STEPS="build run"))
    except subprocess.TimeoutExpired:
        return row, "survived (wall-clock time-out)"
    if result.returncode == 0:
        return row, "survived"
    binaries = [path for path in (copy / "build").rglob("tb_*")
                if path.is_file() and os.access(path, os.X_OK)] if (copy / "build").exists() else []
    if not binaries:
        return row, "no build"
    shutil.rmtree(copy, ignore_errors=True)
    return row, "killed"


# SHARED BUILDS
# The mutants of one unit script, or all top-level rows, are built into one copy of the RTL,
# each mutated line switched at run time by +tic_mutant=N, so the copy is built once and run
# once per mutant. With no mutant selected the copy must pass the tests of its rows. A row
# whose line cannot be switched in place, a copy that does not build, and an unexpected
# survivor are all run again on a copy of their own.
SELECTOR = """
// Mutant switch of the shared mutant build, 0 for none.
package tic_mutant_pkg;
  function automatic int unsigned pick();
    int unsigned value;
    if (!$value$plusargs("tic_mutant=%d", value)) value = 0;
    return value;
  endfunction
  int unsigned active = pick();
endpackage
"""
SELECTOR_FILE = "rtl/tic_pkg.sv"
DECLARATION = re.compile(r"^(assign|logic|bit|int|integer|longint|shortint|byte|reg|wire|var|"
                         r"automatic|static|const|genvar|localparam|parameter|typedef)\b|"
                         r"^[A-Za-z_][\w:]*(\s*\[[^\]]*\])*\s+[A-Za-z_]\w*\s*(=|;|\[)|"
                         r"^\w+\s*:(?!:)")


def split_comment(text):
    code = code_part(text)
    return code.rstrip(), text[len(code):]


def parenthesized(text, start):
    """Index just past the parenthesis that closes the one at start, or None."""
    depth = 0
    for index in range(start, len(text)):
        depth += {"(": 1, ")": -1}.get(text[index], 0)
        if depth == 0:
            return index + 1
    return None


def split_top(text, mark):
    parts, depth, begin = [], 0, 0
    for index, char in enumerate(text):
        depth += {"(": 1, ")": -1, "[": 1, "]": -1, "{": 1, "}": -1}.get(char, 0)
        if char == mark and depth == 0:
            parts.append(text[begin:index])
            begin = index + 1
    return parts + [text[begin:]]


def switched(old, new, select):
    """One line that behaves as new when select holds and as old otherwise, or None."""
    old, comment = split_comment(old)
    new, _ = split_comment(new)
    pattern = re.compile(r"assign\s+(.+?)\s=\s(.+);$")
    old_assign, new_assign = pattern.match(old), pattern.match(new)
    if old_assign and new_assign:
        if old_assign.group(1) != new_assign.group(1):
            return None
        return (f"assign {old_assign.group(1)} = ({select}) ? ({new_assign.group(2)}) : "
                f"({old_assign.group(2)});{comment}")
    header = re.compile(r"((?:end\s+)?(?:else\s+)?)(if|for)\s*\(")
    old_header, new_header = header.match(old), header.match(new)
    if old_header and new_header and old_header.group(0) == new_header.group(0):
        old_end = parenthesized(old, old_header.end() - 1)
        new_end = parenthesized(new, new_header.end() - 1)
        # A named block may be a generate block, whose condition must be constant.
        if old_end and new_end and old[old_end:] == new[new_end:] and \
                re.match(r"\s*begin\b", old[old_end:]) and \
                not re.match(r"\s*begin\s*:", old[old_end:]):
            old_inner = old[old_header.end():old_end - 1]
            new_inner = new[new_header.end():new_end - 1]
            if old_header.group(2) == "if":
                inner = f"({select}) ? ({new_inner}) : ({old_inner})"
            else:
                # A generate loop needs constant bounds.
                old_parts, new_parts = split_top(old_inner, ";"), split_top(new_inner, ";")
                if len(old_parts) != 3 or len(new_parts) != 3 or old_parts[2] != new_parts[2] or \
                        old_parts[0].split()[0] == "genvar":
                    return None
                init, test = old_parts[0], old_parts[1].strip()
                if old_parts[0] != new_parts[0]:
                    start = re.compile(r"(.*?\w+\s*=)(.*)$")
                    old_start, new_start = start.match(old_parts[0]), start.match(new_parts[0])
                    if not old_start or not new_start or old_start.group(1) != new_start.group(1):
                        return None
                    init = f"{old_start.group(1)} ({select}) ? ({new_start.group(2).strip()}) : " \
                           f"({old_start.group(2).strip()})"
                if old_parts[1] != new_parts[1]:
                    test = f"({select}) ? ({new_parts[1].strip()}) : ({old_parts[1].strip()})"
                inner = f"{init}; {test};{old_parts[2]}"
            return f"{old_header.group(0)}{inner}){old[old_end:]}{comment}"
    port = re.compile(r"(\.\w+\s*)\((.+)\)(,?)$")
    old_port, new_port = port.match(old), port.match(new)
    if old_port and new_port:
        if old_port.group(1) != new_port.group(1) or old_port.group(3) != new_port.group(3):
            return None
        return (f"{old_port.group(1)}(({select}) ? ({new_port.group(2)}) : "
                f"({old_port.group(2)})){old_port.group(3)}{comment}")
    # A line that starts with a parenthesis ends a statement begun on an earlier line.
    if old.endswith(";") and new.endswith(";") and re.match(r"[A-Za-z_]", old) and \
            not DECLARATION.match(old) and not DECLARATION.match(new) and \
            not re.search(r"\bbegin\b", old):
        return f"if ({select}) begin {new} end else begin {old} end{comment}"
    return None


def closes(text):
    """True for a line after which a new statement starts."""
    code = code_part(text).strip()
    return not code or code.startswith("`") or re.search(r"(;|\bbegin|\bend|\bendcase|\belse)$",
                                                          code) is not None


def statement(lines, index, reach=8):
    """First and last index of a statement of several lines that holds lines[index], or None."""
    first = index
    while first > 0 and not closes(lines[first - 1]) and index - first < reach:
        first -= 1
    last = index
    while not re.search(r"(;|\bbegin)$", code_part(lines[last]).rstrip()) and \
            last - index < reach and last + 1 < len(lines):
        last += 1
    if first == last or (first > 0 and not closes(lines[first - 1])) or \
            not re.search(r"(;|\bbegin)$", code_part(lines[last]).rstrip()) or \
            any(re.search(r"\bbegin\b", code_part(text)) for text in lines[first:last]):
        return None
    return first, last


def joined(lines):
    return " ".join(code_part(text).strip() for text in lines)


def shared_copy(script, rows):
    """Writes the switched copy for one script and returns the rows it holds and those left
    over. A line that cannot be switched alone is switched with the rest of its statement."""
    copy = make_copy("shared-top" if script == TOP_TESTS else f"shared-{Path(script).parent.name}")
    held, left = [], []
    changed = {}
    for row in rows:
        target = copy / row["file"]
        lines = changed.get(row["file"]) or target.read_text().splitlines()
        index = locate(lines, row)
        select = f"tic_mutant_pkg::active == {row['id']}"
        line = switched(row["old"], row["new"], select) if index is not None else None
        span = statement(lines, index) if index is not None and line is None else None
        if span:
            first, last = span
            mutated = lines[first:last + 1]
            mutated[index - first] = row["new"]
            line = switched(joined(lines[first:last + 1]), joined(mutated), select)
            index = first
        if line is None:
            left.append(row)
            continue
        indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
        lines[index] = indent + line
        if span:
            lines[first + 1:last + 1] = [""] * (last - first)
        changed[row["file"]] = lines
        held.append(row)
    for name, lines in changed.items():
        (copy / name).write_text("\n".join(lines) + "\n")
    selector = copy / SELECTOR_FILE
    selector.write_text(selector.read_text() + SELECTOR)
    return copy, held, left


# A line that every unit testbench prints only for a failed check. A mutant run is stopped at
# the first one, because the rest of the run cannot turn it into a pass. The testbenches keep
# counting after a failure and print their verdict only at the end.
FAILED_CHECK = re.compile(r"^(ERROR|FAIL|first failing update|%Error|%Fatal)")


def watched(command, cwd, env, timeout, stop=None):
    """Runs command and returns its status and output. The status is None after a time-out,
    and "stopped" when a line matched stop and the run was ended there."""
    process = subprocess.Popen(command, cwd=cwd, env=env, stdout=subprocess.PIPE,
                               stderr=subprocess.STDOUT, text=True, errors="replace",
                               start_new_session=True)
    ended = threading.Event()

    def end():
        ended.set()
        try:
            os.killpg(process.pid, signal.SIGKILL)
        except ProcessLookupError:
            pass

    timer = threading.Timer(timeout, end)
    timer.start()
    lines = []
    stopped = False
    for line in process.stdout:
        lines.append(line)
        if stop and stop.match(line):
            stopped = True
            end()
            break
    process.stdout.close()
    process.wait()
    timer.cancel()
    if stopped:
        return "stopped", "".join(lines)
    if ended.is_set():
        return None, "".join(lines)
    return process.returncode, "".join(lines)


def shared_step(copy, rows, timeout, steps, tag="", mutant=0, jobs=1):
    """One step of a shared copy for the tests of rows. Returns the status and output, the
    status None after a time-out."""
    script = script_of(rows[0]["test"])
    if script == TOP_TESTS:
        # One top-level build runs on all cores of the pool, because it is the longest step.
        env = test_env(rows, TEST_STEPS=steps, TEST_TAG=tag, TEST_PLUSARGS=f"+tic_mutant={mutant}")
        if steps == "build":
            env["JOBS"] = str(jobs)
        stop = None
    else:
        env = child_env(UNIT_STEPS=steps, UNIT_TAG=tag, UNIT_PLUSARGS=f"+tic_mutant={mutant}")
        stop = FAILED_CHECK if mutant else None
    status, text = watched(["bash", str(copy / script)], copy, env, timeout, stop)
    (copy / "build").mkdir(exist_ok=True)
    (copy / "build" / f"{steps}{'-' + tag if tag else ''}.log").write_text(text)
    return (1 if status == "stopped" else status), text


def prepare_group(script, rows, timeout, jobs):
    """Builds one shared copy and runs it with no mutant; returns the copy, held and left rows."""
    copy, held, left = shared_copy(script, rows)
    if not held:
        return copy, [], left
    if shared_step(copy, held, timeout, "build", jobs=jobs)[0] != 0 or \
            shared_step(copy, held, timeout, "run", "base", 0)[0] != 0:
        print(f"{script}: the shared copy does not build or fails with no mutant, "
              f"log in {copy.relative_to(ROOT)}/build")
        return copy, [], rows
    return copy, held, left


def run_shared(copy, row, timeout):
    status, text = shared_step(copy, [row], timeout, "run", f"m{row['id']}", int(row["id"]))
    if script_of(row["test"]) == TOP_TESTS:
        return row, top_outcome(status, text)
    if status is None:
        return row, "survived (wall-clock time-out)"
    return row, "survived" if status == 0 else "killed"


def mutant_copy(row):
    """Leaves the row's own mutated copy for its equivalence proof."""
    copy = make_copy(f"m{row['id']}")
    target = copy / row["file"]
    lines = target.read_text().splitlines()
    index = locate(lines, row)
    if index is None:
        return False
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"]
    target.write_text("\n".join(lines) + "\n")
    return True


# An eqy proof fits a fault that is washed out within a few clocks of any state. A fault in a
# reset value needs a proof that starts both copies from one state and resets them at any
# clock, as the SymbiYosys miters do, because the eqy partitions of tic_core_ctrl pass a reset
# value mutant that its unit test kills (row 62).
PROOFS = ("eqy ", "sby ")


def prove(row, jobs, timeout):
    """Runs the row's equivalence proof against its own mutated copy. Returns "passed",
    "failed" or "timed out"; only a proof that ends with status 0 within timeout passes."""
    if not mutant_copy(row):
        return "failed"
    tool, script = row["waiver"].split(":", 1)[0].split()
    folder = str(WORK / f"{tool}-{row['id']}")
    command = ["eqy", "-f", "-j", str(jobs), "-d", folder, script] if tool == "eqy" else \
        ["sby", "-f", "-d", folder, script]
    status = watched(command, ROOT, None, timeout)[0]
    if status is None:
        return "timed out"
    return "passed" if status == 0 else "failed"


def outcomes(rows, args):
    """Outcome of every row, from the shared builds where they apply, and the result of the
    equivalence proof of every survivor that names one. Every step goes to one pool as soon as
    it can start, so that the runs of a unit whose copy is built do not wait for the builds of
    the others, and a proof starts as soon as its row has survived. Units are built in the order
    of UNITS, longest first."""
    results = {}
    proved = {}
    order = list(UNITS)
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        pending = set()

        def start(kind, function, *values):
            future = pool.submit(function, *values)
            future.kind = kind
            pending.add(future)

        if args.separate:
            for row in rows:
                start("separate", run_one, row, args.timeout, args.jobs)
        else:
            groups = {}
            for row in sorted(rows, key=lambda row: order.index(row["unit"])):
                groups.setdefault(script_of(row["test"]), []).append(row)
            for script, group in groups.items():
                start("prepared", lambda *values: (values[0], *prepare_group(*values)), script,
                      group, args.timeout, args.jobs)
        while pending:
            done, pending = concurrent.futures.wait(
                pending, return_when=concurrent.futures.FIRST_COMPLETED)
            for future in done:
                if future.kind == "prepared":
                    test, copy, held, left = future.result()
                    if left:
                        print(f"{test}: {len(left)} rows run on copies of their own")
                    for row in held:
                        start("shared", run_shared, copy, row, args.timeout)
                    for row in left:
                        start("separate", run_one, row, args.timeout, args.jobs)
                    continue
                if future.kind == "proof":
                    row, result = future.result()
                    proved[row["id"]] = result
                    continue
                row, outcome = future.result()
                expected = row["waiver"].startswith(PROOFS + ("waived:",))
                if future.kind == "shared" and outcome.startswith("survived") and not expected:
                    start("separate", run_one, row, args.timeout, args.jobs)
                    continue
                results[row["id"]] = outcome
                if outcome.startswith("survived") and row["waiver"].startswith(PROOFS):
                    start("proof", lambda row: (row, prove(row, args.jobs, args.timeout)), row)
    return results, proved


def run(args):
    rows = [row for row in read_table()
            if row["unit"] in args.units and (not args.rows or row["id"] in args.rows)]
    if not rows:
        print("no mutant rows for the units asked for")
        return 1
    waived_rows = [row for row in read_table() if row["waiver"].startswith("waived:")]
    failed = 0
    passed = 0
    if len(waived_rows) > MAX_WAIVED:
        print(f"FAIL more than {MAX_WAIVED} waived rows in the table")
        failed += 1
    results, proved = outcomes(rows, args)
    for row in rows:
        outcome = results[row["id"]]
        note = ""
        good = outcome == "killed"
        if row["id"] in proved:
            good = proved[row["id"]] == "passed"
            note = " (equivalent, proof passed)" if good else \
                f" (equivalence proof {proved[row['id']]})"
        elif outcome.startswith("survived") and row["waiver"].startswith("waived:"):
            good = True
            note = f" ({row['waiver']})"
        passed += good
        failed += not good
        print(f"{'PASS' if good else 'FAIL'} mutant {row['id']} {row['unit']} "
              f"{row['file']}:{row['line']} {outcome}{note}")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    draw_parser = sub.add_parser("draw")
    draw_parser.add_argument("--count", type=int, default=15, help="rows per class")
    draw_parser.add_argument("--seed", default="1")
    draw_parser.add_argument("--files", nargs="+", default=[],
                             help="draw only from these files of the units")
    draw_parser.add_argument("units", nargs="+", choices=sorted(UNITS))
    run_parser = sub.add_parser("run")
    run_parser.add_argument("--jobs", type=int,
                            default=int(os.environ.get("JOBS") or len(os.sched_getaffinity(0))))
    # A time-out fails the row, so the limit is set for a loaded machine with two cores, on which
    # a separate copy of tic_qual takes about 25 minutes to build. An equivalence proof is a step.
    run_parser.add_argument("--timeout", type=int, default=3600, help="wall-clock seconds per step")
    run_parser.add_argument("--separate", action="store_true",
                            help="build every mutant on a copy of its own")
    run_parser.add_argument("--rows", nargs="+", default=[], help="run only these row ids")
    run_parser.add_argument("units", nargs="+", choices=sorted(UNITS))
    args = parser.parse_args()
    return draw(args) if args.command == "draw" else run(args)


if __name__ == "__main__":
    sys.exit(main())
