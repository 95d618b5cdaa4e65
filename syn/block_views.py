#!/usr/bin/env python3
"""Gives every unit instance of the top its abstract views.

Usage: block_views.py BOXES OUT_DIR MODULE=RESULTS_DIR...

Synthesis names each unit instance of the top by its parameters, such as
akm_input_module__<hash>, and BOXES lists those names. Only index 0 of each
unit is laid out, so each name gets a copy of that unit's LEF, per-corner
Liberty models and GDS with the macro renamed. OUT_DIR receives the copies
and the lists lefs, wc_libs, bc_libs and gds for the top's configuration.
"""

import pathlib
import re
import sys

import klayout.db

HEADER = re.compile(r"^// (\w+): (\w+) #\(")


def rename_text(source, target, old, new, patterns, liberty=False):
    text = source.read_text()
    if liberty:
        # The abstract writes the bus type of an interface port such as
        # link_in\[0\].data without quotes, which the Liberty reader refuses.
        text = re.sub(r'^(\s*bus_type : )([^";]+);', r'\1"\2";', text, flags=re.M)
    for pattern in patterns:
        text, count = re.subn(pattern.format(re.escape(old)),
                              lambda match: match.group(0).replace(old, new), text, flags=re.M)
        if count == 0:
            sys.exit(f"block_views: {source.name} has no match for {pattern.format(old)}")
    target.write_text(text)


def rename_gds(source, target, old, new):
    layout = klayout.db.Layout()
    layout.read(str(source))
    cell = layout.cell(old)
    if cell is None:
        sys.exit(f"block_views: {source.name} has no cell {old}")
    cell.name = new
    layout.write(str(target))


def main():
    if len(sys.argv) < 4:
        sys.exit("usage: block_views.py BOXES OUT_DIR MODULE=RESULTS_DIR...")
    boxes = pathlib.Path(sys.argv[1])
    out = pathlib.Path(sys.argv[2])
    units = dict(word.split("=", 1) for word in sys.argv[3:])
    out.mkdir(parents=True, exist_ok=True)

    lists = {"lefs": [], "wc_libs": [], "bc_libs": [], "gds": []}
    for line in boxes.read_text().splitlines():
        match = HEADER.match(line)
        if not match:
            continue
        name, module = match.groups()
        if module not in units:
            sys.exit(f"block_views: no layout of {module} for {name}")
        results = pathlib.Path(units[module])
        lef = out / f"{name}.lef"
        rename_text(results / f"{module}.lef", lef, module, name,
                    [r"^MACRO {}$", r"^  FOREIGN {} ", r"^END {}$"])
        lists["lefs"].append(lef)
        for corner in ("WC", "BC"):
            lib = out / f"{name}_{corner}.lib"
            # each corner's model gets a library name of its own, as the
            # timer takes a second library of one name for the first
            rename_text(results / f"{module}_{corner}.lib", lib, module, name,
                        [r"^library \({}\)", r'^  cell \("{}"\)'], liberty=True)
            rename_text(lib, lib, f"library ({name})", f"library ({name}_{corner})",
                        [r"^{}"])
            lists[f"{corner.lower()}_libs"].append(lib)
        gds = out / f"{name}.gds"
        rename_gds(results / "6_final.gds", gds, module, name)
        lists["gds"].append(gds)

    if not lists["lefs"]:
        sys.exit(f"block_views: no boxes listed in {boxes}")
    for key, paths in lists.items():
        (out / key).write_text(" ".join(str(path) for path in paths) + "\n")
    print(f"block_views: {len(lists['lefs'])} unit instances")


if __name__ == "__main__":
    main()
