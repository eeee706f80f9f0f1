#!/usr/bin/env python3
# ============================================================================
# lnt_syn_report.py : synthesis, layout, budget and flop count reports
# ============================================================================

import argparse
import io
import json
import math
import re
import sys
from collections import defaultdict
from contextlib import redirect_stdout
from pathlib import Path

FLOP_CELL = re.compile(r"^(DFF|SDF)")
LATCH_CELL = re.compile(r"^(DHL|DLL)")
GATE_CELL = re.compile(r"^ICG")
MACRO_CELL = re.compile(r"^fake")

STA_PATH = re.compile(r"^LNT_PATH (max|min) (\w+) (-?[\d.]+) (\S+) (\S+)$")
STA_WORST = re.compile(r"^LNT_WORST (max|min) (\w+) (-?[\d.]+|none) (\d+)$")
STA_UNROUTED = re.compile(r"^LNT_UNROUTED (\d+)$")
STA_MASTER = re.compile(r"^LNT_MASTER (\S+) (\d+) ([\d.]+)$")
STA_RUN = re.compile(r"^LNT_RUN ([\d.]+) (\d+)$")
STA_PAIRS = re.compile(r"^LNT_PAIRS (\d+)$")
STA_PAIR = re.compile(r"^LNT_PAIR (-?[\d.]+) (\S+) (\S+) (\S+) (\S+) (\S+)$")
HOLD_LATENCY = re.compile(r"^LNT_LATENCY (\w+) ([\d.]+) ([\d.]+) (\d+)$")
HOLD_RESULT = re.compile(r"^LNT_HOLD (\w+) (\d+) (\d+) (\d+)$")
HOLD_PAIR = re.compile(r"^LNT_HOLD_PAIR (\w+) (-?[\d.]+) (\S+) (\S+) (\S+) (\S+)$")
BUDGET_PERIOD = re.compile(r"^LNT_PERIOD ([\d.]+)$")
BUDGET_BLOCK = re.compile(r"^LNT_BLOCK (\S+) (\d+)$")
BUDGET_PIN = re.compile(r"^LNT_(PORT|PIN) (\S+) (\S+) (input|output)( .+)?$")
BUDGET_TIMES = 8
PORT_BIT = re.compile(r"^(.+?)(\[\d+\])?$")
CLOCK_PORT = re.compile(r"^clk(_\w+)?_i$")
RESET_PORT = "rst_ni"
STEP_TIME = re.compile(r"^Elapsed time: (?:(\d+):)?(\d+):([\d.]+)\[h:\]min:sec\..*Peak memory: (\d+)KB")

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
# Timing
# ----------------------------------------------------------------------------


def parse_sta(path, paths_shown, masters=None, result=None):
    worst = {}
    paths = defaultdict(list)
    unrouted = None
    run = None
    pairs = None
    pair_rows = []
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
        match = STA_MASTER.match(line)
        if match and masters is not None:
            masters[match.group(1)] = (int(match.group(2)), float(match.group(3)))
            continue
        match = STA_RUN.match(line)
        if match:
            run = (float(match.group(1)), int(match.group(2)) // 1024)
            continue
        match = STA_PAIRS.match(line)
        if match:
            pairs = int(match.group(1))
            continue
        match = STA_PAIR.match(line)
        if match:
            slack, *names = match.groups()
            pair_rows.append((float(slack), *names))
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
    if pairs is not None and pairs != len(pair_rows):
        raise ReportError(f"{len(pair_rows)} of {pairs} unit pairs in {path}")
    if result is not None:
        result.update(worst=worst, paths=paths, run=run,
                      pairs=None if pairs is None else sorted(pair_rows))
    return failing, unrouted


# ----------------------------------------------------------------------------
# Commands
# ----------------------------------------------------------------------------


def read_steps(folder, pattern="1_*.log"):
    """Wall time in seconds and peak memory in MB over the synthesis logs."""
    seconds = 0.0
    peak = 0
    logs = sorted(Path(folder).glob(pattern))
    if not logs:
        raise ReportError(f"no synthesis logs in {folder}")
    for log in logs:
        times = [STEP_TIME.match(line) for line in read_lines(log)]
        times = [match for match in times if match]
        if not times:
            raise ReportError(f"no run time in {log}")
        hours, minutes, secs, memory = times[-1].groups()
        seconds += int(hours or 0) * 3600 + int(minutes) * 60 + float(secs)
        peak = max(peak, int(memory) // 1024)
    return seconds, peak


def count_cells(masters):
    def total(pattern):
        return sum(count for name, (count, _) in masters.items() if pattern.match(name))

    return {
        "cells": sum(count for count, _ in masters.values()),
        "area": sum(count * size for count, size in masters.values()),
        "macros": total(MACRO_CELL),
        "flops": total(FLOP_CELL),
        "latches": total(LATCH_CELL),
        "gates": total(GATE_CELL),
    }


def report_unit(args):
    """One module linked with its blocks, for the by-unit synthesis."""
    if len(args.logs) != len(args.modules):
        raise ReportError("one log folder per module expected")
    masters = {}
    timing = {}
    text = io.StringIO()
    with redirect_stdout(text):
        failing, _ = parse_sta(args.sta, args.paths, masters, timing)
    if not masters:
        raise ReportError(f"no cell counts in {args.sta}")
    if timing["run"] is None:
        raise ReportError(f"no run time of the timing step in {args.sta}")
    runs = {module: read_steps(folder) for module, folder in zip(args.modules, args.logs)}
    link = read_steps(args.link_logs)
    counts = count_cells(masters)
    scope = "whole" if args.whole else "inside, register to register"

    print(f"Synthesis of {args.top}, {args.build} build, netlists linked")
    for key, label in (("cells", "cells"), ("macros", "macros"), ("flops", "flip-flops"),
                       ("latches", "latches"), ("gates", "clock gates")):
        print(f"  {label:<22}{counts[key]:>12}")
    print(f"  {'area (um2)':<22}{counts['area']:>12.1f}")
    print(f"Run time and peak memory")
    print(f"  {'step':<30}{'time (s)':>10}{'memory (MB)':>13}")
    for module, (seconds, peak) in runs.items():
        print(f"  {'synthesis ' + module:<30}{seconds:>10.0f}{peak:>13}")
    print(f"  {'link':<30}{link[0]:>10.0f}{link[1]:>13}")
    print(f"  {'timing':<30}{timing['run'][0]:>10.0f}{timing['run'][1]:>13}")
    print(f"Timing {scope}")
    print(text.getvalue(), end="")
    if args.whole:
        if timing["pairs"] is None:
            raise ReportError(f"no paths between units in {args.sta}")
        print_pairs(timing["pairs"])

    worst = timing["worst"]
    record = {
        "top": args.top,
        "build": args.build,
        "scope": scope,
        **counts,
        "synthesis": {module: list(run) for module, run in runs.items()},
        "link": list(link),
        "timing_run": list(timing["run"]),
        "worst": {f"{kind} {scene}": list(value) for (kind, scene), value in worst.items()},
        "paths": {f"{kind} {scene}": [list(path) for path in timing["paths"][(kind, scene)]]
                  for kind, scene in CHECKS},
        "pairs": timing["pairs"],
    }
    Path(args.out).write_text(json.dumps(record, indent=2) + "\n")
    if args.require_gates and counts["gates"] == 0:
        raise ReportError("no ICGx1_ASAP7_75t_R left in the netlist")
    return [check for check in failing if check[0] == "max"]


def print_pairs(pairs):
    print("Paths between units at WC below half a period, slowest per pair (ps)")
    print(f"  {'from':<12}{'to':<12}{'slack':>9}  logic in")
    for slack, start_unit, end_unit, units, start, end in pairs:
        print(f"  {start_unit:<12}{end_unit:<12}{slack:>9.1f}  {units}")
        print(f"  {'':<24}{'':>9}  {start}  ->  {end}")


def report_units(args):
    """Table of the units and the timing of the linked build."""
    records = {}
    for unit in args.units + [args.top]:
        file = Path(args.folder) / f"{unit}.json"
        if not file.is_file():
            raise ReportError(f"no result of {unit}, its synthesis, link or timing failed")
        records[unit] = json.loads(file.read_text())
        if records[unit]["build"] != args.build:
            raise ReportError(f"{file} is of the {records[unit]['build']} build")

    print(f"Synthesis of {args.top} unit by unit, {args.build} build")
    print("Units, each timed inside from register to register (slack in ps, time in min, memory in MB)")
    print(f"  {'unit':<16}{'cells':>10}{'area (um2)':>12}{'flops':>9}{'macros':>8}"
          f"{'setup WC':>10}{'setup BC':>10}{'hold WC':>9}{'time':>7}{'memory':>8}")
    for unit in args.units:
        record = records[unit]
        seconds = sum(run[0] for run in record["synthesis"].values())
        peak = max(run[1] for run in record["synthesis"].values())
        print(f"  {unit:<16}{record['cells']:>10}{record['area']:>12.1f}{record['flops']:>9}"
              f"{record['macros']:>8}{record['worst']['max WC'][0]:>10.1f}"
              f"{record['worst']['max BC'][0]:>10.1f}{record['worst']['min WC'][0]:>9.1f}"
              f"{seconds / 60:>7.1f}{peak:>8}")
        parts = list(record["synthesis"])[1:]
        for part in parts:
            seconds, peak = record["synthesis"][part]
            print(f"    {part:<14}{'':>10}{'':>12}{'':>9}{'':>8}{'':>10}{'':>10}{'':>9}"
                  f"{seconds / 60:>7.1f}{peak:>8}")

    whole = records[args.top]
    glue_seconds, glue_peak = whole["synthesis"][args.top]
    print(f"Linked build ({args.top} with every unit netlist)")
    for key, label in (("cells", "cells"), ("macros", "macros"), ("flops", "flip-flops"),
                       ("latches", "latches"), ("gates", "clock gates")):
        print(f"  {label:<28}{whole[key]:>12}")
    print(f"  {'area (um2)':<28}{whole['area']:>12.1f}")
    synthesis = list(whole["synthesis"].values())
    print(f"  {'top-level synthesis (s)':<28}{glue_seconds:>12.0f}")
    print(f"  {'unit synthesis, sum (s)':<28}{sum(run[0] for run in synthesis) - glue_seconds:>12.0f}")
    print(f"  {'synthesis peak memory (MB)':<28}{max(run[1] for run in synthesis):>12}")
    print(f"  {'link (s, MB)':<28}{whole['link'][0]:>12.0f}{whole['link'][1]:>8}")
    print(f"  {'timing (s, MB)':<28}{whole['timing_run'][0]:>12.0f}{whole['timing_run'][1]:>8}")
    print("Timing of the linked build (ps)")
    print(f"  {'check':<8}{'corner':<8}{'worst slack':>12}{'violators':>11}")
    for kind, scene in CHECKS:
        slack, violators = whole["worst"][f"{kind} {scene}"]
        print(f"  {CHECK_NAME[kind]:<8}{scene:<8}{slack:>12.1f}{violators:>11}")
    for kind, scene in CHECKS:
        shown = whole["paths"][f"{kind} {scene}"][:args.paths]
        if shown:
            print(f"Slowest {CHECK_NAME[kind]} paths at {scene}")
            for slack, start, end in shown:
                print(f"  {slack:>9.1f}  {start}  ->  {end}")

    if whole.get("pairs") is None:
        raise ReportError(f"no paths between units in the result of {args.top}")
    print_pairs(whole["pairs"])

    if whole["gates"] == 0:
        raise ReportError("no ICGx1_ASAP7_75t_R left in the netlist")
    # Hold is listed but not judged before placement, as in report_synth
    return [(kind, scene) for kind, scene in CHECKS
            if kind == "max" and whole["worst"][f"{kind} {scene}"][0] < 0]


def report_synth(args):
    masters = {}
    timing = io.StringIO()
    with redirect_stdout(timing):
        failing, _ = parse_sta(args.sta, args.paths, masters)
    if not masters:
        raise ReportError(f"no cell counts in {args.sta}")
    seconds, peak = read_steps(args.logs)

    def total(pattern):
        return sum(count for name, (count, _) in masters.items() if pattern.match(name))

    cells = sum(count for count, _ in masters.values())
    area = sum(count * size for count, size in masters.values())
    gates = total(GATE_CELL)
    print(f"Synthesis of {args.top}, {args.build} build")
    print(f"  {'cells':<22}{cells:>12}")
    print(f"  {'area (um2)':<22}{area:>12.1f}")
    print(f"  {'macros':<22}{total(MACRO_CELL):>12}")
    print(f"  {'flip-flops':<22}{total(FLOP_CELL):>12}")
    print(f"  {'latches':<22}{total(LATCH_CELL):>12}")
    print(f"  {'clock gates':<22}{gates:>12}")
    for name in sorted(name for name in masters if MACRO_CELL.match(name)):
        print(f"  {name:<22}{masters[name][0]:>12}")
    print(f"  {'run time (s)':<22}{seconds:>12.0f}")
    print(f"  {'peak memory (MB)':<22}{peak:>12}")
    print(timing.getvalue(), end="")

    if args.require_gates and gates == 0:
        raise ReportError("no ICGx1_ASAP7_75t_R left in the netlist")
    # Hold is listed but not judged before placement. The clock is ideal and
    # the macro pins have hold times that layout repairs with delay cells.
    return [check for check in failing if check[0] == "max"]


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


def report_hold(args):
    """Hold between units on estimated clock latencies."""
    latency = {}
    result = {}
    pairs = defaultdict(list)
    run = None
    for line in read_lines(args.sta):
        if not line.startswith("LNT_"):
            continue
        match = HOLD_LATENCY.match(line)
        if match:
            scene, early, late, pins = match.groups()
            latency[scene] = (float(early), float(late), int(pins))
            continue
        match = HOLD_RESULT.match(line)
        if match:
            scene, *counts = match.groups()
            result[scene] = tuple(int(count) for count in counts)
            continue
        match = HOLD_PAIR.match(line)
        if match:
            scene, slack, *names = match.groups()
            pairs[scene].append((float(slack), *names))
            continue
        match = STA_RUN.match(line)
        if match:
            run = (float(match.group(1)), int(match.group(2)) // 1024)
            continue
        raise ReportError(f"unparsed line in {args.sta}: {line}")
    scenes = [scene for kind, scene in CHECKS if kind == "min"]
    for scene in scenes:
        if scene not in latency or scene not in result:
            raise ReportError(f"no hold result at {scene} in {args.sta}")
        if not pairs[scene] or len(pairs[scene]) != result[scene][2]:
            raise ReportError(f"{len(pairs[scene])} of {result[scene][2]} unit pairs at {scene}")
    if run is None:
        raise ReportError(f"no run time in {args.sta}")

    print(f"Hold between units of {args.top}, {args.build} build")
    print(f"  {'corner':<8}{'launch':>8}{'capture':>9}{'endpoints':>11}"
          f"{'violators':>11}{'worst slack':>13}")
    for scene in scenes:
        early, late, _ = latency[scene]
        endpoints, violators, _ = result[scene]
        print(f"  {scene:<8}{early:>8.0f}{late:>9.0f}{endpoints:>11}{violators:>11}"
              f"{min(pairs[scene])[0]:>13.1f}")
    print(f"  {'clock pins':<22}{latency[scenes[0]][2]:>12}")
    print(f"  {'run time (s)':<22}{run[0]:>12.0f}")
    print(f"  {'peak memory (MB)':<22}{run[1]:>12}")
    for scene in scenes:
        print(f"Slowest hold path per pair of units at {scene} (ps)")
        print(f"  {'from':<12}{'to':<12}{'slack':>9}")
        for slack, launch, capture, start, end in sorted(pairs[scene]):
            print(f"  {launch:<12}{capture:<12}{slack:>9.1f}  {start}  ->  {end}")
    return [("min", scene) for scene in scenes if result[scene][1] > 0]


# ----------------------------------------------------------------------------
# Port budgets
# ----------------------------------------------------------------------------


def read_time(text):
    """A time in ps, or None where no path is timed."""
    try:
        value = float(text)
    except ValueError:
        if text.strip("+-").upper() in ("INF", "INFINITY"):
            return None
        raise ReportError(f"unparsed time {text}")
    return None if abs(value) >= 1e20 else value


def pin_times(fields):
    """Arrival and required times at one leaf pin beyond a boundary pin.

    The fields hold arrival and slack for max rise, max fall, min rise and
    min fall in that order. Required is arrival plus slack for setup and
    arrival less slack for hold, edge by edge.
    """
    times = [read_time(field) for field in fields]
    arrival_max = [time for time in times[0:2] if time is not None]
    arrival_min = [time for time in times[4:6] if time is not None]
    required_max = [
        times[edge] + times[edge + 2]
        for edge in (0, 1)
        if times[edge] is not None and times[edge + 2] is not None
    ]
    required_min = [
        times[edge + 4] - times[edge + 6]
        for edge in (0, 1)
        if times[edge + 4] is not None and times[edge + 6] is not None
    ]
    return {
        "arrival_max": max(arrival_max, default=None),
        "arrival_min": min(arrival_min, default=None),
        "required_max": min(required_max, default=None),
        "required_min": max(required_min, default=None),
    }


def worst(values, pick):
    values = [value for value in values if value is not None]
    return pick(values) if values else None


def write_budget(unit, blocks, ports, period, args):
    lines = []
    flat = []
    for port in sorted(ports):
        entry = ports[port]
        times = entry["times"]
        target = f"[get_ports {{{port}[*]}}]" if entry["bus"] else f"[get_ports {{{port}}}]"
        if entry["direction"] == "input":
            delay_max = worst(times["arrival_max"], max)
            delay_min = worst(times["arrival_min"], min)
            command = "set_input_delay "
        else:
            required_max = worst(times["required_max"], min)
            required_min = worst(times["required_min"], max)
            delay_max = None if required_max is None else period - required_max
            delay_min = None if required_min is None else -required_min
            command = "set_output_delay"
        if delay_max is None or delay_min is None:
            flat.append(port)
            continue
        # rounded to 0.1 ps towards the tighter check
        delay_max = math.ceil(delay_max * 10) / 10
        delay_min = math.floor(delay_min * 10) / 10
        lines.append(f"{command} -clock clk_i -max {delay_max:>8.1f} {target}")
        lines.append(f"{command} -clock clk_i -min {delay_min:>8.1f} {target}")

    name = f"{unit}.sdc"
    text = [
        "# " + "=" * 76,
        f"# {name} : port budgets of {unit}",
        "# " + "=" * 76,
        "",
        "# Generated by make budget (syn/lnt_syn_report.py budget) from the",
        f"# full-design timing of make synth-small on rtl/ of commit {args.commit}.",
        f"# Instances: {', '.join(blocks)}",
    ]
    text.append(f"# {RESET_PORT} keeps the flat budget, as the reset net is not buffered before")
    text.append("# placement and its arrival there says nothing of the layout.")
    if flat:
        text.append("# Ports without a timed path beyond the pin, left at the flat budget:")
        text.extend(f"#   {port}" for port in flat)
    text.append("")
    text.extend(lines)
    Path(args.out_dir, name).write_text("\n".join(text) + "\n")
    return len(lines) // 2, flat


def report_budget(args):
    period = None
    blocks = {}
    pins = defaultdict(dict)
    for line in read_lines(args.sta):
        if not line.startswith("LNT_"):
            continue
        match = BUDGET_PERIOD.match(line)
        if match:
            period = float(match.group(1))
            continue
        match = BUDGET_BLOCK.match(line)
        if match:
            unit, count = match.group(1), int(match.group(2))
            if count == 0:
                raise ReportError(f"no instance of {unit} in the netlist")
            blocks.setdefault(unit, [])
            continue
        match = BUDGET_PIN.match(line)
        if not match:
            raise ReportError(f"unparsed line in {args.sta}: {line}")
        kind, unit, pin, direction, rest = match.groups()
        fields = (rest or "").split()
        instance, _, bit = pin.rpartition("/")
        expected = 0 if kind == "PORT" else BUDGET_TIMES
        if len(fields) != expected or not instance or unit not in blocks:
            raise ReportError(f"unparsed line in {args.sta}: {line}")
        if instance not in blocks[unit]:
            blocks[unit].append(instance)
        port, index = PORT_BIT.match(bit).groups()
        if CLOCK_PORT.match(port) or port == RESET_PORT:
            continue
        entry = pins[unit].setdefault(
            port, {"direction": direction, "bus": False, "times": defaultdict(list)}
        )
        if entry["direction"] != direction:
            raise ReportError(f"{unit} port {port} is both input and output")
        entry["bus"] = entry["bus"] or index is not None
        if kind == "PIN":
            for key, value in pin_times(fields).items():
                entry["times"][key].append(value)
    missing = [unit for unit in args.units if unit not in blocks]
    if missing:
        raise ReportError(f"no query result for {', '.join(missing)}")
    if period is None:
        raise ReportError(f"no clock period in {args.sta}")

    print(f"Port budgets from {args.sta}, period {period:.0f} ps")
    print(f"  {'unit':<22}{'instances':>10}{'ports':>8}{'flat':>6}")
    for unit in args.units:
        if not pins[unit]:
            raise ReportError(f"no timed pin of {unit}")
        budgeted, flat = write_budget(unit, blocks[unit], pins[unit], period, args)
        print(f"  {unit:<22}{len(blocks[unit]):>10}{budgeted:>8}{len(flat):>6}")
    return []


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
    synth.add_argument("--logs", required=True)
    synth.add_argument("--sta", required=True)
    synth.add_argument("--require-gates", action="store_true")

    pnr = commands.add_parser("pnr")
    pnr.add_argument("--sta", required=True)
    pnr.add_argument("--route-metrics", required=True)
    pnr.add_argument("--final-metrics", required=True)

    ffs = commands.add_parser("ffs")
    ffs.add_argument("--json", required=True)
    ffs.add_argument("--out", required=True)

    unit = commands.add_parser("unit")
    unit.add_argument("--modules", nargs="+", required=True)
    unit.add_argument("--logs", nargs="+", required=True)
    unit.add_argument("--link-logs", required=True)
    unit.add_argument("--sta", required=True)
    unit.add_argument("--out", required=True)
    unit.add_argument("--whole", action="store_true")
    unit.add_argument("--require-gates", action="store_true")

    units = commands.add_parser("units")
    units.add_argument("--units", nargs="+", required=True)
    units.add_argument("--folder", required=True)


    hold = commands.add_parser("hold")
    hold.add_argument("--sta", required=True)

    budget = commands.add_parser("budget")
    budget.add_argument("--sta", required=True)
    budget.add_argument("--out-dir", required=True)
    budget.add_argument("--commit", required=True)
    budget.add_argument("units", nargs="+")

    for command in (synth, pnr, ffs, unit, units, hold, budget):
        command.add_argument("--top", required=True)
        command.add_argument("--build", required=True)
        command.add_argument("--paths", type=int, default=20)

    args = parser.parse_args()
    handler = {
        "synth": report_synth,
        "pnr": report_pnr,
        "ffs": report_ffs,
        "unit": report_unit,
        "units": report_units,
        "hold": report_hold,
        "budget": report_budget,
    }[args.command]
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
