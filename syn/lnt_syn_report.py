#!/usr/bin/env python3
# ============================================================================
# lnt_syn_report.py : synthesis, layout and flop count reports
# ============================================================================

import argparse
import json
import re
import sys
from collections import defaultdict
from pathlib import Path

FLOP_CELL = re.compile(r"^(DFF|SDF)")
LATCH_CELL = re.compile(r"^(DHL|DLL)")
GATE_CELL = re.compile(r"^ICG")
MACRO_CELL = re.compile(r"^fake")

STAT_CELL = re.compile(r"^\s+(\d+)\s+(\S+)\s+(\S+)$")
STAT_AREA = re.compile(r"^\s+Chip area for module '\\?(\S+)': ([\d.]+)$")
STA_PATH = re.compile(r"^LNT_PATH (max|min) (\w+) (-?[\d.]+) (\S+) (\S+)$")
STA_WORST = re.compile(r"^LNT_WORST (max|min) (\w+) (-?[\d.]+|none) (\d+)$")
STA_UNROUTED = re.compile(r"^LNT_UNROUTED (\d+)$")

CHECKS = (("max", "WC"), ("max", "BC"), ("min", "WC"), ("min", "BC"))
CHECK_NAME = {"max": "setup", "min": "hold"}

# Yosys internal flip-flop types, each cell holding WIDTH flops
FF_TYPES = {
    "$dff", "$dffe", "$adff", "$adffe", "$sdff", "$sdffe", "$sdffce",
    "$aldff", "$aldffe", "$dffsr", "$dffsre",
}
STORAGE_CELL = re.compile(r"^\$.*(ff|latch|mem)")


class ReportError(Exception):
    pass


def read_lines(path):
    file = Path(path)
    if not file.is_file():
        raise ReportError(f"missing report {path}")
    return file.read_text().splitlines()


# ----------------------------------------------------------------------------
# Yosys statistics
# ----------------------------------------------------------------------------


def parse_stat(path, top):
    cells = {}
    total = None
    area = None
    for line in read_lines(path):
        match = STAT_AREA.match(line)
        if match and match.group(1) == top:
            area = float(match.group(2))
            break
        match = STAT_CELL.match(line)
        if not match:
            continue
        count, name = int(match.group(1)), match.group(3)
        if name == "cells":
            total = count
        elif not name.endswith(("wires", "wire bits", "ports", "port bits")):
            cells[name] = count
    if total is None or area is None:
        raise ReportError(f"no cell count or area for {top} in {path}")
    if sum(cells.values()) != total:
        raise ReportError(f"cell lines of {path} do not add up to {total}")
    return total, area, cells


def count_kind(cells, pattern):
    return sum(count for name, count in cells.items() if pattern.match(name))


# ----------------------------------------------------------------------------
# Timing
# ----------------------------------------------------------------------------


def parse_sta(path, paths_shown):
    worst = {}
    paths = defaultdict(list)
    unrouted = None
    for line in read_lines(path):
        if not line.startswith("LNT_"):
            continue
        match = STA_WORST.match(line)
        if match:
            kind, scene, slack, violators = match.groups()
            if slack == "none":
                raise ReportError(f"no constrained {kind} path at {scene}")
            worst[(kind, scene)] = (float(slack), int(violators))
            continue
        match = STA_PATH.match(line)
        if match:
            kind, scene, slack, start, end = match.groups()
            paths[(kind, scene)].append((float(slack), start, end))
            continue
        match = STA_UNROUTED.match(line)
        if match:
            unrouted = int(match.group(1))
            continue
        raise ReportError(f"unparsed line in {path}: {line}")
    for check in CHECKS:
        if check not in worst:
            raise ReportError(f"no {CHECK_NAME[check[0]]} result at {check[1]} in {path}")

    print("Timing (ps)")
    print(f"  {'check':<8}{'corner':<8}{'worst slack':>12}{'violators':>11}")
    for kind, scene in CHECKS:
        slack, violators = worst[(kind, scene)]
        print(f"  {CHECK_NAME[kind]:<8}{scene:<8}{slack:>12.1f}{violators:>11}")
    for kind, scene in CHECKS:
        shown = paths[(kind, scene)][:paths_shown]
        if not shown:
            continue
        print(f"Slowest {CHECK_NAME[kind]} paths at {scene}")
        for slack, start, end in shown:
            print(f"  {slack:>9.1f}  {start}  ->  {end}")
    failing = [check for check in CHECKS if worst[check][0] < 0]
    return failing, unrouted


# ----------------------------------------------------------------------------
# Commands
# ----------------------------------------------------------------------------


def report_synth(args):
    total, area, cells = parse_stat(args.stat, args.top)
    flops = count_kind(cells, FLOP_CELL)
    latches = count_kind(cells, LATCH_CELL)
    gates = count_kind(cells, GATE_CELL)
    netlist = Path(args.netlist)
    if not netlist.is_file():
        raise ReportError(f"missing netlist {args.netlist}")
    gate_instances = len(re.findall(r"^\s*ICGx1_ASAP7_75t_R\s", netlist.read_text(), re.M))

    print(f"Synthesis of {args.top}, {args.build} build")
    print(f"  {'cells':<22}{total:>12}")
    print(f"  {'area (um2)':<22}{area:>12.1f}")
    print(f"  {'flip-flops':<22}{flops:>12}")
    print(f"  {'latches':<22}{latches:>12}")
    print(f"  {'clock gates':<22}{gates:>12}")
    for name in sorted(name for name in cells if MACRO_CELL.match(name)):
        print(f"  {name:<22}{cells[name]:>12}")
    failing, _ = parse_sta(args.sta, args.paths)

    if args.require_gates and gate_instances == 0:
        raise ReportError("no ICGx1_ASAP7_75t_R left in the netlist")
    if gate_instances != gates:
        raise ReportError(f"netlist holds {gate_instances} clock gates, statistics {gates}")
    return failing


def read_metrics(path, keys):
    file = Path(path)
    if not file.is_file():
        raise ReportError(f"missing metrics {path}")
    metrics = json.loads(file.read_text())
    missing = [key for key in keys if key not in metrics]
    if missing:
        raise ReportError(f"{path} holds no {', '.join(missing)}")
    return [metrics[key] for key in keys]


def report_pnr(args):
    cells, area, die = read_metrics(args.final_metrics, (
        "finish__design__instance__count",
        "finish__design__instance__area",
        "finish__design__die__area",
    ))
    (drc_errors,) = read_metrics(args.route_metrics, ("detailedroute__route__drc_errors",))

    print(f"Layout of {args.top}, {args.build} build")
    print(f"  {'cells':<22}{cells:>12}")
    print(f"  {'cell area (um2)':<22}{area:>12.1f}")
    print(f"  {'die area (um2)':<22}{die:>12.1f}")
    failing, unrouted = parse_sta(args.sta, args.paths)
    if unrouted is None:
        raise ReportError(f"no unrouted net count in {args.sta}")

    print("Routing")
    print(f"  {'router violations':<22}{drc_errors:>12}")
    print(f"  {'unrouted nets':<22}{unrouted:>12}")
    if drc_errors or unrouted:
        failing.append(("route", "drc"))
    return failing


def ff_sources(design, top):
    """Flop bits per instance and per clock source, traced through ports."""
    modules = design["modules"]
    drivers = {}
    instances = {}
    sources = defaultdict(int)

    def is_leaf(kind):
        return kind not in modules or modules[kind].get("attributes", {}).get("blackbox")

    def driver_map(module):
        # Output bit to (cell name, cell, port, index), input bit to (port, index)
        if module not in drivers:
            cell_outputs = {}
            for name, cell in modules[module]["cells"].items():
                kind = cell["type"]
                directions = cell.get("port_directions", {})
                if not directions and not is_leaf(kind):
                    directions = {p: v["direction"] for p, v in modules[kind]["ports"].items()}
                for port, bits in cell["connections"].items():
                    if directions.get(port) == "output":
                        for index, bit in enumerate(bits):
                            cell_outputs[bit] = (name, cell, port, index)
            inputs = {}
            for port, info in modules[module]["ports"].items():
                if info["direction"] == "input":
                    for index, bit in enumerate(info["bits"]):
                        inputs[bit] = (port, index)
            drivers[module] = (cell_outputs, inputs)
        return drivers[module]

    def resolve(stack, bit):
        # stack holds (module, instance path, parent connections) from the top down
        while True:
            module, path, parent = stack[-1]
            cell_outputs, inputs = driver_map(module)
            if bit in cell_outputs:
                name, cell, port, index = cell_outputs[bit]
                kind = cell["type"]
                if is_leaf(kind):
                    return f"{path}.{name}".lstrip(".")
                stack = stack + [(kind, f"{path}.{name}", cell["connections"])]
                bit = modules[kind]["ports"][port]["bits"][index]
                continue
            if bit in inputs and parent is not None:
                port, index = inputs[bit]
                stack = stack[:-1]
                bit = parent[port][index]
                continue
            if bit in inputs:
                return inputs[bit][0]
            return f"{path}:{bit}".lstrip(".")

    def walk(stack):
        module, path, _ = stack[-1]
        own = 0
        below = 0
        for name, cell in modules[module]["cells"].items():
            kind = cell["type"]
            if not is_leaf(kind):
                below += walk(stack + [(kind, f"{path}.{name}", cell["connections"])])
            elif kind in FF_TYPES:
                width = int(cell["parameters"]["WIDTH"], 2)
                own += width
                sources[resolve(stack, cell["connections"]["CLK"][0])] += width
            elif STORAGE_CELL.search(kind):
                raise ReportError(f"uncounted storage cell {kind} in {module}")
        instances[path.lstrip(".") or top] = {
            "module": module.split("$")[0],
            "flops": own,
            "flops_below": below,
        }
        return own + below

    walk([(top, "", None)])
    return instances, dict(sources)


def report_ffs(args):
    json_path = Path(args.json)
    if not json_path.is_file():
        raise ReportError(f"missing netlist {args.json}")
    design = json.loads(json_path.read_text())
    if args.top not in design["modules"]:
        raise ReportError(f"{args.top} not in {args.json}")
    instances, sources = ff_sources(design, args.top)
    total = sum(entry["flops"] for entry in instances.values())
    if total == 0 or sum(sources.values()) != total:
        raise ReportError("flop bits and clock sources do not agree")
    result = {
        "top": args.top,
        "build": args.build,
        "flops": total,
        "clock_sources": dict(sorted(sources.items())),
        "instances": dict(sorted(instances.items())),
    }
    Path(args.out).write_text(json.dumps(result, indent=2) + "\n")

    print(f"Flip-flops of {args.top}, {args.build} build: {total}")
    print(f"  {'clock source':<48}{'flops':>8}{'share':>8}")
    for source, count in sorted(sources.items(), key=lambda item: -item[1]):
        print(f"  {source:<48}{count:>8}{100.0 * count / total:>7.1f}%")
    return []


def main():
    parser = argparse.ArgumentParser()
    commands = parser.add_subparsers(dest="command", required=True)

    synth = commands.add_parser("synth")
    synth.add_argument("--stat", required=True)
    synth.add_argument("--netlist", required=True)
    synth.add_argument("--sta", required=True)
    synth.add_argument("--require-gates", action="store_true")

    pnr = commands.add_parser("pnr")
    pnr.add_argument("--sta", required=True)
    pnr.add_argument("--route-metrics", required=True)
    pnr.add_argument("--final-metrics", required=True)

    ffs = commands.add_parser("ffs")
    ffs.add_argument("--json", required=True)
    ffs.add_argument("--out", required=True)

    for command in (synth, pnr, ffs):
        command.add_argument("--top", required=True)
        command.add_argument("--build", required=True)
        command.add_argument("--paths", type=int, default=20)

    args = parser.parse_args()
    handler = {"synth": report_synth, "pnr": report_pnr, "ffs": report_ffs}[args.command]
    try:
        failing = handler(args)
    except (ReportError, KeyError, ValueError) as error:
        print(f"{args.command} {args.top} {args.build}: FAIL ({error})")
        return 1
    if failing:
        names = ", ".join(f"{CHECK_NAME.get(kind, kind)} {scene}" for kind, scene in failing)
        print(f"{args.command} {args.top} {args.build}: FAIL ({names})")
        return 1
    print(f"{args.command} {args.top} {args.build}: PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
