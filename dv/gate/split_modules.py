#!/usr/bin/env python3
"""Writes every module of a netlist to a file of its own, for a hierarchical Verilator build.

Usage: split_modules.py <netlist> <folder> <top>
"""
import pathlib
import re
import sys

HEADER = re.compile(r"^module\s+(\\\S+|\w+)\s*\(", re.MULTILINE)
ESCAPED = re.compile(r"\\(\S+)(?=\s)")


def plain_name(name):
    return re.sub(r"\W", "_", name.lstrip("\\"))


def main():
    netlist, folder, top = sys.argv[1], pathlib.Path(sys.argv[2]), sys.argv[3]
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

    folder.mkdir(parents=True, exist_ok=True)
    for old in folder.glob("*.v"):
        old.unlink()
    blocks = []
    for index, start in enumerate(starts):
        end = text.index("endmodule", start) + len("endmodule")
        if index + 1 < len(starts) and end > starts[index + 1]:
            sys.exit(f"split_modules: unterminated module at offset {start}")
        body = ESCAPED.sub(rename, text[start:end])
        name = plain_name(HEADER.match(text, start).group(1))
        (folder / f"{name}.v").write_text(body + "\n")
        if name != top:
            blocks.append(name)

    # Every module but the top is built on its own and once, however often it is placed.
    lines = ["`verilator_config"] + [f'hier_block -module "{name}"' for name in sorted(blocks)]
    (folder / "hier_blocks.vlt").write_text("\n".join(lines) + "\n")
    print(f"split_modules: {len(starts)} modules, {len(blocks)} built on their own")


if __name__ == "__main__":
    main()
