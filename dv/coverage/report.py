#!/usr/bin/env python3
"""Read merged Verilator coverage and check it against the target and the cover points."""

import argparse
import os
import re
import sys
from collections import defaultdict

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
HERE = os.path.join(ROOT, "dv", "coverage")
EXCLUSION_COLUMNS = ["file", "line", "kind", "text", "reason"]
POINT_COLUMNS = ["name", "case"]


class Failure(Exception):
    pass


def read_table(path, columns):
    if not os.path.exists(path):
        raise Failure("%s not found" % os.path.relpath(path, ROOT))
    rows = []
    header = None
    with open(path) as handle:
        for number, text in enumerate(handle, 1):
            text = text.rstrip("\n")
            if not text.strip() or text.startswith("#"):
                continue
            fields = text.split("\t")
            if header is None:
                if fields != columns:
                    raise Failure("%s: header must be %s" % (path, " ".join(columns)))
                header = fields
                continue
            if len(fields) != len(columns) or not all(field.strip() for field in fields):
                raise Failure("%s:%d: expected %d filled columns" % (path, number, len(columns)))
            row = dict(zip(columns, fields))
            row["number"] = number
            rows.append(row)
    return rows


def source_name(path):
    if os.path.isabs(path):
        path = os.path.relpath(path, ROOT)
    return os.path.normpath(path)


def parse_points(path):
    """Each record is C '<key>\\2<value>\\1...' <count>."""
    if not os.path.exists(path):
        raise Failure("coverage data %s not found" % path)
    points = []
    with open(path, encoding="utf-8", errors="replace") as handle:
        for number, text in enumerate(handle, 1):
            text = text.rstrip("\n")
            if not text or text.startswith("#"):
                continue
            if not text.startswith("C '") or "' " not in text:
                raise Failure("%s:%d: unparsed line" % (path, number))
            body, _, count = text[3:].rpartition("' ")
            try:
                value = int(count)
            except ValueError:
                raise Failure("%s:%d: unparsed count %r" % (path, number, count))
            fields = {}
            for item in body.split("\x01"):
                if not item:
                    continue
                key, mark, content = item.partition("\x02")
                if not mark:
                    raise Failure("%s:%d: unparsed field %r" % (path, number, item))
                fields[key] = content
            for key in ("f", "l", "t"):
                if key not in fields:
                    raise Failure("%s:%d: no field %s" % (path, number, key))
            fields["count"] = value
            points.append(fields)
    if not points:
        raise Failure("coverage data %s holds no points" % path)
    return points


def span(point):
    text = point.get("S", point["l"])
    lines = set()
    for part in text.split(","):
        low, _, high = part.partition("-")
        try:
            first = int(low)
            last = int(high) if high else first
        except ValueError:
            raise Failure("unparsed line span %r in %s" % (text, point["f"]))
        lines.update(range(first, last + 1))
    return lines


def check_inputs(folder, units, tests):
    missing = []
    for unit in units:
        path = os.path.join(folder, "unit", unit, "coverage.dat")
        if not os.path.exists(path) or os.path.getsize(path) == 0:
            missing.append(path)
    top = os.path.join(folder, "data")
    found = os.listdir(top) if os.path.isdir(top) else []
    if not any(name.endswith(".dat") for name in found):
        missing.append(os.path.join(top, "*.dat"))
    for test in tests:
        pattern = re.compile(re.escape(test) + r"_\d+\.dat$")
        if not any(pattern.match(name) and os.path.getsize(os.path.join(top, name)) > 0 for name in found):
            missing.append(os.path.join(top, test + "_*.dat"))
    if missing:
        raise Failure("coverage inputs missing: " + " ".join(missing))


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--data", required=True, help="merged coverage data")
    parser.add_argument("--inputs", help="folder of the unit and top-level data that was merged")
    parser.add_argument("--units", default="", help="unit tests whose data must be present")
    parser.add_argument("--tests", default="", help="top-level tests whose data must be present")
    parser.add_argument("--exclusions", default=os.path.join(HERE, "exclusions.tsv"))
    parser.add_argument("--points", default=os.path.join(HERE, "cover_points.tsv"))
    parser.add_argument("--target", type=float, default=90.0)
    parser.add_argument("--out", help="report file with the uncovered lines and branches")
    args = parser.parse_args()

    failures = []
    if args.inputs:
        check_inputs(args.inputs, args.units.split(), args.tests.split())
    points = parse_points(args.data)
    exclusions = read_table(args.exclusions, EXCLUSION_COLUMNS)
    required = read_table(args.points, POINT_COLUMNS)
    if not required:
        raise Failure("no cover points listed in %s" % os.path.relpath(args.points, ROOT))

    # line and branch points of the design, merged over instances and builds
    lines = defaultdict(lambda: defaultdict(int))
    branches = defaultdict(lambda: defaultdict(int))
    user = defaultdict(int)
    for point in points:
        name = source_name(point["f"])
        if point["t"] == "user":
            if name.startswith(os.path.join("dv", "coverage") + os.sep):
                user[point.get("o", "")] += point["count"]
            continue
        if not name.startswith("rtl" + os.sep):
            continue
        if point["t"] == "branch":
            key = (int(point["l"]), point.get("n", ""), point.get("o", ""))
            branches[name][key] += point["count"]
        elif point["t"] != "line":
            continue
        for line in span(point):
            lines[name][line] = max(lines[name][line], point["count"])

    raw = (sum(len(v) for v in lines.values()), sum(1 for v in lines.values() for c in v.values() if c),
           sum(len(v) for v in branches.values()), sum(1 for v in branches.values() for c in v.values() if c))

    # exclusions, each checked against its source line
    excluded_lines = defaultdict(set)
    excluded_branches = defaultdict(set)
    for row in exclusions:
        name = os.path.normpath(row["file"])
        try:
            number = int(row["line"])
        except ValueError:
            failures.append("exclusion at table line %d: line %r is no number" % (row["number"], row["line"]))
            continue
        path = os.path.join(ROOT, name)
        source = open(path).read().splitlines() if os.path.exists(path) else []
        if number > len(source) or source[number - 1].strip() != row["text"].strip():
            failures.append("exclusion %s:%d: the line no longer reads %r" % (name, number, row["text"]))
            continue
        if row["kind"] == "line":
            if number not in lines[name]:
                failures.append("exclusion %s:%d: no line point there" % (name, number))
            excluded_lines[name].add(number)
        elif row["kind"] == "branch":
            if not any(key[0] == number for key in branches[name]):
                failures.append("exclusion %s:%d: no branch point there" % (name, number))
            excluded_branches[name].add(number)
        else:
            failures.append("exclusion %s:%d: kind must be line or branch" % (name, number))

    report = []
    totals = [0, 0, 0, 0]
    uncovered = []
    report.append("%-28s %17s %17s" % ("file", "lines", "branches"))
    for name in sorted(set(lines) | set(branches)):
        kept_lines = {line: count for line, count in lines[name].items() if line not in excluded_lines[name]}
        kept_branches = {key: count for key, count in branches[name].items()
                         if key[0] not in excluded_branches[name]}
        line_hit = sum(1 for count in kept_lines.values() if count)
        branch_hit = sum(1 for count in kept_branches.values() if count)
        totals[0] += len(kept_lines)
        totals[1] += line_hit
        totals[2] += len(kept_branches)
        totals[3] += branch_hit
        report.append("%-28s %5d/%-5d %5.1f%% %5d/%-5d %5.1f%%" % (
            os.path.basename(name), line_hit, len(kept_lines), percent(line_hit, len(kept_lines)),
            branch_hit, len(kept_branches), percent(branch_hit, len(kept_branches))))
        missed_lines = sorted(line for line, count in kept_lines.items() if not count)
        missed_branches = sorted({"%d %s" % (key[0], key[2]) for key, count in kept_branches.items() if not count},
                                 key=lambda item: int(item.split()[0]))
        if missed_lines:
            uncovered.append("%s lines: %s" % (name, " ".join(str(line) for line in missed_lines)))
        if missed_branches:
            uncovered.append("%s branches: %s" % (name, ", ".join(missed_branches)))

    line_total = percent(totals[1], totals[0])
    branch_total = percent(totals[3], totals[2])
    report.append("%-28s %5d/%-5d %5.1f%% %5d/%-5d %5.1f%%" % (
        "total", totals[1], totals[0], line_total, totals[3], totals[2], branch_total))
    silent = sorted(name for name in os.listdir(os.path.join(ROOT, "rtl"))
                    if name.endswith(".sv") and os.path.join("rtl", name) not in set(lines) | set(branches))
    report.append("files without points: " + (" ".join(silent) or "none"))
    report.append("before exclusions: lines %.1f%% (%d/%d), branches %.1f%% (%d/%d), %d exclusions" % (
        percent(raw[1], raw[0]), raw[1], raw[0], percent(raw[3], raw[2]), raw[3], raw[2], len(exclusions)))
    if totals[0] == 0 or totals[2] == 0:
        failures.append("no line or branch points of the design in %s" % args.data)
    if line_total < args.target:
        failures.append("line coverage %.1f%% is below %.0f%%" % (line_total, args.target))
    if branch_total < args.target:
        failures.append("branch coverage %.1f%% is below %.0f%%" % (branch_total, args.target))

    # cover points of the test plan
    report.append("")
    report.append("cover points")
    listed = {row["name"] for row in required}
    for row in required:
        count = user.get(row["name"])
        if count is None:
            state = "missing"
            failures.append("cover point %s is not in the coverage data" % row["name"])
        elif count == 0:
            state = "not hit"
            failures.append("cover point %s was not hit (%s)" % (row["name"], row["case"]))
        else:
            state = "hit %d" % count
        report.append("  %-30s %-12s %s" % (row["name"], state, row["case"]))
    for name in sorted(set(user) - listed):
        failures.append("cover point %s is not listed in %s" % (name, os.path.relpath(args.points, ROOT)))

    if uncovered:
        report.append("")
        report.append("uncovered")
        report.extend("  " + item for item in uncovered)

    text = "\n".join(report) + "\n"
    if args.out:
        with open(args.out, "w") as handle:
            handle.write(text)
    print("\n".join(line for line in report if not line.startswith("  rtl")))
    for failure in failures:
        print("FAIL " + failure)
    print("coverage %s: lines %.1f%%, branches %.1f%%, cover points %d of %d hit" % (
        "failed" if failures else "passed", line_total, branch_total,
        sum(1 for row in required if user.get(row["name"], 0) > 0), len(required)))
    return 1 if failures else 0


if __name__ == "__main__":
    try:
        sys.exit(main())
    except Failure as error:
        print("FAIL " + str(error))
        sys.exit(1)
