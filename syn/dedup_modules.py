#!/usr/bin/env python3
"""Merge identical modules of an RTLIL design.

read_slang --keep-hierarchy writes one module per instance. Two instances of
the same Verilog module with the same parameters give modules that differ
only in their names, their attributes and the numbers of their internal
objects. This script merges such modules, bottom up, so that every distinct
leaf is synthesized once and instantiated where it is used.
"""

import argparse
import hashlib
import re
import sys
from collections import Counter, OrderedDict

MODULE_RE = re.compile(r"^module (\S+)$")
CELL_RE = re.compile(r"^(\s*cell )(\S+)( .*)$")


def base_name(name):
    # Strip the leading backslash and the instance path
    return name.lstrip("\\").split("$", 1)[0]


def read_modules(path):
    header = []
    modules = OrderedDict()
    prefixes = {}
    pending = []
    current = None
    body = None
    with open(path) as handle:
        for line in handle:
            line = line.rstrip("\n")
            match = MODULE_RE.match(line)
            if match:
                current = match.group(1)
                prefixes[current] = pending
                pending = []
                body = []
            elif current is not None and line == "end":
                modules[current] = body
                current = None
            elif current is not None:
                body.append(line)
            elif line.startswith("attribute "):
                pending.append(line)
            else:
                header.append(line)
    if current is not None:
        sys.exit(f"dedup: module {current} is not closed")
    return header, prefixes, modules


def children(body, names):
    used = set()
    for line in body:
        match = CELL_RE.match(line)
        if match and match.group(2) in names:
            used.add(match.group(2))
    return used


def fingerprint(body, canonical):
    # Submodule types are replaced by their merged names, and internal ($)
    # names are numbered in order of appearance.
    local = {}
    hasher = hashlib.sha256()
    for line in body:
        stripped = line.lstrip()
        words = stripped.split(" ")
        is_cell = words[0] == "cell"
        for index, word in enumerate(words):
            if is_cell and index == 1:
                words[index] = canonical.get(word, word)
                continue
            key = word.strip('"')
            if key.startswith("$") or key.startswith("\\\\$"):
                if key not in local:
                    local[key] = f"$n{len(local)}"
                words[index] = local[key]
        hasher.update(" ".join(words).encode())
        hasher.update(b"\n")
    return hasher.hexdigest()


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("input")
    parser.add_argument("output")
    parser.add_argument("--top", required=True)
    parser.add_argument("--map", help="write instance-module to merged-module map here")
    parser.add_argument("--units", help="write the instances of the top and their modules here")
    parser.add_argument("--tree", help="write each merged module and the modules it instantiates here")
    args = parser.parse_args()

    header, prefixes, modules = read_modules(args.input)
    names = set(modules)
    top = "\\" + args.top
    if top not in modules:
        sys.exit(f"dedup: top {args.top} not in {args.input}")
    uses = {name: children(body, names) for name, body in modules.items()}

    # Order the modules leaves first
    order = []
    state = {}

    def visit(name):
        stack = [(name, iter(sorted(uses[name])))]
        state[name] = 1
        while stack:
            node, pending = stack[-1]
            child = next(pending, None)
            if child is None:
                stack.pop()
                state[node] = 2
                order.append(node)
            elif child not in state:
                state[child] = 1
                stack.append((child, iter(sorted(uses[child]))))
            elif state[child] == 1:
                sys.exit(f"dedup: recursive instantiation of {child}")

    visit(top)

    # Merge modules with equal fingerprints
    canonical = {}
    by_print = {}
    for name in order:
        key = fingerprint(modules[name], canonical)
        canonical[name] = by_print.setdefault(key, name)

    # Name the merged modules after their Verilog module
    kept = [name for name in order if canonical[name] == name]
    variants = Counter(base_name(name) for name in kept if name != top)
    serial = Counter()
    new_name = {top: top}
    for name in kept:
        if name == top:
            continue
        base = base_name(name)
        if variants[base] == 1:
            new_name[name] = "\\" + base
        else:
            serial[base] += 1
            new_name[name] = f"\\{base}_v{serial[base]}"
    final = {name: new_name[canonical[name]] for name in order}

    # Write the merged design
    with open(args.output, "w") as out:
        for line in header:
            out.write(line + "\n")
        for name in kept:
            for line in prefixes[name]:
                out.write(line + "\n")
            out.write(f"module {final[name]}\n")
            for line in modules[name]:
                match = CELL_RE.match(line)
                if match and match.group(2) in final:
                    line = match.group(1) + final[match.group(2)] + match.group(3)
                out.write(line + "\n")
            out.write("end\n")

    if args.map:
        with open(args.map, "w") as out:
            for name in order:
                out.write(f"{name.lstrip(chr(92))} {final[name].lstrip(chr(92))}\n")

    if args.units:
        with open(args.units, "w") as out:
            for line in modules[top]:
                match = CELL_RE.match(line)
                if match and match.group(2) in final:
                    instance = match.group(3).strip().lstrip("\\")
                    out.write(f"{instance} {final[match.group(2)].lstrip(chr(92))}\n")

    if args.tree:
        with open(args.tree, "w") as out:
            for name in kept:
                used = Counter()
                for line in modules[name]:
                    match = CELL_RE.match(line)
                    if match and match.group(2) in final:
                        used[final[match.group(2)].lstrip(chr(92))] += 1
                row = [final[name].lstrip(chr(92))]
                row += [f"{child}:{count}" for child, count in sorted(used.items())]
                out.write(" ".join(row) + "\n")

    print(f"[synth] {len(order)} module instances merged into {len(kept)} modules")


if __name__ == "__main__":
    main()
