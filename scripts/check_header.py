#!/usr/bin/env python3
"""Check sw/tic_regs.h against the register map in rtl/tic_reg_pkg.sv."""

import argparse
import re
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent

# tic_pkg constants that software needs as well
CORE_NAMES = {
    "NUM_CHANNELS",
    "GAIN_W",
    "GAIN_FRAC",
    "OFFSET_W",
    "OFFSET_FRAC",
    "SKEW_W",
    "SKEW_FRAC",
    "GAIN_ONE",
    "DEPTH_LOG2_MIN",
    "DEPTH_LOG2_MAX",
}
CORE_ENUMS = {"mode_e", "stage_ctrl_e", "cal_state_e"}

SV_LITERAL = re.compile(r"(\d+)?'([sS]?)([bodhBODH])([0-9a-fA-F_xXzZ]+)")
SV_CAST = re.compile(r"\b\w+'\(")
C_NUMBER = re.compile(r"\b(0[xX][0-9a-fA-F]+|\d+)[uUlL]*\b")
C_CAST = re.compile(r"\((?:u?int(?:8|16|32|64)_t|unsigned|int)\)")


def strip_comments(text):
    text = re.sub(r"/\*.*?\*/", " ", text, flags=re.S)
    return re.sub(r"//[^\n]*", "", text)


def sv_value(expr, known):
    """Evaluate a constant SystemVerilog expression built from literals and known names."""
    base = {"b": 2, "o": 8, "d": 10, "h": 16}

    def literal(match):
        digits = match.group(4).replace("_", "")
        return str(int(digits, base[match.group(3).lower()]))

    expr = SV_LITERAL.sub(literal, expr)
    expr = SV_CAST.sub("(", expr)
    expr = expr.replace("/", "//")
    return eval(expr, {"__builtins__": {}}, dict(known))  # noqa: S307, constants only


def parse_package(path, known):
    """Return localparams and enum items of a package, in order, as name -> (value, kind)."""
    text = strip_comments(path.read_text())
    found = {}
    for match in re.finditer(
        r"typedef\s+enum\b[^{]*\{(?P<body>[^}]*)\}\s*(?P<name>\w+)\s*;"
        r"|localparam\s+(?:[\w:\[\]\-\s]+?\s)?(?P<param>\w+)\s*=\s*(?P<value>[^;]+);",
        text,
    ):
        if match.group("body") is not None:
            enum_name = match.group("name")
            for item in match.group("body").split(","):
                if "=" not in item:
                    continue
                name, value = (part.strip() for part in item.split("=", 1))
                known[name] = sv_value(value, known)
                found[name] = (known[name], enum_name)
        else:
            name = match.group("param")
            try:
                known[name] = sv_value(match.group("value"), known)
            except Exception:  # typedef-valued or otherwise not a plain number
                continue
            found[name] = (known[name], "param")
    return found


def parse_header(path):
    """Return the object-like macros of a C header as name -> value."""
    text = strip_comments(path.read_text())
    values = {}
    for match in re.finditer(r"^\s*#\s*define\s+(\w+)(\(?)[ \t]*([^\n]*)$", text, re.M):
        name, function_like, body = match.groups()
        if function_like or not body.strip():
            continue
        expr = C_CAST.sub("", body)
        expr = C_NUMBER.sub(lambda m: str(int(m.group(1), 0)), expr)
        try:
            values[name] = eval(expr, {"__builtins__": {}}, dict(values))  # noqa: S307
        except Exception:
            values[name] = None
    return values


def expected_macros(reg_items, core_items):
    """Map every RTL constant to the header macros that must carry it."""
    wanted = {}
    for name, (value, kind) in reg_items.items():
        if kind == "irq_bit_e" or re.match(r"(CTRL|COMMIT)_", name):
            wanted[f"TIC_{name}_SHIFT"] = (value, name)
            wanted[f"TIC_{name}_MASK"] = (1 << value, name)
        elif name.endswith("_DEFAULT"):
            wanted[f"TIC_{name[: -len('_DEFAULT')]}_RESET"] = (value, name)
        else:
            wanted[f"TIC_{name}"] = (value, name)
    for name, (value, kind) in core_items.items():
        if name in CORE_NAMES or kind in CORE_ENUMS:
            wanted[f"TIC_{name}"] = (value, name)
    return wanted


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--core-pkg", type=Path, default=ROOT / "rtl/tic_pkg.sv")
    parser.add_argument("--reg-pkg", type=Path, default=ROOT / "rtl/tic_reg_pkg.sv")
    parser.add_argument("--header", type=Path, default=ROOT / "sw/tic_regs.h")
    args = parser.parse_args()

    known = {}
    core_items = parse_package(args.core_pkg, known)
    reg_items = parse_package(args.reg_pkg, known)
    header = parse_header(args.header)
    wanted = expected_macros(reg_items, core_items)

    def show(name, value):
        return f"{value:#05x}" if "ADDR_" in name and value >= 0 else str(value)

    problems = []
    for macro, (value, source) in wanted.items():
        if macro not in header:
            problems.append(f"{macro}: missing, {source} = {show(source, value)}")
        elif header[macro] is None:
            problems.append(f"{macro}: cannot evaluate, {source} = {show(source, value)}")
        elif header[macro] != value:
            problems.append(f"{macro} = {show(source, header[macro])}, but {source} = "
                            f"{show(source, value)}")

    # addresses and counter indices in the header must come from the RTL map
    for macro in header:
        if re.match(r"TIC_(ADDR|CNT)_", macro) and macro not in wanted:
            problems.append(f"{macro}: not in {args.reg_pkg.name}")

    # the reset depth sits in the depth field
    depth = header.get("TIC_BATCH_RESET", 0) & header.get("TIC_BATCH_DEPTH_MASK", 0)
    if depth != known.get("DEPTH_LOG2_DEFAULT"):
        problems.append(f"TIC_BATCH_RESET depth {depth}, but DEPTH_LOG2_DEFAULT = "
                        f"{known.get('DEPTH_LOG2_DEFAULT')}")

    for line in problems:
        print(f"check_header: {line}", file=sys.stderr)
    if problems:
        return 1
    print(f"check_header: {len(wanted)} constants match")
    return 0


if __name__ == "__main__":
    sys.exit(main())
