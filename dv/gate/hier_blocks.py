#!/usr/bin/env python3
"""Split a gate-level netlist into the modules that Verilator builds apart."""

import argparse
import collections
import functools
import json
import os
import re
import sys

MODULE_RE = re.compile(r"^module (\S+?)\(.*?^endmodule\n", re.S | re.M)
INSTANCE_RE = re.compile(r"^\s+(\S+) (?:\\\S+|\S+)\s+\(", re.M)
CELL_SUFFIX = "_ASAP7_75t_R"


def write_if_changed(path, text):
    """Keep the old file and its date when nothing changed, so that make rebuilds only what did."""
    if os.path.exists(path):
        with open(path) as handle:
            if handle.read() == text:
                return False
    with open(path + ".tmp", "w") as handle:
        handle.write(text)
    os.replace(path + ".tmp", path)
    return True


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--netlist", required=True, help="hierarchical netlist of the top")
    parser.add_argument("--top", required=True, help="top module, never a block")
    parser.add_argument("--dir", required=True, help="folder for the split netlist and the build plan")
    parser.add_argument("--min-cells", type=int, default=20000,
                        help="a module of this many cells or more is a block of its own")
    parser.add_argument("--min-repeat-cells", type=int, default=1000,
                        help="a module used more than once with this many cells or more is a block")
    args = parser.parse_args()

    # Read the modules and what each one instantiates
    print(f"[gate] reading {args.netlist}", flush=True)
    with open(args.netlist) as handle:
        text = handle.read()
    bodies = {match.group(1): match.group(0) for match in MODULE_RE.finditer(text)}
    del text
    if args.top not in bodies:
        print(f"[gate] {args.top} not found in {args.netlist}")
        return 1
    own_cells = {}
    children = {}
    for name, body in bodies.items():
        instances = INSTANCE_RE.findall(body)
        own_cells[name] = sum(1 for kind in instances if kind.endswith(CELL_SUFFIX))
        children[name] = collections.Counter(kind for kind in instances if kind in bodies)

    @functools.lru_cache(maxsize=None)
    def cells(name):
        return own_cells[name] + sum(count * cells(child) for child, count in children[name].items())

    # Count the instances of every module below the top
    uses = collections.Counter()

    def walk(name, count):
        uses[name] += count
        for child, number in children[name].items():
            walk(child, count * number)

    walk(args.top, 1)

    # Pick the large modules and the repeated ones
    blocks = set(name for name in uses if name != args.top and (
        cells(name) >= args.min_cells or (uses[name] > 1 and cells(name) >= args.min_repeat_cells)))

    # Gather the modules of each run, stopping at the blocks below it
    def run_modules(unit):
        modules = []
        inner_blocks = set()
        stack = [unit]
        while stack:
            name = stack.pop()
            if name in modules:
                continue
            modules.append(name)
            for child in children[name]:
                if child in blocks:
                    inner_blocks.add(child)
                else:
                    stack.append(child)
        return modules, sorted(inner_blocks)

    units = sorted(blocks) + [args.top]
    runs = {unit: run_modules(unit) for unit in units}

    # Order the blocks so that every block comes after the blocks it contains
    order = []

    def visit(unit):
        if unit in order:
            return
        for inner in runs[unit][1]:
            visit(inner)
        order.append(unit)

    visit(args.top)
    order.remove(args.top)

    # Write one netlist file for each run
    source_dir = os.path.join(args.dir, "src")
    os.makedirs(source_dir, exist_ok=True)
    changed = 0
    for unit in units:
        modules, _ = runs[unit]
        changed += write_if_changed(os.path.join(source_dir, unit + ".v"),
                                    "".join(bodies[name] for name in sorted(modules)))

    # Count the cells that each Verilator run elaborates, the blocks below it excluded
    @functools.lru_cache(maxsize=None)
    def elaborated(name):
        return own_cells[name] + sum(count * elaborated(child) for child, count in children[name].items()
                                     if child not in blocks)

    run_cells = {unit: elaborated(unit) for unit in units}

    # Write the plan that dv/gate/build_blocks.py follows
    plan = {
        "top": args.top,
        "order": order,
        "blocks": {unit: runs[unit][1] for unit in units},
        "cells": run_cells,
    }
    with open(os.path.join(args.dir, "plan.json"), "w") as handle:
        json.dump(plan, handle, indent=1)

    largest = max(units, key=lambda unit: run_cells[unit])
    print(f"[gate] {cells(args.top):,} cells, {len(blocks)} modules built apart, "
          f"{changed} netlist files changed")
    print(f"[gate] at most {run_cells[largest]:,} cells in one Verilator run ({largest})")
    return 0


if __name__ == "__main__":
    sys.exit(main())
