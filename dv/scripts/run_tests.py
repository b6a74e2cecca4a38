#!/usr/bin/env python3
"""Test runner."""

import argparse
import fcntl
import os
import re
import signal
import subprocess
import sys
import threading
import time

# A step names a make target and may carry options after colons:
#   after=STEP[,STEP]  run only once these steps have passed
#   wait=STEP[,STEP]   run once these steps have ended, whatever their result
#   cores=N            cores the step keeps busy, passed to make as BUILD_JOBS=N
#   mem=G              peak memory of the step in GB
#   goal=NAME          make goal that the step belongs to, for the time of each goal
STEP_OPTION = re.compile(r"^(after|wait|cores|mem|goal)=(.+)$")


class Step:
    def __init__(self, spec):
        fields = spec.split(":")
        self.target = fields[0]
        self.name = step_name(self.target)
        self.after = []
        self.wait = []
        self.cores = 1
        self.mem = 1.0
        self.goal = None
        self.big_lock = None
        self.start = None
        self.end = None
        for field in fields[1:]:
            match = STEP_OPTION.match(field)
            if not match:
                raise SystemExit("run_tests.py: bad option '%s' in step '%s'" % (field, spec))
            key, value = match.groups()
            if key in ("after", "wait"):
                setattr(self, key, [step_name(name) for name in value.split(",") if name])
            elif key == "goal":
                self.goal = value
            elif key == "cores":
                self.cores = max(1, int(value))
            else:
                self.mem = float(value)
        self.status = None
        self.outcome = None


# An entry of the known failures, TEST KIND<=FIGURE, and the lines of a
# test's log that decide whether it failed on that alone
KNOWN_ENTRY = re.compile(r"^(\S+)\s+([A-Za-z][\w-]*)<=(\d+)$")
MISS_LINE = re.compile(r"^KNOWN-MISS (\S+) (-?\d+)(\s|$)")
ERROR_LINE = re.compile(r"^ERROR\b|%Error|%Fatal")
EXIT_LINE = re.compile(r"^FAIL (\S+) \(exit status (\d+)\)$")

# Exit status of a test whose only failures are misses
KNOWN_EXIT = 3


class Known:
    def __init__(self, name, kind, figure, reason):
        self.name = name
        self.kind = kind
        self.figure = figure
        self.reason = reason


def read_known(path):
    known = {}
    if not os.path.exists(path):
        return known
    with open(path) as listing:
        for line in listing:
            entry, _, reason = line.partition("#")
            entry = entry.strip()
            if not entry:
                continue
            reason = reason.strip() or "no reason given"
            match = KNOWN_ENTRY.match(entry)
            if match:
                name, kind, figure = match.groups()
                known[name] = Known(name, kind, int(figure), reason)
            else:
                # Listed without a failure it may end on, so any failure fails the run
                name = entry.split()[0]
                print("run_tests.py: %s names no failure as KIND<=FIGURE in %s" % (name, path), flush=True)
                known[name] = Known(name, None, None, reason)
    return known


def judge_known(entry, log_path):
    """Status and note of a listed test that failed"""
    if entry.kind is None:
        return "FAIL", "its entry in the known failures names no failure as KIND<=FIGURE"
    misses = []
    errors = []
    status = None
    with open(log_path, errors="replace") as log:
        for text in log:
            line = text.rstrip()
            miss = MISS_LINE.match(line)
            ended = EXIT_LINE.match(line)
            if miss:
                misses.append((miss.group(1), int(miss.group(2))))
            elif line.startswith("KNOWN-MISS"):
                errors.append(line)
            elif ERROR_LINE.search(line):
                errors.append(line)
            elif ended and ended.group(1) == entry.name:
                status = int(ended.group(2))

    problems = []
    if errors:
        problems.append("%d error line(s), the first '%s'" % (len(errors), errors[0]))
    if status is None:
        problems.append("no exit status of the test in its log")
    elif status != KNOWN_EXIT:
        problems.append("exit status %d, not %d of misses alone" % (status, KNOWN_EXIT))
    others = sorted(set(kind for kind, value in misses if kind != entry.kind))
    if others:
        problems.append("misses of kind %s, where the entry names %s" % (" ".join(others), entry.kind))
    values = [value for kind, value in misses if kind == entry.kind]
    if not values:
        problems.append("no %s miss printed" % entry.kind)
    elif max(values) > entry.figure:
        problems.append("%s %d above the listed %d" % (entry.kind, max(values), entry.figure))
    if problems:
        return "FAIL", "; ".join(problems)
    return "KNOWN", "known issue, %d %s miss(es), worst %d of %d allowed: %s" % (
        len(values), entry.kind, max(values), entry.figure, entry.reason)


def step_name(target):
    return target[len("test-"):] if target.startswith("test-") else target


# Process groups of the running steps, ended with the runner
RUNNING_GROUPS = set()


def end_steps(signum, frame):
    for group in list(RUNNING_GROUPS):
        try:
            os.killpg(group, signal.SIGKILL)
        except OSError:
            pass
    sys.exit(128 + signum)


def run_step(make, step, log_dir, timeout, echo, lock, big_lock):
    log_path = os.path.join(log_dir, step.name + ".log")
    start = time.monotonic()
    with open(log_path, "w") as log:
        # Start each step in its own process group so that a timeout can
        # end the simulator along with make.
        process = subprocess.Popen(
            make + ["--no-print-directory", step.target, "BUILD_JOBS=%d" % step.cores],
            stdout=subprocess.PIPE,
            stderr=subprocess.STDOUT,
            stdin=subprocess.DEVNULL,
            start_new_session=True,
            text=True,
            errors="replace",
        )
        RUNNING_GROUPS.add(process.pid)
        notes = []

        def copy_output():
            for text in process.stdout:
                log.write(text)
                if text.startswith("note: "):
                    notes.append(text[len("note: "):].strip())
                if echo:
                    with lock:
                        print("      %s | %s" % (step.name, text.rstrip()), flush=True)

        reader = threading.Thread(target=copy_output, daemon=True)
        reader.start()
        try:
            code = process.wait(timeout=timeout)
            note = "; ".join(notes)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            code = -1
            note = "timed out after %d s" % timeout
        finally:
            RUNNING_GROUPS.discard(process.pid)
            if big_lock:
                fcntl.flock(big_lock, fcntl.LOCK_UN)
        reader.join()
    return code, note, time.monotonic() - start, log_path


def tail(path, count):
    with open(path, errors="replace") as log:
        return log.readlines()[-count:]


def clock(seconds):
    return "%dm%04.1fs" % (seconds // 60, seconds % 60)


def main():
    parser = argparse.ArgumentParser(description="Run make targets as tests.")
    parser.add_argument("targets", nargs="*",
                        help="make targets, such as lint or test-prim_fifo, each with optional "
                        ":after=STEP, :cores=N and :mem=G")
    parser.add_argument("--make", default="make", help="make command")
    parser.add_argument("--log-dir", default="build/logs")
    parser.add_argument("--known", default="dv/tests/known_failing.txt")
    parser.add_argument("--timeout", type=int, default=3600, help="seconds per target")
    parser.add_argument("--jobs", type=int, default=0,
                        help="cores to keep busy, 0 for every core of this machine")
    parser.add_argument("--mem-gb", type=float, default=20.0,
                        help="memory that the running steps may take together")
    parser.add_argument("--verbose", action="store_true", help="show the output of each target")
    parser.add_argument("--lock", help="file to lock while a step above --lock-gb runs, on a shared machine")
    parser.add_argument("--lock-gb", type=float, default=4.0)
    args = parser.parse_args()

    os.makedirs(args.log_dir, exist_ok=True)
    signal.signal(signal.SIGTERM, end_steps)
    signal.signal(signal.SIGINT, end_steps)
    known = read_known(args.known)
    make = args.make.split()
    jobs = args.jobs or len(os.sched_getaffinity(0))
    steps = [Step(spec) for spec in args.targets]
    for step in steps:
        step.cores = min(step.cores, jobs)
    by_name = {step.name: step for step in steps}
    for step in steps:
        for name in step.after + step.wait:
            if name not in by_name:
                raise SystemExit("run_tests.py: step '%s' waits for unknown step '%s'"
                                 % (step.name, name))
    results = {"PASS": [], "FAIL": [], "KNOWN": []}
    lock = threading.Lock()
    wake = threading.Condition(lock)
    begin = time.monotonic()

    def report(step, outcome, status=None):
        code, note, seconds, log_path = outcome
        if status is None:
            if code == 0:
                status = "PASS"
                if step.name in known:
                    note = "listed as a known issue but passes" + ("; " + note if note else "")
            elif step.name in known and code > 0:
                status, detail = judge_known(known[step.name], log_path)
                note = detail + ("; " + note if note else "")
            else:
                status = "FAIL"
                note = note or "exit code %d" % code
        step.status = status
        results[status].append(step.name)

        line = "%-5s %-32s %7.1f s" % (status, step.name, seconds)
        print(line + ("  (%s)" % note if note else ""), flush=True)
        if status == "FAIL" and log_path and not args.verbose:
            for text in tail(log_path, 30):
                print("      | " + text.rstrip(), flush=True)

    def worker(step):
        try:
            outcome = run_step(make, step, args.log_dir, args.timeout, args.verbose, lock, step.big_lock)
        finally:
            if step.big_lock:
                step.big_lock.close()
        with wake:
            step.end = time.monotonic()
            report(step, outcome)
            running.remove(step)
            wake.notify()

    print("running %d steps on %d cores within %.0f GB, logs in %s"
          % (len(steps), jobs, args.mem_gb, args.log_dir), flush=True)

    # Start the steps in the order given, each once its waits have passed. A
    # step takes the cores it asked for or, when fewer are free, the free ones,
    # so that a long step is never overtaken by short ones queued behind it.
    # A step larger than the whole memory budget still runs, alone.
    pending = list(steps)
    running = []
    with wake:
        while pending or running:
            lock_waits = False
            for step in list(pending):
                waits = [by_name[name] for name in step.after]
                failed = [other.name for other in waits if other.status in ("FAIL", "KNOWN")]
                if failed:
                    pending.remove(step)
                    report(step, (1, "not run, %s failed" % " ".join(failed), 0.0, None), "FAIL")
                    continue
                if any(other.status is None for other in waits):
                    continue
                if any(by_name[name].status is None for name in step.wait):
                    continue
                free = jobs - sum(other.cores for other in running)
                mem = sum(other.mem for other in running)
                if free < 1 or (mem + step.mem > args.mem_gb and running):
                    break
                # A large step on a shared machine starts only once it holds
                # the lock, and the steps behind it go ahead meanwhile
                if args.lock and step.mem > args.lock_gb:
                    handle = open(args.lock, "a")
                    try:
                        fcntl.flock(handle, fcntl.LOCK_EX | fcntl.LOCK_NB)
                    except OSError:
                        handle.close()
                        lock_waits = True
                        continue
                    step.big_lock = handle
                step.cores = min(step.cores, free)
                step.start = time.monotonic()
                pending.remove(step)
                running.append(step)
                threading.Thread(target=worker, args=(step,), daemon=True).start()
            if pending or running:
                wake.wait(timeout=10 if lock_waits else None)

    # Summary
    if results["FAIL"]:
        print("failed: " + " ".join(results["FAIL"]))
    if results["KNOWN"]:
        print("known issues: " + " ".join(results["KNOWN"]))
    # Time of each goal, from the start of its first step to the end of its last
    goals = []
    for step in steps:
        if step.goal and step.goal not in goals:
            goals.append(step.goal)
    for goal in goals:
        ran = [step for step in steps if step.goal == goal and step.start is not None]
        if ran:
            span = max(step.end for step in ran) - min(step.start for step in ran)
            print("time of %-8s %s for %d steps" % (goal, clock(span), len(ran)))
        else:
            print("time of %-8s not run" % goal)
    print("wall time %s for %d steps" % (clock(time.monotonic() - begin), len(steps)))
    print("%d passed, %d failed" % (len(results["PASS"]), len(results["FAIL"])), flush=True)
    return 1 if results["FAIL"] else 0


if __name__ == "__main__":
    sys.exit(main())
