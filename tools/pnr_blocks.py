#!/usr/bin/env python3
# =============================================================================
# pnr_blocks.py : unit abstracts named as the top netlist's cells
# =============================================================================

# Synthesis names a black box by its module, or by module and a hash of its
# parameters where one module is used with several sets (note SV-071 of the
# log). Each unit's LEF and Liberty views are copied under the name that the
# top netlist gives its parameter set. Every unit must stand for exactly one
# cell of the netlist, and every parameter set of a box must get a unit.

import argparse
import re
import sys
from pathlib import Path

BOX_NOTE = re.compile(r"\[SV-071\].*?(\S+) stands for (\w+) #\((.*)\)\s*$")
PARAM = re.compile(r"\.(\w+)\(([^()]*)\)")
INSTANCE = re.compile(r"^\s*(\w+)\s+(\\\S+|\w+)\s*\(", re.M)


def value_of(text):
    text = text.strip()
    match = re.fullmatch(r"(?:\d+)?'[sS]?([hHdDbBoO])([0-9a-fA-F_xXzZ]+)", text)
    if match:
        base = {"h": 16, "d": 10, "b": 2, "o": 8}[match.group(1).lower()]
        return int(match.group(2).replace("_", ""), base)
    return int(text, 0)


def rename_lef(text, old, new):
    text = re.sub(rf"^MACRO {re.escape(old)}$", f"MACRO {new}", text, count=1, flags=re.M)
    text = re.sub(rf"^(\s*FOREIGN) {re.escape(old)}\b", rf"\1 {new}", text, count=1, flags=re.M)
    text = re.sub(rf"^END {re.escape(old)}$", f"END {new}", text, count=1, flags=re.M)
    return text


def rename_lib(text, old, new):
    text = re.sub(rf"^library \({re.escape(old)}\)", f"library ({new})", text, count=1, flags=re.M)
    text = re.sub(rf"^(\s*)cell \(\"?{re.escape(old)}\"?\)", rf'\1cell ("{new}")', text,
                  count=1, flags=re.M)
    return text


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--log", type=Path, required=True, help="synthesis log of the top")
    parser.add_argument("--netlist", type=Path, required=True)
    parser.add_argument("--out", type=Path, required=True)
    parser.add_argument("--corners", nargs="+", default=["WC", "BC"])
    parser.add_argument("units", nargs="+",
                        help="NAME:MODULE:RESULTS[:PARAM=VALUE,..] for each unit")
    args = parser.parse_args()

    boxes = {}
    for line in args.log.read_text().splitlines():
        match = BOX_NOTE.search(line)
        if match:
            cell, module, params = match.groups()
            settings = {name: value_of(value) for name, value in PARAM.findall(params)}
            boxes.setdefault(module, []).append((cell, settings))

    netlist = args.netlist.read_text()
    modules = set(re.findall(r"^module\s+(\w+)", netlist, re.M))
    used = {master for master, _ in INSTANCE.findall(netlist)
            if master not in modules and master not in {"module", "assign"}}

    args.out.mkdir(parents=True, exist_ok=True)
    placed = {}
    for unit in args.units:
        name, module, results, *rest = unit.split(":")
        settings = {}
        if rest and rest[0]:
            for setting in rest[0].split(","):
                key, value = setting.split("=")
                settings[key] = value_of(value)
        if module in boxes:
            cells = [cell for cell, given in boxes[module]
                     if all(given.get(key) == value for key, value in settings.items())
                     and set(given) <= set(settings)]
            if len(cells) != 1:
                print(f"unit {name}: {len(cells)} boxes of {module} match {settings or 'no parameters'}",
                      file=sys.stderr)
                return 1
            cell = cells[0]
        else:
            cell = module
        if cell not in used:
            print(f"unit {name}: the top netlist has no instance of {cell}", file=sys.stderr)
            return 1
        if cell in placed:
            print(f"units {placed[cell]} and {name} both stand for {cell}", file=sys.stderr)
            return 1
        placed[cell] = name

        results = Path(results)
        views = [(results / f"{module}.lef", args.out / f"{cell}.lef", rename_lef)]
        for corner in args.corners:
            views.append((results / f"{module}_{corner}.lib", args.out / f"{cell}_{corner}.lib",
                          rename_lib))
        for source, target, rename in views:
            if not source.is_file():
                print(f"unit {name}: no abstract view {source}", file=sys.stderr)
                return 1
            text = source.read_text()
            if cell != module:
                renamed = rename(text, module, cell)
                if renamed == text:
                    print(f"unit {name}: {source.name} does not name {module}", file=sys.stderr)
                    return 1
                text = renamed
            target.write_text(text)
        print(f"{name:16s} {cell}")

    missing = sorted(cell for cells in boxes.values() for cell, _ in cells if cell not in placed)
    if missing:
        print(f"boxes without a unit: {' '.join(missing)}", file=sys.stderr)
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
