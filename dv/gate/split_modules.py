#!/usr/bin/env python3
"""Writes every module of a netlist to a file of its own, for a hierarchical Verilator build.

Usage: split_modules.py <netlist> <folder> <top> [RTL module ...]

A module whose name before the '$' is given last is replaced by a wrapper around that RTL
module, and its netlist is left out.
"""
import pathlib
import re
import sys

HEADER = re.compile(r"^module\s+(\\\S+|\w+)\s*\(", re.MULTILINE)
ESCAPED = re.compile(r"\\(\S+)(?=\s)")
INSTANCE = re.compile(r"^\s+(\w+)\s+\S+\s*\($", re.MULTILINE)
PORT = re.compile(r"^\s*(input|output)\s+(\[[^\]]+\]\s+)?(\w+);", re.MULTILINE)


def plain_name(name):
    return re.sub(r"\W", "_", name.lstrip("\\"))


def wrapper(name, rtl, body):
    """A module with the ports of the netlist module around its RTL"""
    ports = PORT.findall(body)
    if not ports:
        sys.exit(f"split_modules: no ports in {name}")
    lines = [f"module {name} ({', '.join(port for _, _, port in ports)});"]
    lines += [f"  {direction} {width}{port};" for direction, width, port in ports]
    connections = ",\n".join(f"      .{port}({port})" for _, _, port in ports)
    lines += [f"  {rtl} u_rtl (\n{connections}\n  );", "endmodule"]
    return "\n".join(lines)


def main():
    netlist, folder, top = sys.argv[1], pathlib.Path(sys.argv[2]), sys.argv[3]
    rtl_modules = set(sys.argv[4:])
    text = pathlib.Path(netlist).read_text()
    starts = [match.start() for match in HEADER.finditer(text)]
    if not starts:
        sys.exit(f"split_modules: no module in {netlist}")

    # Escaped module names (tic_qual$tic_top.u_qual) become plain identifiers, because Verilator
    # finds a module in a library folder by its file name.
    names = {match.group(1).lstrip("\\"): plain_name(match.group(1))
             for match in HEADER.finditer(text)}
    if len(set(names.values())) != len(names):
        sys.exit("split_modules: two modules map to the same plain name")
    if top not in names.values():
        sys.exit(f"split_modules: no module {top} in {netlist}")

    def rename(match):
        return names.get(match.group(1), match.group(0))

    # MODULES
    bodies = {}
    children = {}
    for index, start in enumerate(starts):
        end = text.index("endmodule", start) + len("endmodule")
        if index + 1 < len(starts) and end > starts[index + 1]:
            sys.exit(f"split_modules: unterminated module at offset {start}")
        original = HEADER.match(text, start).group(1).lstrip("\\")
        name = names[original]
        base = original.split("$")[0]
        if base in rtl_modules:
            bodies[name] = wrapper(name, base, text[start:end])
            children[name] = set()
            rtl_modules.discard(base)
            continue
        bodies[name] = ESCAPED.sub(rename, text[start:end])
        children[name] = {child for child in INSTANCE.findall(bodies[name]) if child in bodies
                          or child in names.values()}
    if rtl_modules:
        sys.exit(f"split_modules: no module {' '.join(sorted(rtl_modules))} in {netlist}")

    # Only the modules under the top are written, because a netlist left out for its RTL must
    # not be built.
    used = set()
    front = [top]
    while front:
        name = front.pop()
        if name not in used:
            used.add(name)
            front.extend(children[name])

    # A file that keeps its text keeps its time, so that a rerun rebuilds only what changed.
    folder.mkdir(parents=True, exist_ok=True)
    for old in folder.glob("*.v"):
        if old.stem not in used:
            old.unlink()
    for name in used:
        path = folder / f"{name}.v"
        if not path.exists() or path.read_text() != bodies[name] + "\n":
            path.write_text(bodies[name] + "\n")

    # Every module is built on its own and once, however often it is placed, children before
    # parents. A line of order.txt holds a module and its children.
    order = []

    def visit(name):
        if name not in order:
            for child in sorted(children[name]):
                visit(child)
            order.append(name)

    visit(top)
    lines = [" ".join([name] + sorted(children[name])) for name in order]
    (folder / "order.txt").write_text("\n".join(lines) + "\n")
    print(f"split_modules: {len(starts)} modules, {len(used)} under {top}")


if __name__ == "__main__":
    main()
