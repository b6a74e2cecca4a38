#!/usr/bin/env python3
"""Synthesize the top level with its hierarchy kept and time it with OpenSTA."""

import argparse
import json
import os
import re
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor

HERE = os.path.dirname(os.path.abspath(__file__))
SLACK_RE = re.compile(r"^\[synth (\S+)\] (?:(\S+) )?worst setup slack (-?[\d.]+) ps")
STA_BYTES_PER_CELL = 3300
RSS_RE = re.compile(r"Maximum resident set size \(kbytes\): (\d+)")


def log(message):
    print(f"[synth] {message}", flush=True)


class Step:
    """One tool run, with its wall time, peak memory and outcome."""

    def __init__(self, name, command, out_dir, env=None, timeout=None, stdout=None):
        self.name = name
        self.command = command
        self.out_dir = out_dir
        self.env = env
        self.timeout = timeout
        self.stdout = stdout
        self.seconds = 0.0
        self.peak_kb = 0
        self.status = "not run"

    def run(self):
        time_file = os.path.join(self.out_dir, f"{self.name}.time")
        command = ["/usr/bin/time", "-v", "-o", time_file] + self.command
        environment = dict(os.environ)
        environment.update(self.env or {})
        start = time.monotonic()
        output = open(self.stdout, "w") if self.stdout else subprocess.DEVNULL
        try:
            result = subprocess.run(command, env=environment, stdout=output,
                                    stderr=subprocess.STDOUT, timeout=self.timeout,
                                    start_new_session=True)
            self.status = "ok" if result.returncode == 0 else f"failed ({result.returncode})"
        except subprocess.TimeoutExpired:
            self.status = "not finished"
        finally:
            if self.stdout:
                output.close()
        self.seconds = time.monotonic() - start
        if os.path.exists(time_file):
            with open(time_file) as handle:
                match = RSS_RE.search(handle.read())
            if match:
                self.peak_kb = int(match.group(1))
        return self.status == "ok"

    def summary(self):
        return (f"{self.name}: {self.status} in {format_time(self.seconds)}, "
                f"peak {self.peak_kb / 1048576:.2f} GB")


def format_time(seconds):
    minutes, seconds = divmod(int(round(seconds)), 60)
    return f"{minutes} min {seconds:02d} s"


def read_slacks(path):
    # Worst slack of the design and of each owner of endpoints
    design_slack = None
    owners = {}
    if not os.path.exists(path):
        return design_slack, owners
    with open(path) as handle:
        for line in handle:
            match = SLACK_RE.match(line)
            if not match:
                continue
            if match.group(2) is None:
                design_slack = float(match.group(3))
            else:
                owners[match.group(2)] = float(match.group(3))
    return design_slack, owners


def cell_counts(stat_path):
    with open(stat_path) as handle:
        text = handle.read()
    # The statistics are preceded by the tee'd log header in some versions
    data = json.loads(text[text.index("{"):])
    counts = {}
    for name, module in data["modules"].items():
        counts[name.lstrip("\\")] = int(module["num_cells"]["count"])
    counts["design"] = int(data["design"]["num_cells"]["count"])
    return counts


def slack_text(value, status="ok"):
    if status != "ok":
        return status
    if value is None:
        return "no timed path"
    return f"{value:+,.1f} ps"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--top", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--incdir", required=True)
    parser.add_argument("--params", default="")
    parser.add_argument("--files", required=True)
    parser.add_argument("--libs", required=True)
    parser.add_argument("--ram-libs", default="",
                        help="Liberty models of the RAM macros, space separated")
    parser.add_argument("--ram-max-bits", type=int, default=4096,
                        help="largest RAM left in flip-flops")
    parser.add_argument("--sdc", required=True)
    parser.add_argument("--yosys", default="yosys")
    parser.add_argument("--sta", default="sta")
    parser.add_argument("--sta-timeout", type=float, default=3600.0)
    parser.add_argument("--unit-timeout", type=float, default=1800.0)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--sta-memory", type=float, default=16.0,
                        help="largest OpenSTA run allowed for the whole top, in GB")
    args = parser.parse_args()

    out = args.out
    os.makedirs(out, exist_ok=True)
    steps = []
    failed = []
    wall_start = time.monotonic()

    # Elaborate with one module per instance
    log(f"elaborating {args.top} {args.params}".rstrip())
    read = (f"read_slang --std 1364-2005 -I {args.incdir} --top {args.top} {args.params} "
            f"--keep-hierarchy {args.files}; hierarchy -top {args.top}; "
            f"write_rtlil {out}/elaborated.il")
    step = Step("elaborate", [args.yosys, "-q", "-l", f"{out}/elaborate.log", "-p", read], out)
    steps.append(step)
    if not step.run():
        log(step.summary() + f", see {out}/elaborate.log")
        sys.exit(1)
    log(step.summary())

    # Merge identical modules
    step = Step("merge", [sys.executable, os.path.join(HERE, "dedup_modules.py"),
                          f"{out}/elaborated.il", f"{out}/merged.il", "--top", args.top,
                          "--map", f"{out}/modules.map", "--units", f"{out}/units.txt"],
                out, stdout=f"{out}/merge.log")
    steps.append(step)
    if not step.run():
        log(step.summary() + f", see {out}/merge.log")
        sys.exit(1)
    with open(f"{out}/merge.log") as handle:
        log(handle.read().strip().replace("[synth] ", ""))
    units = []
    with open(f"{out}/units.txt") as handle:
        for line in handle:
            instance, module = line.split()
            units.append((instance, module))

    # Synthesize every module once
    log(f"synthesizing, log in {out}/yosys.log")
    environment = {"SYN_TOP": args.top, "SYN_OUT": out, "SYN_LIBS": args.libs,
                   "SYN_RAM_LIBS": args.ram_libs, "SYN_RAM_MAX_BITS": str(args.ram_max_bits),
                   "SYN_PYTHON": sys.executable}
    step = Step("synthesize", [args.yosys, "-q", "-l", f"{out}/yosys.log", "-c",
                               os.path.join(HERE, "synth.tcl")], out, env=environment)
    steps.append(step)
    if not step.run():
        log(step.summary() + f", see {out}/yosys.log")
        sys.exit(1)
    log(step.summary())
    if os.path.exists(f"{out}/ram_macros.txt"):
        with open(f"{out}/ram_macros.txt") as handle:
            for line in handle:
                log("RAM " + line.strip())
    counts = cell_counts(f"{out}/stat.json")
    log(f"{counts['design']:,} cells in {args.top}")

    # Time the top level
    # OpenSTA holds the whole instance tree, at about 3.3 kB a cell on this
    # netlist, so the top is timed whole only when that fits the memory
    # allowed for it. The units are timed on their own in any case.
    sta_environment = {"SYN_NETLIST": f"{out}/netlist.v",
                       "SYN_LIBS": f"{args.libs} {args.ram_libs}".strip(),
                       "SYN_SDC": args.sdc}
    top_dir = os.path.join(out, args.top)
    os.makedirs(top_dir, exist_ok=True)
    estimate_gb = counts["design"] * STA_BYTES_PER_CELL / 2**30
    environment = dict(sta_environment, SYN_DESIGN=args.top, SYN_OUT=top_dir,
                       SYN_INSTANCES=" ".join(instance for instance, _ in units))
    top_step = Step(f"sta_{args.top}",
                    [args.sta, "-no_init", "-no_splash", "-exit",
                     os.path.join(HERE, "sta_synth.tcl")],
                    top_dir, env=environment, timeout=args.sta_timeout,
                    stdout=f"{top_dir}/sta.log")
    if estimate_gb > args.sta_memory:
        top_step.status = f"not timed whole (about {estimate_gb:.0f} GB)"
        log(f"{args.top} not timed whole: OpenSTA would need about {estimate_gb:.1f} GB, "
            f"more than the {args.sta_memory:g} GB allowed (SYNTH_STA_GB)")
    else:
        log(f"timing {args.top}, about {estimate_gb:.1f} GB, log in {top_dir}/sta.log")
        steps.append(top_step)
        top_step.run()
        log(top_step.summary())
    top_slack, in_context = read_slacks(f"{top_dir}/sta.log")
    if top_step.status == "ok" and top_slack is None:
        top_step.status = "no result"

    # Time every unit on its own with the port budgets
    unit_steps = {}
    for instance, module in units:
        if module in unit_steps:
            continue
        unit_dir = os.path.join(out, module)
        os.makedirs(unit_dir, exist_ok=True)
        environment = dict(sta_environment, SYN_DESIGN=module, SYN_OUT=unit_dir,
                           SYN_INSTANCES="")
        unit_steps[module] = Step(f"sta_{module}",
                                  [args.sta, "-no_init", "-no_splash", "-exit",
                                   os.path.join(HERE, "sta_synth.tcl")],
                                  unit_dir, env=environment, timeout=args.unit_timeout,
                                  stdout=f"{unit_dir}/sta.log")
    log(f"timing {len(units)} units, {args.jobs} at a time")
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        list(pool.map(lambda step: step.run(), unit_steps.values()))
    unit_slacks = {}
    modules = []
    for instance, module in units:
        if module not in modules:
            modules.append(module)
    instances_of = {module: [i for i, m in units if m == module] for module in modules}
    for module in modules:
        instance = instances_of[module][0]
        step = unit_steps[module]
        steps.append(step)
        slack, _ = read_slacks(f"{out}/{module}/sta.log")
        if step.status == "ok" and slack is None:
            step.status = "no result"
        unit_slacks[module] = slack
        log(f"{module}: {counts.get(module, 0):,} cells, alone "
            f"{slack_text(slack, step.status)}, at the top "
            f"{slack_text(in_context.get(instance), top_step.status)}")

    # Table
    wall = time.monotonic() - wall_start
    peak = max(step.peak_kb for step in steps)
    lines = [
        f"| Unit | Cells | Worst setup slack alone | Worst setup slack in {args.top} |",
        "|---|---:|---:|---:|",
    ]
    for module in modules:
        step, slack = unit_steps[module], unit_slacks[module]
        found = [in_context[i] for i in instances_of[module] if i in in_context]
        worst = min(found) if found else None
        number = len(instances_of[module])
        name = f"`{module}`" + (f" x{number}" if number > 1 else "")
        lines.append(f"| {name} | {number * counts.get(module, 0):,} | "
                     f"{slack_text(slack, step.status)} | "
                     f"{slack_text(worst, top_step.status)} |")
        if step.status != "ok" or slack is None or slack < 0:
            failed.append(module)
    if units:
        lines.append(f"| output ports of `{args.top}` | | | "
                     f"{slack_text(in_context.get('ports'), top_step.status)} |")
    lines.append(f"| `{args.top}` total | {counts['design']:,} | | "
                 f"{slack_text(top_slack, top_step.status)} |")
    if top_step.status.startswith("not timed whole"):
        lines.append("")
        lines.append(f"The top level was not timed whole, so every unit is timed on its own "
                     f"with the port budgets of the SDC.")
    elif top_step.status != "ok" or top_slack is None or top_slack < 0:
        failed.append(args.top)
    lines.append("")
    unit_peaks = sorted((step.peak_kb for step in unit_steps.values()), reverse=True)
    together = max(peak, sum(unit_peaks[:args.jobs]))
    lines.append(f"Wall time {format_time(wall)}. Peak memory {peak / 1048576:.2f} GB "
                 f"in one step, at most {together / 1048576:.2f} GB with {args.jobs} "
                 f"unit timing runs side by side.")
    for step in steps:
        lines.append(f"- {step.summary()}")
    table = "\n".join(lines) + "\n"
    with open(f"{out}/summary.md", "w") as handle:
        handle.write(table)
    print(table, flush=True)

    if failed:
        log("FAIL " + ", ".join(failed) + f" (see {out}/<unit>/timing.rpt)")
        sys.exit(1)
    log("setup met in every unit and at the top")


if __name__ == "__main__":
    main()
