#!/usr/bin/env python3
"""Apply each mutant of the table to a copy of the repository and run its test."""

import argparse
import os
import shutil
import subprocess
import sys
import time

COPY = ["Makefile", "mk", "rtl", "dv", "syn"]


def load(path):
    rows = []
    with open(path) as table:
        for line in table:
            if line.strip() and not line.startswith("#"):
                rows.append(line.rstrip("\n").split("\t"))
    return rows


def apply(copy_root, path, number, old, new):
    target = os.path.join(copy_root, path)
    with open(target) as source:
        lines = source.read().split("\n")
    # Follow the line if edits above it have moved it, as long as its text
    # is still unique in the file
    index = int(number) - 1
    if index >= len(lines) or lines[index].strip() != old:
        matches = [i for i, text in enumerate(lines) if text.strip() == old]
        if len(matches) != 1:
            return False
        index = matches[0]
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + new
    with open(target, "w") as source:
        source.write("\n".join(lines))
    return True


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--waivers", default="dv/mutants/waivers.tsv")
    parser.add_argument("--known", default="dv/mutants/known_survivors.tsv")
    parser.add_argument("--work", default="build/mutants")
    parser.add_argument("--only", nargs="*", default=None, help="mutant ids to run")
    parser.add_argument("--timeout", type=int, default=1200)
    args = parser.parse_args()

    rows = load(args.table)
    waived = {row[0]: row[1] for row in load(args.waivers)} if os.path.exists(args.waivers) else {}
    known = {row[0]: row[1] for row in load(args.known)} if os.path.exists(args.known) else {}
    if len(waived) > 2:
        print(f"{len(waived)} waivers in {args.waivers}, at most two are allowed")
        return 1
    if args.only:
        rows = [row for row in rows if row[0] in args.only]
    results = []
    for ident, kind, path, number, old, new, test in rows:
        copy_root = os.path.join(args.work, ident)
        shutil.rmtree(copy_root, ignore_errors=True)
        os.makedirs(copy_root)
        for item in COPY:
            if os.path.isdir(item):
                shutil.copytree(item, os.path.join(copy_root, item),
                                ignore=shutil.ignore_patterns("__pycache__"))
            else:
                shutil.copy(item, copy_root)
        if not apply(copy_root, path, number, old, new):
            results.append((ident, "line gone"))
            print(f"{ident} {path}:{number}: line gone", flush=True)
            continue
        start = time.monotonic()
        try:
            proc = subprocess.run(["make", "--no-print-directory", f"test-{test}"],
                                  cwd=copy_root, capture_output=True, text=True,
                                  timeout=args.timeout)
            output = proc.stdout + proc.stderr
            if proc.returncode == 0:
                verdict = "survived"
            elif f"FAIL {test} (build)" in output:
                verdict = "build error"
            else:
                verdict = "killed"
        except subprocess.TimeoutExpired:
            verdict = "timeout"
        seconds = time.monotonic() - start
        results.append((ident, verdict))
        print(f"{ident} {kind} {path}:{number} test-{test}: {verdict} ({seconds:.0f} s)",
              flush=True)
        shutil.rmtree(copy_root, ignore_errors=True)

    killed = sum(1 for _, verdict in results if verdict == "killed")
    survived = [ident for ident, verdict in results
                if verdict == "survived" and ident not in waived and ident not in known]
    for ident, verdict in results:
        if verdict == "survived" and ident in waived:
            print(f"{ident} survived, waived as equivalent: {waived[ident]}")
        elif verdict == "survived" and ident in known:
            print(f"{ident} survived, known issue: {known[ident]}")
    other = [f"{ident} ({verdict})" for ident, verdict in results
             if verdict not in ("killed", "survived")]
    excused = [ident for ident, verdict in results
               if verdict == "survived" and (ident in waived or ident in known)]
    print(f"{killed} killed, {len(survived)} survived, {len(other)} not run, "
          f"{len(excused)} waived or known")
    if survived:
        print("survivors: " + " ".join(survived))
    if other:
        print("not run: " + " ".join(other))
    return 0 if not survived and not other else 1


if __name__ == "__main__":
    sys.exit(main())
