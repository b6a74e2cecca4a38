#!/usr/bin/env python3
"""Build the blocks of a split gate-level netlist as Verilator libraries."""

import argparse
import concurrent.futures
import json
import os
import resource
import subprocess
import sys
import threading
import time

LOCK = threading.Lock()


def run_step(command, log_path, limit_bytes):
    """Run one command under the memory limit and return its time and the peak of its largest process."""
    def limit():
        resource.setrlimit(resource.RLIMIT_AS, (limit_bytes, limit_bytes))

    start = time.time()
    with open(log_path, "a") as log:
        log.write("$ " + " ".join(command) + "\n")
        log.flush()
        process = subprocess.Popen(command, stdout=log, stderr=subprocess.STDOUT, preexec_fn=limit)
        _, status, usage = os.wait4(process.pid, 0)
    process.returncode = os.waitstatus_to_exitcode(status)
    return process.returncode, time.time() - start, usage.ru_maxrss * 1024


def up_to_date(stamp, inputs, commands):
    """A block is built when its stamp is newer than its inputs and holds the same commands."""
    if not os.path.exists(stamp):
        return False
    with open(stamp) as handle:
        if handle.read() != commands:
            return False
    date = os.path.getmtime(stamp)
    return all(os.path.getmtime(name) <= date for name in inputs)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--plan", required=True, help="plan.json written by dv/gate/hier_blocks.py")
    parser.add_argument("--obj", required=True, help="folder for the block libraries")
    parser.add_argument("--verilator", default="verilator")
    parser.add_argument("--vflags", default="", help="Verilator options of every block")
    parser.add_argument("--makeflags", default="", help="make variables of every block's C++ compile")
    parser.add_argument("--jobs", type=int, default=1, help="blocks built at once")
    parser.add_argument("--mem-gb", type=float, default=9.0,
                        help="memory of the whole build, each job's processes held below their share")
    parser.add_argument("--top-args", required=True, help="Verilator argument file to write for the top")
    parser.add_argument("sources", nargs="*", help="cell and macro models read by every block")
    args = parser.parse_args()

    with open(args.plan) as handle:
        plan = json.load(handle)
    source_dir = os.path.join(os.path.dirname(os.path.abspath(args.plan)), "src")
    obj = os.path.abspath(args.obj)
    limit_bytes = int(args.mem_gb * 2**30 / args.jobs)
    sources = [os.path.abspath(name) for name in args.sources]
    order = plan["order"]

    def library(block):
        return os.path.join(obj, block, f"lib{block}.a")

    def wrapper(block):
        return os.path.join(obj, block, f"{block}.sv")

    def stamp(block):
        return os.path.join(obj, block, "built")

    # Verilate and compile one block
    def build(block):
        folder = os.path.join(obj, block)
        source = os.path.join(source_dir, block + ".v")
        inner = plan["blocks"][block]
        verilate = [args.verilator, "--cc", "--lib-create", block, "--top-module", block,
                    "--prefix", "V" + block, "-Mdir", folder] + args.vflags.split() + \
            [wrapper(name) for name in inner] + [source] + sources
        compile_ = ["make", "-C", folder, "-f", f"V{block}.mk", f"lib{block}"] + args.makeflags.split()
        commands = " ".join(verilate) + "\n" + " ".join(compile_) + "\n"
        if up_to_date(stamp(block), [source] + sources + [stamp(name) for name in inner], commands):
            return block, []
        os.makedirs(folder, exist_ok=True)
        log_path = os.path.join(folder, "build.log")
        for name in (log_path, stamp(block), library(block)):
            if os.path.exists(name):
                os.remove(name)
        steps = []
        for step, command in (("verilate", verilate), ("compile", compile_)):
            code, seconds, peak = run_step(command, log_path, limit_bytes)
            steps.append((step, code, seconds, peak))
            with LOCK:
                print(f"[gate] {block}: {step} {'ok' if code == 0 else 'FAILED'} in {seconds:.0f} s, "
                      f"peak {peak / 2**30:.2f} GB ({plan['cells'][block]:,} cells)", flush=True)
            if code != 0:
                return block, steps
        with open(stamp(block), "w") as handle:
            handle.write(commands)
        return block, steps

    # Build every block after the blocks it contains
    done = set()
    failed = []
    figures = []
    pending = list(order)
    running = {}
    start = time.time()
    print(f"[gate] building {len(order)} blocks, {args.jobs} at a time, "
          f"each process held below {limit_bytes / 2**30:.1f} GB", flush=True)
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        while pending or running:
            while not failed and len(running) < args.jobs:
                ready = [block for block in pending if all(name in done for name in plan["blocks"][block])]
                if not ready:
                    break
                pending.remove(ready[0])
                running[pool.submit(build, ready[0])] = ready[0]
            if not running:
                break
            finished, _ = concurrent.futures.wait(running, return_when=concurrent.futures.FIRST_COMPLETED)
            for future in finished:
                block, steps = future.result()
                del running[future]
                figures += [(block, *step) for step in steps]
                if any(code != 0 for _, code, _, _ in steps):
                    failed.append(block)
                else:
                    done.add(block)

    # Record the time and peak of every step
    with open(os.path.join(obj, "blocks.tsv"), "a") as handle:
        for block, step, code, seconds, peak in figures:
            handle.write(f"{block}\t{plan['cells'][block]}\t{step}\t{code}\t{seconds:.0f}\t{peak / 2**30:.3f}\n")
    built = set(figure[0] for figure in figures) & done
    print(f"[gate] {len(built)} blocks built, {len(done - built)} up to date", flush=True)
    if figures:
        largest = max(figures, key=lambda figure: figure[4])
        print(f"[gate] {len(figures)} steps in {time.time() - start:.0f} s, largest process "
              f"{largest[4] / 2**30:.2f} GB ({largest[0]} {largest[1]})", flush=True)
    if failed:
        for block in failed:
            print(f"[gate] {block} failed, see {os.path.join(obj, block, 'build.log')}")
        return 1

    # List the top's wrappers and netlist, and the libraries with every user ahead of what it uses
    lines = [wrapper(name) for name in plan["blocks"][plan["top"]]]
    lines.append(os.path.join(source_dir, plan["top"] + ".v"))
    lines += [library(name) for name in reversed(order)]
    text = "\n".join(lines) + "\n"
    if not os.path.exists(args.top_args) or open(args.top_args).read() != text:
        with open(args.top_args, "w") as handle:
            handle.write(text)
    return 0


if __name__ == "__main__":
    sys.exit(main())
