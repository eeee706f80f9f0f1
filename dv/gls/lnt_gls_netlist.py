#!/usr/bin/env python3
# ============================================================================
# lnt_gls_netlist.py : prepare the synthesized netlist for simulation
# ============================================================================

import argparse
import os
import re
import sys

MODULE = re.compile(r"^module (\\\S+|\w+)", re.M)
ESCAPED = re.compile(r"\\\S+")
ATTRIBUTE = re.compile(r"^\s*\(\*.*\*\)\n", re.M)
INSTANCE = re.compile(r"^\s+(\w+)\s+\w+\s*\(", re.M)
TOP = "lnt_prach_top"


def short_module_names(names):
    """Names each unit body after its RTL module and its position."""
    short = {}
    for index, name in enumerate(names):
        if name.startswith("\\"):
            base = re.match(r"\\(\w+)\$", name)
            short[name] = f"{base.group(1) if base else 'unit'}_{index}"
    return short


def rename_body(body, modules):
    """Replaces the escaped local names of a unit body by short plain ones."""
    local = {}

    def replace(match):
        token = match.group(0)
        if token in modules:
            return modules[token]
        if token not in local:
            local[token] = f"_n{len(local)}"
        return local[token]

    return ESCAPED.sub(replace, body)


def prepare_top(top, params, vectors, modules, netlist):
    # Synthesis drops the parameters, which the testbenches still set
    header = f"module {TOP}("
    if not top.startswith(header):
        sys.exit(f"{netlist}: unexpected header of {TOP}")
    params = ", ".join(f"parameter {item.replace('=', ' = ')}" for item in params)
    top = f"module {TOP} #({params}) (" + top[len(header):]

    # Synthesis splits a vector whose bits go to different units into one
    # wire per bit, and the testbench reads it whole
    for name in vectors:
        bits = sorted(int(bit) for bit in re.findall(rf"wire \\{name}\[(\d+)\] ;", top))
        if not bits or bits != list(range(len(bits))):
            sys.exit(f"{netlist}: no bits 0 to n of {name} in {TOP}")
        parts = ", ".join(f"\\{name}[{bit}] " for bit in reversed(bits))
        top += f"\n  wire [{len(bits) - 1}:0] {name};\n  assign {name} = {{{parts}}};"

    # Top-level names stay, because the testbench looks inside the top
    return ESCAPED.sub(lambda match: modules.get(match.group(0), match.group(0)), top)


def below(name, children, units):
    """Lists a module and those below it, and the units where the walk stops."""
    names = [name]
    stops = []
    for module in names:
        for child in children[module]:
            if child.rsplit("_", 1)[0] in units:
                stops.append(child)
            elif child not in names:
                names.append(child)
    return names, stops


def split(bodies, units, folder, netlist):
    """Writes each outermost unit with its submodules, and the top without them."""
    children = {name: INSTANCE.findall(body) for name, body in bodies.items()}
    children = {name: [child for child in found if child in bodies]
                for name, found in children.items()}
    top, outermost = below(TOP, children, units)
    missing = set(units) - {unit.rsplit("_", 1)[0] for unit in outermost}
    if missing:
        sys.exit(f"{netlist}: no unit {', '.join(sorted(missing))} below {TOP}")

    files = {"top.v": "".join(bodies[name] for name in top)}
    for unit in set(outermost):
        names, _ = below(unit, children, set())
        files[f"{unit}.v"] = "".join(bodies[name] for name in names)

    # A file is written only when its text changes, so that make rebuilds
    # only the libraries of units that synthesis changed
    os.makedirs(folder, exist_ok=True)
    for old in set(os.listdir(folder)) - set(files):
        os.remove(os.path.join(folder, old))
    for name, text in files.items():
        path = os.path.join(folder, name)
        if not os.path.exists(path) or open(path).read() != text:
            open(path, "w").write(text)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("netlist")
    parser.add_argument("out")
    parser.add_argument("--param", action="append", default=[], help="NAME=VALUE")
    parser.add_argument("--vector", action="append", default=[],
                        help="top-level signal the testbench reads as one vector")
    parser.add_argument("--unit", action="append", default=[],
                        help="RTL module whose bodies go to a library of their own")
    parser.add_argument("--split", help="folder for one file per unit and the rest of the top")
    args = parser.parse_args()

    text = ATTRIBUTE.sub("", open(args.netlist).read())
    heads = list(MODULE.finditer(text))
    modules = short_module_names([head.group(1) for head in heads])
    if TOP not in [head.group(1) for head in heads]:
        sys.exit(f"{args.netlist}: no module {TOP}")

    # Local names are shortened, because Verilator prefixes every C++ variable
    # with them. The generated code of a unit shrinks by about 40 %.
    parts = {}
    text_parts = []
    position = 0
    for head in heads:
        end = text.index("\nendmodule", head.start())
        text_parts.append(text[position:head.start()])
        body = text[head.start():end]
        if head.group(1) == TOP:
            body = prepare_top(body, args.param, args.vector, modules, args.netlist)
        else:
            body = rename_body(body, modules)
        parts[modules.get(head.group(1), head.group(1))] = body + "\nendmodule\n"
        text_parts.append(body)
        position = end
    text_parts.append(text[position:])
    open(args.out, "w").write("".join(text_parts))

    if args.split:
        split(parts, args.unit, args.split, args.netlist)


if __name__ == "__main__":
    main()
