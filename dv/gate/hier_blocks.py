#!/usr/bin/env python3
"""Choose the modules of a gate-level netlist that Verilator builds apart."""

import argparse
import collections
import functools
import re
import sys

MODULE_RE = re.compile(r"^module (\S+?)\(.*?^endmodule\n", re.S | re.M)
INSTANCE_RE = re.compile(r"^\s+(\S+) (?:\\\S+|\S+)\s+\(", re.M)
CELL_SUFFIX = "_ASAP7_75t_R"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--netlist", required=True, help="hierarchical netlist of the top")
    parser.add_argument("--top", required=True, help="top module, never a block")
    parser.add_argument("--out", required=True, help="Verilator configuration file to write")
    parser.add_argument("--min-cells", type=int, default=20000,
                        help="a module of this many cells or more is a block of its own")
    parser.add_argument("--min-repeat-cells", type=int, default=1000,
                        help="a module used more than once with this many cells or more is a block")
    args = parser.parse_args()

    # Read the modules and what each one instantiates
    with open(args.netlist) as handle:
        text = handle.read()
    bodies = {match.group(1): match.group(0) for match in MODULE_RE.finditer(text)}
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
    blocks = sorted(name for name in uses if name != args.top and (
        cells(name) >= args.min_cells or (uses[name] > 1 and cells(name) >= args.min_repeat_cells)))
    with open(args.out, "w") as handle:
        handle.write("`verilator_config\n")
        for name in blocks:
            handle.write(f'hier_block -module "{name}"\n')
    # Cells that each Verilator run elaborates, the blocks below it excluded
    def run_cells(name):
        return own_cells[name] + sum(count * run_cells(child) for child, count in children[name].items()
                                     if child not in blocks)

    largest = max(run_cells(name) for name in blocks + [args.top])
    print(f"[gate] {cells(args.top):,} cells, {len(blocks)} modules built apart: {' '.join(blocks)}")
    print(f"[gate] at most {largest:,} cells in one Verilator run")
    return 0


if __name__ == "__main__":
    sys.exit(main())
