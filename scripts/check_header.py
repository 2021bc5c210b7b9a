#!/usr/bin/env python3
"""Check sw/tic_regs.h against the register map in rtl/tic_reg_pkg.sv and rtl/tic_capture_pkg.sv."""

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

# capture geometry and register fields; packed structs give the field layout of a register
CAPTURE_NAMES = {"CAP_WORDS", "CAP_WORD_W", "CAP_SLICES", "HIST_RECORDS", "HIST_RECORD_WORDS",
                 "HIST_LANE_W"}
CAPTURE_ENUMS = {"cap_ram_e"}
CAPTURE_REGISTERS = {"cap_ctrl_t": "CAP_CTRL", "cap_status_t": "CAP_STATUS", "cap_sel_t": "CAP_ADDR"}
FLATTENED = {"trig"}  # struct members whose own fields are register fields
FIELD_NAMES = {"batch_abort": "ABORT"}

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
    expr = expr.replace("/", "//").replace("$clog2(", "clog2(")
    names = dict(known, clog2=lambda value: (value - 1).bit_length())
    return eval(expr, {"__builtins__": {}}, names)  # noqa: S307, constants only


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


def parse_types(path, known, widths):
    """Add the bit width of every typedef of a package to widths, and return its packed structs."""
    text = strip_comments(path.read_text())
    structs = {}
    for match in re.finditer(
        r"typedef\s+(?:logic|bit)(?:\s+signed)?\s*\[(?P<msb>[^:\]]+):(?P<lsb>[^\]]+)\]\s*(?P<name>\w+)\s*;"
        r"|typedef\s+enum\s+(?:logic|bit)\s*(?:\[(?P<emsb>[^:\]]+):(?P<elsb>[^\]]+)\])?[^}]*\}"
        r"\s*(?P<ename>\w+)\s*;"
        r"|typedef\s+struct\s+packed\s*\{(?P<body>[^}]*)\}\s*(?P<sname>\w+)\s*;",
        text,
    ):
        if match.group("name"):
            widths[match.group("name")] = (sv_value(match.group("msb"), known)
                                           - sv_value(match.group("lsb"), known) + 1)
        elif match.group("ename"):
            width = 1
            if match.group("emsb") is not None:
                width = (sv_value(match.group("emsb"), known)
                         - sv_value(match.group("elsb"), known) + 1)
            widths[match.group("ename")] = width
        else:
            members = []
            for line in match.group("body").split(";"):
                member = re.fullmatch(r"(\w+)(?:\s*\[([^:\]]+):([^\]]+)\])?\s+(\w+)",
                                      line.strip())
                if member is None:
                    continue
                kind, msb, lsb, name = member.groups()
                width = 1 if kind in ("logic", "bit") else widths.get(kind)
                if msb is not None:
                    width = sv_value(msb, known) - sv_value(lsb, known) + 1
                members.append((name, kind, width))
            if all(width is not None for _, _, width in members):
                structs[match.group("sname")] = members
                widths[match.group("sname")] = sum(width for _, _, width in members)
    return structs


def struct_fields(structs, name):
    """Return (field, lsb, width) of a packed struct, nested structs in FLATTENED opened."""
    fields = []
    lsb = 0
    for member, kind, width in reversed(structs[name]):
        if member in FLATTENED and kind in structs:
            fields += [(field, lsb + low, size) for field, low, size in struct_fields(structs, kind)]
        else:
            fields.append((member, lsb, width))
        lsb += width
    return fields


def capture_macros(capture_items, structs):
    """Map the capture geometry, buffer codes and register fields to their header macros."""
    wanted = {}
    for name, (value, kind) in capture_items.items():
        if name in CAPTURE_NAMES or kind in CAPTURE_ENUMS:
            wanted[f"TIC_{name}"] = (value, name)
    for struct, register in CAPTURE_REGISTERS.items():
        for field, lsb, width in struct_fields(structs, struct):
            label = FIELD_NAMES.get(field, field).upper()
            wanted[f"TIC_{register}_{label}_SHIFT"] = (lsb, f"{struct}.{field}")
            wanted[f"TIC_{register}_{label}_MASK"] = (((1 << width) - 1) << lsb, f"{struct}.{field}")
    for field, lsb, width in struct_fields(structs, "hist_lane_t"):
        wanted[f"TIC_HIST_LANE_{field.upper()}_SHIFT"] = (lsb, f"hist_lane_t.{field}")
        wanted[f"TIC_HIST_LANE_{field.upper()}_W"] = (width, f"hist_lane_t.{field}")
    return wanted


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
        if kind == "irq_bit_e" or re.match(r"(CTRL|COMMIT)_(?!RESET$)", name):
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
    parser.add_argument("--capture-pkg", type=Path, default=ROOT / "rtl/tic_capture_pkg.sv")
    parser.add_argument("--header", type=Path, default=ROOT / "sw/tic_regs.h")
    args = parser.parse_args()

    known = {}
    core_items = parse_package(args.core_pkg, known)
    reg_items = parse_package(args.reg_pkg, known)
    capture_items = parse_package(args.capture_pkg, known)
    widths = {}
    parse_types(args.core_pkg, known, widths)
    structs = parse_types(args.capture_pkg, known, widths)
    header = parse_header(args.header)
    wanted = expected_macros(reg_items, core_items)
    wanted.update(capture_macros(capture_items, structs))

    def show(name, value):
        return f"{value:#05x}" if ("ADDR_" in name or "MASK" in name) and value >= 0 else str(value)

    problems = []
    for macro, (value, source) in wanted.items():
        if macro not in header:
            problems.append(f"{macro}: missing, {source} = {show(source, value)}")
        elif header[macro] is None:
            problems.append(f"{macro}: cannot evaluate, {source} = {show(source, value)}")
        elif header[macro] != value:
            problems.append(f"{macro} = {show(source, header[macro])}, but {source} = "
                            f"{show(source, value)}")

    # addresses, counter indices and capture fields in the header must come from the RTL
    for macro in header:
        if re.match(r"TIC_(ADDR|CNT|CAP|HIST)_", macro) and macro not in wanted:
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
