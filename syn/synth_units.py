#!/usr/bin/env python3
"""Per-unit cells, flops, macros, area and worst setup and hold slack of a netlist."""

import argparse
import gzip
import re
import sys
from collections import defaultdict

NAME = r"\\\S+|[A-Za-z_][\w$]*"
INSTANCE = re.compile(rf"^\s*({NAME})\s+({NAME})\s*\($")
CONNECTION = re.compile(r"^\s*\.([\w$]+)\s*\((.*)\)\s*,?\s*$")
NET = re.compile(rf"({NAME})(\s*\[\d+(?::\d+)?\])?")
ASSIGN = re.compile(rf"^\s*assign\s+(.+?)\s*=\s*(.+?)\s*;")
ENDPOINT = re.compile(r"^(\S+)\s+\(\S+\)\s+\S+\s+\S+\s+(-?[\d.]+)\s+\((MET|VIOLATED)\)")
FIGURES = ("cells", "flops", "macros", "area")


def open_text(path):
    return gzip.open(path, "rt") if path.endswith(".gz") else open(path)


def read_liberty(paths):
    """Area, flop flag and output pins of every cell in the liberty files."""
    area = {}
    flops = set()
    outputs = defaultdict(set)
    cell = pin = None
    for path in paths:
        with open_text(path) as handle:
            for line in handle:
                match = re.match(r"\s*cell\s*\(\s*\"?([\w$]+)\"?\s*\)", line)
                if match:
                    cell = match.group(1)
                    pin = None
                    area.setdefault(cell, 0.0)
                    continue
                if cell is None:
                    continue
                match = re.match(r"\s*(?:pin|bus)\s*\(\s*\"?([\w$]+)\"?\s*\)", line)
                if match:
                    pin = match.group(1)
                    continue
                match = re.match(r"\s*area\s*:\s*([\d.eE+-]+)", line)
                if match and pin is None:
                    area[cell] = float(match.group(1))
                elif re.match(r"\s*ff\s*\(", line):
                    flops.add(cell)
                elif pin is not None and re.match(r"\s*direction\s*:\s*output", line):
                    outputs[cell].add(pin)
    return area, flops, outputs


def nets_of(expression):
    return [
        match.group(1).lstrip("\\") + (match.group(2) or "").replace(" ", "")
        for match in NET.finditer(expression)
        if not re.match(r"\d", match.group(1))
    ]


def read_netlist(path):
    """Instances of every module, with their pin connections, and the aliases."""
    modules = {}
    aliases = defaultdict(list)
    current = instance = None
    with open(path) as handle:
        for line in handle:
            if line.startswith("module "):
                current = re.match(rf"module\s+({NAME})", line).group(1).lstrip("\\")
                modules[current] = []
                continue
            if current is None:
                continue
            if line.startswith("endmodule"):
                current = None
                continue
            match = ASSIGN.match(line)
            if match:
                for left, right in zip(nets_of(match.group(1)), nets_of(match.group(2))):
                    aliases[current].append((left, right))
                continue
            match = INSTANCE.match(line)
            if match:
                instance = (match.group(1).lstrip("\\"), match.group(2).lstrip("\\"), {})
                modules[current].append(instance)
                continue
            match = CONNECTION.match(line)
            if match and instance is not None:
                instance[2][match.group(1)] = nets_of(match.group(2))
    return modules, aliases


def unit_of(name):
    """Top-level instance of a cell or an endpoint pin, or top for the top's own."""
    path = name.lstrip("\\").rsplit("/", 1)[0] if "/" in name else name.lstrip("\\")
    first = re.split(r"[./]", path, maxsplit=1)[0]
    return first if first != path and first.startswith("u_") else "top"


def worst_slack(path):
    """Worst slack by the endpoint's unit, ports counted as the top."""
    slack = {}
    if path:
        with open(path) as handle:
            for line in handle:
                match = ENDPOINT.match(line.strip())
                if match:
                    unit = unit_of(match.group(1))
                    value = float(match.group(2))
                    slack[unit] = min(value, slack.get(unit, value))
    return slack


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--top", required=True)
    parser.add_argument("--endpoints", help="setup report in the end format")
    parser.add_argument("--hold-endpoints", help="hold report in the end format")
    parser.add_argument("liberty", nargs="+")
    args = parser.parse_args()

    area, flop_cells, outputs = read_liberty(args.liberty)
    modules, aliases = read_netlist(args.netlist)
    if args.top not in modules:
        sys.exit(f"error: module {args.top} not in {args.netlist}")

    def leaf(cell_type):
        if cell_type not in area:
            sys.exit(f"error: cell type {cell_type} is in no liberty file")
        return {
            "cells": 1,
            "flops": int(cell_type in flop_cells),
            "macros": int(cell_type.startswith("fake")),
            "area": area[cell_type],
        }

    # Totals of kept submodules
    totals = {}

    def total(module):
        if module not in totals:
            figures = dict.fromkeys(FIGURES, 0)
            for cell_type, _, _ in modules[module]:
                part = total(cell_type) if cell_type in modules else leaf(cell_type)
                for key in FIGURES:
                    figures[key] += part[key]
            totals[module] = figures
        return totals[module]

    # Top-level leaf cells. Flops and macros keep their hierarchical names, so
    # they give their unit. The logic that synthesis renamed goes to the unit
    # of the first flop or macro it feeds, found by walking back from them.
    top = modules[args.top]
    alias = {}

    def resolve(net):
        while net in alias:
            net = alias[net]
        return net

    for left, right in aliases[args.top]:
        if resolve(left) != resolve(right):
            alias[resolve(left)] = resolve(right)

    driver = {}
    for index, (cell_type, _, pins) in enumerate(top):
        for pin in outputs.get(cell_type, ()):
            for net in pins.get(pin, ()):
                driver[resolve(net)] = index

    owner = {}
    pending = []
    for index, (cell_type, name, _) in enumerate(top):
        if cell_type in modules:
            # A kept module whose parent was flattened is named parent.child
            owner[index] = re.split(r"[./]", name, maxsplit=1)[0]
        elif cell_type in flop_cells or cell_type.startswith("fake"):
            owner[index] = unit_of(name + "/pin")
            pending.append(index)
    while pending:
        index = pending.pop()
        cell_type, _, pins = top[index]
        for pin, nets in pins.items():
            if pin in outputs.get(cell_type, ()):
                continue
            for net in nets:
                source = driver.get(resolve(net))
                if source is not None and source not in owner:
                    owner[source] = owner[index]
                    pending.append(source)

    units = defaultdict(lambda: dict.fromkeys(FIGURES, 0))
    for index, (cell_type, _, _) in enumerate(top):
        unit = owner.get(index, "top")
        part = total(cell_type) if cell_type in modules else leaf(cell_type)
        for key in FIGURES:
            units[unit][key] += part[key]

    setup = worst_slack(args.endpoints)
    hold = worst_slack(args.hold_endpoints)

    def slack_text(slack, unit=None):
        if unit is None:
            return f"{min(slack.values()):.1f}" if slack else "-"
        return f"{slack[unit]:.1f}" if unit in slack else "-"

    print(
        f"{'unit':<20} {'cells':>10} {'flops':>9} {'macros':>7} {'area um2':>11} "
        f"{'setup ps':>9} {'hold ps':>8}"
    )
    for unit in sorted(units, key=lambda unit: -units[unit]["cells"]):
        figures = units[unit]
        print(
            f"{unit:<20} {figures['cells']:>10,} {figures['flops']:>9,} "
            f"{figures['macros']:>7} {figures['area']:>11,.0f} "
            f"{slack_text(setup, unit):>9} {slack_text(hold, unit):>8}"
        )
    whole = {key: sum(units[unit][key] for unit in units) for key in FIGURES}
    print(
        f"{'total':<20} {whole['cells']:>10,} {whole['flops']:>9,} "
        f"{whole['macros']:>7} {whole['area']:>11,.0f} "
        f"{slack_text(setup):>9} {slack_text(hold):>8}"
    )


if __name__ == "__main__":
    main()
