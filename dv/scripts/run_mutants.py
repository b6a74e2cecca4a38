#!/usr/bin/env python3
"""Apply each mutant of the table to a copy of the repository and run its test."""

import argparse
import concurrent.futures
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


def copy_tree(copy_root):
    shutil.rmtree(copy_root, ignore_errors=True)
    os.makedirs(copy_root)
    for item in COPY:
        if os.path.isdir(item):
            shutil.copytree(item, os.path.join(copy_root, item),
                            ignore=shutil.ignore_patterns("__pycache__"))
        else:
            shutil.copy(item, copy_root)


def run_one(row, work, timeout, build_jobs, runtime):
    ident, kind, path, number, old, new, test = row
    copy_root = os.path.join(work, ident)
    verdict_path = os.path.join(work, ident + ".verdict")
    if os.path.exists(verdict_path):
        os.remove(verdict_path)
    copy_tree(copy_root)
    start = time.monotonic()
    if not apply(copy_root, path, number, old, new):
        shutil.rmtree(copy_root, ignore_errors=True)
        return "line gone", 0.0
    # Build in the copy's own folder. A BUILD_DIR given to the outer make
    # reaches this make through MAKEFLAGS, where every mutant would share it.
    command = ["make", "--no-print-directory", f"test-{test}", "BUILD_DIR=build"]
    if build_jobs:
        command.append(f"BUILD_JOBS={build_jobs}")
    if runtime:
        command.append(f"RUNTIME_DIR={os.path.abspath(runtime)}")
    try:
        proc = subprocess.run(command, cwd=copy_root, capture_output=True, text=True,
                              timeout=timeout, stdin=subprocess.DEVNULL)
        output = proc.stdout + proc.stderr
        with open(os.path.join(work, ident + ".log"), "w") as log:
            log.write(output)
        if proc.returncode == 0:
            verdict = "survived"
        elif f"FAIL {test} (build)" in output or "FAIL top (build)" in output:
            verdict = "build error"
        else:
            verdict = "killed"
    except subprocess.TimeoutExpired:
        verdict = "timeout"
    shutil.rmtree(copy_root, ignore_errors=True)
    return verdict, time.monotonic() - start


def excuse(ident, waived, known, proven):
    if ident in proven:
        return f"proven equivalent: {proven[ident]}"
    if ident in waived:
        return f"waived as equivalent: {waived[ident]}"
    if ident in known:
        return f"known issue: {known[ident]}"
    return None


def summarize(rows, verdicts, waived, known, proven):
    killed = [ident for ident, verdict in verdicts.items() if verdict == "killed"]
    survived = [ident for ident, verdict in verdicts.items()
                if verdict == "survived" and excuse(ident, waived, known, proven) is None]
    excused = [ident for ident, verdict in verdicts.items()
               if verdict == "survived" and excuse(ident, waived, known, proven) is not None]
    other = [f"{ident} ({verdict})" for ident, verdict in verdicts.items()
             if verdict not in ("killed", "survived")]
    missing = [row[0] for row in rows if row[0] not in verdicts]
    for ident in excused:
        print(f"{ident} survived, {excuse(ident, waived, known, proven)}")
    print(f"{len(killed)} killed, {len(survived)} survived, {len(other) + len(missing)} not run, "
          f"{len(excused)} proven, waived or known")
    if survived:
        print("survivors: " + " ".join(survived))
    if other or missing:
        print("not run: " + " ".join(other + [f"{ident} (no result)" for ident in missing]))
    return 0 if not survived and not other and not missing else 1


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--waivers", default="dv/mutants/waivers.tsv")
    parser.add_argument("--known", default="dv/mutants/known_survivors.tsv")
    parser.add_argument("--proven", default="dv/mutants/proven.tsv")
    parser.add_argument("--work", default="build/mutants")
    parser.add_argument("--only", nargs="*", default=None, help="mutant ids to run")
    parser.add_argument("--apply-to", default=None, metavar="FOLDER",
                        help="only write rtl/ with the one mutant of --only applied into FOLDER")
    parser.add_argument("--summary", action="store_true",
                        help="only summarize the verdicts that earlier runs left in --work")
    parser.add_argument("--jobs", type=int, default=1, help="mutants to run at once")
    parser.add_argument("--build-jobs", type=int, default=0,
                        help="compile jobs of each mutant's Verilator build")
    parser.add_argument("--runtime", default=None,
                        help="folder of the compiled Verilator run-time library to link")
    parser.add_argument("--timeout", type=int, default=1200)
    args = parser.parse_args()

    rows = load(args.table)
    waived = {row[0]: row[1] for row in load(args.waivers)} if os.path.exists(args.waivers) else {}
    known = {row[0]: row[1] for row in load(args.known)} if os.path.exists(args.known) else {}
    proven = {row[0]: row[1] for row in load(args.proven)} if os.path.exists(args.proven) else {}
    if len(waived) > 2:
        print(f"{len(waived)} waivers in {args.waivers}, at most two are allowed")
        return 1
    idents = {row[0] for row in rows}
    for ident in list(waived) + list(known) + list(proven):
        if ident not in idents:
            print(f"{ident} is excused but is not in {args.table}")
            return 1
    os.makedirs(args.work, exist_ok=True)

    # Summarize the verdict files of single-mutant runs
    if args.summary:
        verdicts = {}
        for row in rows:
            result = os.path.join(args.work, row[0] + ".verdict")
            if os.path.exists(result):
                with open(result) as verdict:
                    verdicts[row[0]] = verdict.read().strip()
        return summarize(rows, verdicts, waived, known, proven)

    if args.apply_to:
        chosen = [row for row in rows if args.only and row[0] in args.only]
        if len(chosen) != 1:
            print("--apply-to needs exactly one mutant in --only")
            return 1
        ident, _, path, number, old, new, _ = chosen[0]
        shutil.rmtree(os.path.join(args.apply_to, "rtl"), ignore_errors=True)
        shutil.copytree("rtl", os.path.join(args.apply_to, "rtl"))
        if not apply(args.apply_to, path, number, old, new):
            print(f"{ident} {path}:{number}: line gone")
            return 1
        print(f"{ident} applied to {args.apply_to}/{path}")
        return 0

    if args.only:
        unknown = [ident for ident in args.only if ident not in idents]
        if unknown:
            print("not in the table: " + " ".join(unknown))
            return 1
        rows = [row for row in rows if row[0] in args.only]

    verdicts = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        futures = {pool.submit(run_one, row, args.work, args.timeout, args.build_jobs,
                               args.runtime): row
                   for row in rows}
        for future in concurrent.futures.as_completed(futures):
            ident, kind, path, number, _, _, test = futures[future]
            verdict, seconds = future.result()
            verdicts[ident] = verdict
            with open(os.path.join(args.work, ident + ".verdict"), "w") as result:
                result.write(verdict + "\n")
            print(f"{ident} {kind} {path}:{number} test-{test}: {verdict} ({seconds:.0f} s)",
                  flush=True)
            if verdict == "survived" and ident in proven:
                print("note: survived, proven equivalent", flush=True)
            elif verdict == "survived" and ident in waived:
                print("note: survived, waived as equivalent", flush=True)
            elif verdict == "survived" and ident in known:
                print("note: survived, a known issue", flush=True)

    return summarize(rows, {row[0]: verdicts[row[0]] for row in rows}, waived, known, proven)


if __name__ == "__main__":
    sys.exit(main())
