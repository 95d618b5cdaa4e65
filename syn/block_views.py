#!/usr/bin/env python3
"""Gives every unit box of the top its abstract views.

Usage: block_views.py BOXES OUT_DIR MODULE=RESULTS_DIR MODULE:NAME=VALUE...

Synthesis names each unit box of the top by its module and parameters, such
as akm_input_module__<hash>, and BOXES lists those names with the parameter
values that the top gives them. Each unit is laid out once, with the
parameters given as MODULE:NAME=VALUE, and its index is a pin that the top
ties off. A box whose parameters differ from those of its unit's layout, or
whose port bits or directions differ from the signal pins of its unit's LEF,
is refused, since that layout is not its RTL. Each box gets a copy of the
LEF, per-corner Liberty models and GDS of its unit with the macro renamed.
OUT_DIR receives the copies and the lists lefs, wc_libs, bc_libs and gds for
the top's configuration.
"""

import pathlib
import re
import sys

import klayout.db

HEADER = re.compile(r"^// (\w+): (\w+)(?: #\((.*)\))?$")
DECLARATION = re.compile(r"^module (\w+)\s*\(")
ASSIGNMENT = re.compile(r"\.(\w+)\(([^()]*)\)")
PORT = re.compile(r"^\s*(input|output|inout)\s+(?:\[(\d+):(\d+)\]\s*)?\\?(\S+?)\s*;$")
PIN = re.compile(r"^\s*PIN (\S+)\s*$(.*?)^\s*END \1\s*$", re.M | re.S)
SUPPLY = re.compile(r"^\s*USE (?:POWER|GROUND) ;", re.M)
DIRECTION = re.compile(r"^\s*DIRECTION (INPUT|OUTPUT|INOUT)\b", re.M)
BIT = re.compile(r"^(.*?)(?:\[(\d+)\])?$")
NUMBER = re.compile(r"^(?:(\d+)'(s?)([bodh]))?([0-9a-f_]+)$", re.I)
BASES = {"b": 2, "o": 8, "d": 10, "h": 16}


def parameter_value(text):
    match = NUMBER.match(text.strip())
    if not match:
        sys.exit(f"block_views: unparsed parameter value {text}")
    width, signed, base, digits = match.groups()
    value = int(digits.replace("_", ""), BASES[base.lower()] if base else 10)
    if signed and value >> (int(width) - 1):
        value -= 1 << int(width)
    return value


def read_boxes(path):
    """Returns each box name with its module, its given parameters and its
    port bits."""
    headers = {}
    declared = []
    ports = {}
    for line in path.read_text().splitlines():
        header = HEADER.match(line)
        if header:
            name, module, given = header.groups()
            parameters = {key: parameter_value(value)
                          for key, value in ASSIGNMENT.findall(given or "")}
            headers[name] = (module, parameters)
        declaration = DECLARATION.match(line)
        if declaration:
            declared.append(declaration.group(1))
            ports[declared[-1]] = {}
        if line.lstrip().startswith(("input", "output", "inout")):
            port = PORT.match(line)
            if not port:
                sys.exit(f"block_views: unparsed port declaration {line.strip()}")
            direction, left, right, port_name = port.groups()
            bounds = sorted(int(bound) for bound in (left, right) if bound is not None)
            bits = set(range(bounds[0], bounds[1] + 1)) if bounds else {None}
            ports[declared[-1]][port_name] = (direction, bits)
    # a box without a comment line is its module with no parameters given
    return {name: headers.get(name, (name, {})) + (ports[name],) for name in declared}


def read_pins(path):
    """Returns the signal pins of a LEF macro as port names with their
    directions and bit indices."""
    pins = {}
    for pin, body in PIN.findall(path.read_text()):
        if SUPPLY.search(body):
            continue
        direction = DIRECTION.search(body)
        if not direction:
            sys.exit(f"block_views: {path.name} gives pin {pin} no direction")
        port, bit = BIT.match(pin).groups()
        pins.setdefault(port.replace("\\", ""), set()).add(
            (direction.group(1).lower(), None if bit is None else int(bit)))
    return pins


def bit_range(bits):
    if None in bits or max(bits) - min(bits) + 1 != len(bits):
        return None
    return f"[{max(bits)}:{min(bits)}]"


def first_pin(port, bits):
    index = min(bits, key=lambda bit: -1 if bit is None else bit)
    return port if index is None else f"{port}[{index}]"


def compare_pins(name, ports, lef):
    pins = read_pins(lef)
    for port in sorted(ports.keys() | pins.keys()):
        direction, declared = ports.get(port, (None, set()))
        laid_out = {bit for _, bit in pins.get(port, set())}
        directions = {pin_direction for pin_direction, _ in pins.get(port, set())}
        if declared and laid_out and directions != {direction}:
            sys.exit(f"block_views: {name} port {port} is {direction}, "
                     f"but {lef.name} has pins {' and '.join(sorted(directions))}")
        if declared == laid_out:
            continue
        if declared and laid_out and bit_range(declared) and bit_range(laid_out):
            sys.exit(f"block_views: {name} port {port} is {bit_range(declared)}, "
                     f"but {lef.name} has pins {bit_range(laid_out)}")
        if declared - laid_out:
            sys.exit(f"block_views: {name} has port bit {first_pin(port, declared - laid_out)}, "
                     f"but {lef.name} has no such pin")
        sys.exit(f"block_views: {lef.name} has pin {first_pin(port, laid_out - declared)}, "
                 f"but {name} has no such port bit")


def read_units(words):
    units = {}
    parameters = {}
    for word in words:
        key, _, value = word.partition("=")
        if not value:
            sys.exit(f"block_views: unparsed argument {word}")
        if ":" in key:
            module, name = key.split(":", 1)
            parameters.setdefault(module, {})[name] = parameter_value(value)
        else:
            units[key] = pathlib.Path(value)
    for module in parameters:
        if module not in units:
            sys.exit(f"block_views: parameters given for {module}, which has no layout")
    return {module: (results, parameters.get(module, {})) for module, results in units.items()}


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
        sys.exit("usage: block_views.py BOXES OUT_DIR MODULE=RESULTS_DIR MODULE:NAME=VALUE...")
    boxes = read_boxes(pathlib.Path(sys.argv[1]))
    out = pathlib.Path(sys.argv[2])
    units = read_units(sys.argv[3:])
    out.mkdir(parents=True, exist_ok=True)

    lists = {"lefs": [], "wc_libs": [], "bc_libs": [], "gds": []}
    for name, (module, given, ports) in boxes.items():
        if module not in units:
            sys.exit(f"block_views: no layout of {module} for {name}")
        results, laid_out = units[module]
        if given != laid_out:
            sys.exit(f"block_views: {name} is {module} with parameters {given}, "
                     f"but its layout has {laid_out}")
        compare_pins(name, ports, results / f"{module}.lef")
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
        print(f"block_views: {name} takes the layout of {module}")

    if not lists["lefs"]:
        sys.exit(f"block_views: no boxes listed in {sys.argv[1]}")
    for key, paths in lists.items():
        (out / key).write_text(" ".join(str(path) for path in paths) + "\n")
    print(f"block_views: {len(lists['lefs'])} unit boxes")


if __name__ == "__main__":
    main()
