#!/usr/bin/env python3
"""Coverage report of the RTL and the cover points."""

import argparse
import glob
import os
import re
import subprocess
import sys
from collections import defaultdict

HEADER = "# SystemC::Coverage-3"
POINT_LINE = re.compile(r"^C '(.*)' (\d+)$")
KINDS = ("line", "branch")


class ReportError(Exception):
    pass


def parse_point(text):
    fields = {}
    for item in text.split("\x01")[1:]:
        key, sep, value = item.partition("\x02")
        if not sep:
            raise ValueError("field without a value")
        fields[key] = value
    for key in ("f", "l", "page"):
        if key not in fields:
            raise ValueError("no '%s' field" % key)
    return fields


def read_coverage(path, root):
    """Return the points of one coverage file as (fields, count) pairs."""
    points = []
    with open(path, errors="replace") as data:
        first = data.readline().rstrip("\n")
        if first != HEADER:
            raise ReportError("%s: not a Verilator coverage file (first line '%s')" % (path, first[:40]))
        for number, line in enumerate(data, start=2):
            line = line.rstrip("\n")
            if not line or line.startswith("#"):
                continue
            match = POINT_LINE.match(line)
            if not match:
                raise ReportError("%s:%d: line not parsed" % (path, number))
            try:
                fields = parse_point(match.group(1))
            except ValueError as error:
                raise ReportError("%s:%d: point not parsed (%s)" % (path, number, error))
            fields["f"] = normalize(fields["f"], root)
            points.append((fields, int(match.group(2))))
    if not points:
        raise ReportError("%s: no coverage points" % path)
    return points


def normalize(name, root):
    if os.path.isabs(name):
        name = os.path.relpath(name, root)
    return os.path.normpath(name)


def kind_of(fields):
    return fields["page"].split("/")[0][len("v_"):]


def read_exclusions(path):
    """Return (file, text, kind, reason, line number) for each exclusion."""
    exclusions = []
    with open(path) as listing:
        for number, line in enumerate(listing, start=1):
            line = line.rstrip("\n")
            if not line.strip() or line.lstrip().startswith("#"):
                continue
            parts = [part.strip() for part in line.split(" | ")]
            if len(parts) != 4 or not all(parts):
                raise ReportError("%s:%d: expected 'file | line text | kind | reason'" % (path, number))
            name, text, kind, reason = parts
            if kind not in KINDS + ("all",):
                raise ReportError("%s:%d: kind '%s' is not line, branch or all" % (path, number, kind))
            exclusions.append((os.path.normpath(name), text, kind, reason, number))
    return exclusions


def cover_labels(path):
    """Labels of the cover properties of a checker file, in order."""
    labels = []
    with open(path) as source:
        text = source.read()
    for match in re.finditer(r"(\w+)\s*:\s*cover\s+property", text):
        labels.append(match.group(1))
    return labels


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser(description="Merge, annotate and check the coverage of a test run.")
    parser.add_argument("--coverage-tool", default="verilator_coverage")
    parser.add_argument("--build-dir", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--min", type=float, default=90.0)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--doc", required=True)
    parser.add_argument("--rtl", nargs="+", required=True)
    parser.add_argument("--cover", nargs="*", default=[])
    parser.add_argument("--tests", nargs="+", required=True, help="NAME=RUN_FOLDER of each test")
    args = parser.parse_args()

    root = os.getcwd()
    problems = []
    os.makedirs(args.out, exist_ok=True)

    # Find and read the coverage file of every test
    print("coverage: reading the coverage files of %d tests" % len(args.tests), flush=True)
    files = []
    per_test = {}
    for spec in args.tests:
        name, _, folder = spec.partition("=")
        found = sorted(glob.glob(os.path.join(args.build_dir, folder or name, "coverage.dat*")))
        if not found:
            problems.append("%s wrote no coverage file (looked in %s)" % (name, os.path.join(args.build_dir, folder)))
            continue
        per_test[name] = []
        for path in found:
            try:
                per_test[name].extend(read_coverage(path, root))
                files.append(path)
            except ReportError as error:
                problems.append(str(error))
    if not files:
        for problem in problems:
            print("coverage: FAIL %s" % problem)
        raise ReportError("no coverage file to merge")

    # Merge and annotate with verilator_coverage
    merged = os.path.join(args.out, "merged.dat")
    print("coverage: merging %d files into %s" % (len(files), merged), flush=True)
    subprocess.run([args.coverage_tool, "--write", merged] + files, check=True,
                   stdout=subprocess.DEVNULL)
    annotated = os.path.join(args.out, "annotated")
    tool = subprocess.run([args.coverage_tool, "--annotate", annotated, "--annotate-min", "1", merged],
                          check=True, capture_output=True, text=True)
    with open(os.path.join(args.out, "summary_tool.txt"), "w") as summary:
        summary.write(tool.stdout)
    points = read_coverage(merged, root)

    # Sum each point over the instances of its module
    sources = {normalize(name, root) for name in args.rtl}
    rtl_points = defaultdict(int)
    user_points = defaultdict(int)
    cover_files = {normalize(name, root) for name in args.cover}
    for fields, count in points:
        kind = kind_of(fields)
        if fields["f"] in sources and kind in KINDS:
            key = (fields["f"], int(fields["l"]), fields.get("n", ""), kind, fields.get("o", ""))
            rtl_points[key] += count
        elif fields["f"] in cover_files and kind == "user":
            user_points[(fields["f"], fields.get("o", ""))] += count

    # Apply the exclusions
    exclusions = read_exclusions(args.exclusions)
    lines_of = {}
    for name in sources:
        with open(name, errors="replace") as source:
            lines_of[name] = source.read().split("\n")
    excluded = {}
    used = defaultdict(int)
    for key in rtl_points:
        name, number, _, kind, _ = key
        text = lines_of[name][number - 1] if number - 1 < len(lines_of[name]) else ""
        for index, (ex_name, ex_text, ex_kind, _, _) in enumerate(exclusions):
            if ex_name == name and ex_text in text and ex_kind in (kind, "all"):
                excluded[key] = index
                used[index] += 1
                break
    for index, (ex_name, ex_text, _, _, number) in enumerate(exclusions):
        if not used[index]:
            problems.append("exclusion at %s:%d (%s, '%s') matches no point" % (args.exclusions, number, ex_name, ex_text))

    # Figures of each unit and the total
    table = defaultdict(lambda: {kind: [0, 0] for kind in KINDS})
    excluded_count = defaultdict(int)
    missed = defaultdict(list)
    for key, count in rtl_points.items():
        name, number, _, kind, comment = key
        if key in excluded:
            excluded_count[kind] += 1
            continue
        table[name][kind][1] += 1
        if count:
            table[name][kind][0] += 1
        else:
            missed[name].append((number, kind, comment))

    report = []
    report.append("%-28s %18s %18s" % ("unit", "lines", "branches"))
    total = {kind: [0, 0] for kind in KINDS}
    low_units = []
    for name in sorted(sources):
        row = table.get(name)
        if row is None:
            report.append("%-28s %18s %18s" % (os.path.basename(name), "no points", "no points"))
            continue
        cells = []
        for kind in KINDS:
            hit, count = row[kind]
            total[kind][0] += hit
            total[kind][1] += count
            cells.append("%6.1f%% %5d/%-5d" % (percent(hit, count), hit, count))
            if percent(hit, count) < args.min:
                low_units.append(os.path.basename(name))
        report.append("%-28s %18s %18s" % (os.path.basename(name), cells[0], cells[1]))
    report.append("%-28s %18s %18s" % ("total", *["%6.1f%% %5d/%-5d" % (percent(*total[kind]), *total[kind])
                                                  for kind in KINDS]))
    report.append("excluded: %d line and %d branch points by %d exclusions"
                  % (excluded_count["line"], excluded_count["branch"], len(exclusions)))
    for kind in KINDS:
        if percent(*total[kind]) < args.min:
            problems.append("%s coverage %.1f%% is below %.0f%%" % (kind, percent(*total[kind]), args.min))
    if low_units:
        report.append("units below %.0f%%: %s" % (args.min, " ".join(sorted(set(low_units)))))

    # Cover points, with the tests that hit each
    declared = []
    for name in sorted(cover_files):
        for label in cover_labels(name):
            declared.append((name, label))
    hits_by_test = defaultdict(list)
    for test, test_points in per_test.items():
        for fields, count in test_points:
            if count and fields["f"] in cover_files and kind_of(fields) == "user":
                key = (fields["f"], fields.get("o", ""))
                if test not in hits_by_test[key]:
                    hits_by_test[key].append(test)
    with open(args.doc) as doc:
        doc_text = doc.read()
    doc_labels = set(re.findall(r"``(c_\w+)``", doc_text))
    report.append("")
    report.append("%-40s %10s  %s" % ("cover point", "hits", "tests"))
    hit_points = 0
    for key in declared:
        name, label = key
        if key not in user_points:
            problems.append("cover point %s of %s is not in any coverage file" % (label, name))
            report.append("%-40s %10s" % (label, "not built"))
            continue
        count = user_points[key]
        tests = hits_by_test.get(key, [])
        report.append("%-40s %10d  %s" % (label, count, " ".join(tests[:6]) + (" ..." if len(tests) > 6 else "")))
        if count:
            hit_points += 1
        else:
            problems.append("cover point %s was never hit" % label)
        if label not in doc_labels:
            problems.append("cover point %s is missing from the table in %s" % (label, args.doc))
    for label in sorted(doc_labels - {label for _, label in declared}):
        problems.append("%s lists cover point %s, which no cover checker declares" % (args.doc, label))
    report.append("%d cover points, %d hit" % (len(declared), hit_points))

    # Lines and branches that no test reached
    with open(os.path.join(args.out, "missed.txt"), "w") as listing:
        for name in sorted(missed):
            for number, kind, comment in sorted(missed[name]):
                text = lines_of[name][number - 1].strip() if number - 1 < len(lines_of[name]) else ""
                listing.write("%s:%d %s %s  %s\n" % (name, number, kind, comment, text))

    with open(os.path.join(args.out, "report.txt"), "w") as output:
        output.write("\n".join(report) + "\n")
    print("\n".join(report))
    print("coverage: annotated sources in %s, points missed in %s"
          % (annotated, os.path.join(args.out, "missed.txt")))
    for problem in problems:
        print("coverage: FAIL %s" % problem)
    return 1 if problems else 0


if __name__ == "__main__":
    try:
        sys.exit(main())
    except ReportError as error:
        print("coverage: FAIL %s" % error)
        sys.exit(1)
    except (OSError, subprocess.CalledProcessError) as error:
        print("coverage: FAIL %s" % error)
        sys.exit(1)
