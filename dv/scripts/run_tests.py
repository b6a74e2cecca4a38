#!/usr/bin/env python3
"""Test runner."""

import argparse
import os
import signal
import subprocess
import sys
import threading
import time


def read_known(path):
    known = {}
    if not os.path.exists(path):
        return known
    with open(path) as listing:
        for line in listing:
            name, _, reason = line.partition("#")
            name = name.strip()
            if name:
                known[name] = reason.strip() or "no reason given"
    return known


def step_name(target):
    return target[len("test-"):] if target.startswith("test-") else target


def run_step(make, target, log_dir, timeout, echo):
    log_path = os.path.join(log_dir, step_name(target) + ".log")
    start = time.monotonic()
    with open(log_path, "w") as log:
        # Start each step in its own process group so that a timeout can
        # end the simulator along with make.
        process = subprocess.Popen(
            make + ["--no-print-directory", target],
            stdout=subprocess.PIPE,
            stderr=subprocess.STDOUT,
            stdin=subprocess.DEVNULL,
            start_new_session=True,
            text=True,
            errors="replace",
        )

        def copy_output():
            for text in process.stdout:
                log.write(text)
                if echo:
                    print("      | " + text.rstrip(), flush=True)

        reader = threading.Thread(target=copy_output, daemon=True)
        reader.start()
        try:
            code = process.wait(timeout=timeout)
            note = ""
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            code = -1
            note = "timed out after %d s" % timeout
        reader.join()
    return code, note, time.monotonic() - start, log_path


def tail(path, count):
    with open(path, errors="replace") as log:
        return log.readlines()[-count:]


def main():
    parser = argparse.ArgumentParser(description="Run make targets as tests.")
    parser.add_argument("targets", nargs="*", help="make targets, such as lint or test-prim_fifo")
    parser.add_argument("--make", default="make", help="make command")
    parser.add_argument("--log-dir", default="build/logs")
    parser.add_argument("--known", default="dv/tests/known_failing.txt")
    parser.add_argument("--timeout", type=int, default=3600, help="seconds per target")
    parser.add_argument("--verbose", action="store_true", help="show the output of each target")
    args = parser.parse_args()

    os.makedirs(args.log_dir, exist_ok=True)
    known = read_known(args.known)
    make = args.make.split()
    total = len(args.targets)
    results = {"PASS": [], "FAIL": [], "KNOWN": []}

    def report(target, outcome):
        name = step_name(target)
        code, note, seconds, log_path = outcome
        if code == 0:
            status = "PASS"
            if name in known:
                note = "listed as a known issue but passes"
        elif name in known:
            status = "KNOWN"
            note = note or "known issue: " + known[name]
        else:
            status = "FAIL"
            note = note or "exit code %d" % code
        results[status].append(name)

        line = "%-5s %-32s %7.1f s" % (status, name, seconds)
        print(line + ("  (%s)" % note if note else ""), flush=True)
        if status == "FAIL" and not args.verbose:
            for text in tail(log_path, 30):
                print("      | " + text.rstrip(), flush=True)

    print("running %d tests, logs in %s" % (total, args.log_dir), flush=True)
    for index, target in enumerate(args.targets, 1):
        print("[%d/%d] %s" % (index, total, step_name(target)), flush=True)
        report(target, run_step(make, target, args.log_dir, args.timeout, args.verbose))

    # Summary
    if results["FAIL"]:
        print("failed: " + " ".join(results["FAIL"]))
    if results["KNOWN"]:
        print("known issues: " + " ".join(results["KNOWN"]))
    print("%d passed, %d failed" % (len(results["PASS"]), len(results["FAIL"])), flush=True)
    return 1 if results["FAIL"] else 0


if __name__ == "__main__":
    sys.exit(main())
