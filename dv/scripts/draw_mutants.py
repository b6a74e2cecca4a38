#!/usr/bin/env python3
"""Draw one-line RTL mutants into the committed mutant table."""

import argparse
import os
import re
import subprocess
import sys

# Fault operators, tried in this order on a drawn line
OPERATORS = [
    ("==", "!="),
    ("!=", "=="),
    ("&&", "||"),
    ("||", "&&"),
    (">=", ">"),
    ("<=", "<"),
    (" + 1", " - 1"),
    (" - 1", " + 1"),
    ("1'b1", "1'b0"),
    ("1'b0", "1'b1"),
    (" & ", " | "),
    (" | ", " & "),
    ("!", ""),
]

# Files whose logic is control rather than arithmetic
CONTROL_FILES = {
    "hmd_axil.v", "hmd_regs.v", "hmd_queue.v", "hmd_push_check.v", "hmd_seq.v",
    "hmd_stats.v", "hmd_ingest.v", "hmd_ingest_port.v", "hmd_ingest_order.v",
    "hmd_ce_gate.v", "hmd_sample_buf.v", "hmd_wbuf.v", "hmd_egress.v", "hmd_chol_ctrl.v",
    "hmd_chol_head.v", "hmd_fifo.v", "hmd_skid.v", "hmd_chol_sched.v", "hmd_apply_issue.v",
    "hmd_apply_reserve.v", "hmd_apply_release.v", "hmd_apply_record.v",
    "hmd_apply_pace.v", "hmd_apply_credit.v",
    "hmd_kbest.v", "hmd_kbest_rec.v",
}

# The target of a non-blocking assignment, kept out of reach of the "<=" operator,
# with the label of a case item ahead of it (2'b10:)
ASSIGN_TARGET = re.compile(r"^\s*[\w\[\]\.:+*\-()' ]+<=")

HEADER = ("# Deliberate test bugs. Each row is a one-line fault that make mutants\n"
          "# applies to a copy of the repository, never to the product, and then\n"
          "# runs the named test, which must fail for the fault to count as killed.\n"
          "# id\tkind\tfile\tline\told\tnew\ttest\n")


def is_candidate(text):
    code = text.split("//")[0]
    if not code.strip() or code.lstrip().startswith(("`", "input", "output", "parameter",
                                                     "localparam", "module", "wire", "reg",
                                                     "integer", "genvar")):
        return False
    # Loop headers, replication counts and lint sinks give no meaningful fault
    if "for (" in code or "{(" in code or "unused" in code:
        return False
    return any(old in mutable_part(code) for old, _ in OPERATORS)


def mutable_part(code):
    return ASSIGN_TARGET.sub("", code)


def mutate(text):
    code, sep, comment = text.partition("//")
    head = ASSIGN_TARGET.match(code)
    prefix = head.group(0) if head else ""
    body = code[len(prefix):]
    for old, new in OPERATORS:
        if old in body:
            return prefix + body.replace(old, new, 1) + sep + comment
    return None


def draw(lines, count, seed):
    # Feed shuf a keyed stream rather than a repeated seed, which draws nearly
    # the same early lines of the pool whatever the seed
    stream = f"openssl enc -aes-256-ctr -pass pass:{seed} -nosalt </dev/zero 2>/dev/null"
    proc = subprocess.run(
        ["bash", "-c", f"shuf -n {count} --random-source=<({stream})"],
        input="\n".join(lines) + "\n", capture_output=True, text=True, check=True)
    return [row for row in proc.stdout.splitlines() if row]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--tests", default="dv/mutants/unit_tests.tsv",
                        help="file to test map, one 'file<TAB>test' a line")
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--seed", type=int, default=2026)
    parser.add_argument("--files", nargs="*",
                        help="draw only from these RTL files, for a unit added after the first draw")
    args = parser.parse_args()

    tests = {}
    with open(args.tests) as mapping:
        for line in mapping:
            if line.strip() and not line.startswith("#"):
                name, test = line.split()
                tests[name] = test

    existing = []
    if os.path.exists(args.table):
        with open(args.table) as table:
            existing = [row.rstrip("\n").split("\t") for row in table
                        if row.strip() and not row.startswith("#")]
    taken = {(row[2], row[3]) for row in existing}

    pools = {"control": [], "datapath": []}
    for name in sorted(tests):
        if args.files and name not in args.files:
            continue
        path = os.path.join("rtl", name)
        with open(path) as source:
            for number, text in enumerate(source, 1):
                if is_candidate(text) and (path, str(number)) not in taken:
                    kind = "control" if name in CONTROL_FILES else "datapath"
                    pools[kind].append(f"{path}:{number}")

    rows = list(existing)
    # Number after the highest id, because rows whose line is gone leave the table
    next_id = max((int(row[0][1:]) for row in existing), default=0) + 1
    for kind in ("control", "datapath"):
        for pick in draw(pools[kind], args.count // 2, args.seed):
            path, number = pick.rsplit(":", 1)
            with open(path) as source:
                text = source.read().splitlines()[int(number) - 1]
            mutated = mutate(text)
            rows.append([f"M{next_id:02d}", kind, path, number, text.strip(),
                         mutated.strip(), tests[os.path.basename(path)]])
            next_id += 1
            print(f"drew {rows[-1][0]} {kind} {path}:{number}")

    with open(args.table, "w") as table:
        table.write(HEADER)
        for row in rows:
            table.write("\t".join(row) + "\n")
    print(f"{len(rows)} rows in {args.table}")


if __name__ == "__main__":
    sys.exit(main())
