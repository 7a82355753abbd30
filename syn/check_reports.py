#!/usr/bin/env python3
"""Read the synthesis, layout, equivalence and gate-level reports of make pnr and judge them."""

import argparse
import os
import re
import sys

NUMBER = r"(-?\d+(?:\.\d+)?)"
CORNERS = ("WC", "BC")

SUMMARY = {
    "design": r"design\s+(\S+) \((\S+)\)",
    "cells": r"cells\s+(\d+)",
    "registers": r"registers\s+(\d+)",
    "area": r"area\s+" + NUMBER + r" um2",
    "slack": r"worst setup slack, SS 0\.63 V\s+" + NUMBER + r" ps \(.*\)",
    "estimate": r"worst setup slack, estimate\s+" + NUMBER + r" ps \(.*\)",
    "voted": r"voted cells\s+(\d+), every copy present and equal",
    "time": r"synthesis (\d+) s",
}

LAYOUT = {
    "title": r"layout of (\S+)",
    "setup WC": r"setup WC " + NUMBER,
    "setup BC": r"setup BC " + NUMBER,
    "hold WC": r"hold WC " + NUMBER,
    "hold BC": r"hold BC " + NUMBER,
    "undelayed": r"undelayed (\d+)",
    "unrouted": r"unrouted (\d+)",
    "drc": r"drc (\d+)",
    "cells": r"cells (\d+)",
    "macros": r"macros (\d+)",
    "area": r"area " + NUMBER,
    "time": r"layout (\d+) s",
}

EQUIVALENCE = {
    "verdict": r"(\S+) (synth|routed) netlist equal to the RTL",
}

GATES = {
    "result": r"(\S+) on the netlist from unknown state: (\d+) passed, (\d+) failed",
    "known": r"known outputs (\d+) passed, (\d+) failed",
    "cells": r"cell models (from Liberty, equal to the kit's in [1-9]\d* four-state checks|of the kit)",
    "time": r"gate-level test (\d+) s, (\d+) cycles, (\d+) cycles a minute",
}


class Problems:
    def __init__(self):
        self.lines = []

    def add(self, source, text):
        self.lines.append("%s: %s" % (source, text))


def read_sections(path, forms, problems):
    """Every line must match exactly one form, and every form must be seen once."""
    found = {}
    if not os.path.isfile(path):
        problems.add(path, "missing")
        return None
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            line = line.rstrip("\n")
            if not line.strip():
                continue
            matches = [(name, re.fullmatch(form, line)) for name, form in forms.items()]
            matches = [(name, match) for name, match in matches if match]
            if len(matches) != 1:
                problems.add("%s:%d" % (path, number), "unparsed line: %s" % line)
                continue
            name, match = matches[0]
            if name in found:
                problems.add("%s:%d" % (path, number), "section %s given twice" % name)
            found[name] = match.groups()
    for name in forms:
        if name not in found:
            problems.add(path, "section %s is missing" % name)
    return found


def value(sections, name, index=0):
    if sections is None or name not in sections:
        return None
    return sections[name][index]


def check_unit(build, unit, problems):
    folder = os.path.join(build, unit)
    summary = read_sections(os.path.join(folder, "reports", "summary.txt"), SUMMARY, problems)
    layout = read_sections(os.path.join(folder, "reports", "layout.txt"), LAYOUT, problems)
    verdict = read_sections(os.path.join(folder, "equiv", "routed", "verdict.txt"), EQUIVALENCE, problems)

    source = os.path.join(folder, "reports", "layout.txt")
    if layout is not None:
        if value(layout, "title") not in (None, unit):
            problems.add(source, "report of %s, not %s" % (value(layout, "title"), unit))
        for check in ("setup", "hold"):
            for corner in CORNERS:
                slack = value(layout, "%s %s" % (check, corner))
                if slack is not None and float(slack) < 0:
                    problems.add(source, "%s slack %s ps at %s" % (check, slack, corner))
        for count in ("undelayed", "unrouted", "drc"):
            found = value(layout, count)
            if found is not None and int(found) > 0:
                problems.add(source, "%s %s" % (count, found))
    if verdict is not None and value(verdict, "verdict") not in (None, unit):
        problems.add(os.path.join(folder, "equiv", "routed", "verdict.txt"),
                     "verdict of %s, not %s" % (value(verdict, "verdict"), unit))
    return summary, layout


def check_synthesis(build, top, problems):
    source = os.path.join(build, top, "reports", "summary.txt")
    summary = read_sections(source, SUMMARY, problems)
    for name, text in (("slack", "worst setup slack"), ("estimate", "estimated setup slack")):
        slack = value(summary, name)
        if slack is not None and float(slack) < 0:
            problems.add(source, "%s %s ps" % (text, slack))
    return summary


def check_top(build, top, problems):
    folder = os.path.join(build, top)
    summary = check_synthesis(build, top, problems)
    verdict_path = os.path.join(folder, "equiv", "synth", "verdict.txt")
    verdict = read_sections(verdict_path, EQUIVALENCE, problems)
    if verdict is not None and value(verdict, "verdict") not in (None, top):
        problems.add(verdict_path, "verdict of %s, not %s" % (value(verdict, "verdict"), top))
    gates_path = os.path.join(folder, "gates", "result.txt")
    gates = read_sections(gates_path, GATES, problems)
    if gates is not None and value(gates, "result") is not None:
        passed, failed = int(value(gates, "result", 1)), int(value(gates, "result", 2))
        if failed > 0 or passed == 0:
            problems.add(gates_path, "%d passed, %d failed" % (passed, failed))
    if gates is not None and value(gates, "known") is not None:
        passed, failed = int(value(gates, "known", 0)), int(value(gates, "known", 1))
        if failed > 0 or passed == 0:
            problems.add(gates_path, "known outputs %d passed, %d failed" % (passed, failed))
    return summary, gates


def build_name(file_list):
    if file_list is None:
        return "?"
    match = re.fullmatch(r"(?:.*/)?build_(\w+)\.f", file_list)
    return match.group(1) if match else file_list


def shown(figure, digits=None):
    if figure is None:
        return "?"
    if digits is None:
        return figure
    return "%.*f" % (digits, float(figure))


def table(rows):
    heads = ["Unit", "Build", "Cells", "Area (um2)", "Setup WC (ps)", "Setup BC (ps)", "Hold WC (ps)",
             "Hold BC (ps)"]
    lines = ["| " + " | ".join(heads) + " |", "|" + "---|" * len(heads)]
    for unit, summary, layout in rows:
        lines.append("| " + " | ".join([
            unit,
            build_name(value(summary, "design", 1)),
            shown(value(layout, "cells")),
            shown(value(layout, "area"), 0),
            shown(value(layout, "setup WC")),
            shown(value(layout, "setup BC")),
            shown(value(layout, "hold WC")),
            shown(value(layout, "hold BC")),
        ]) + " |")
    return "\n".join(lines)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", required=True, help="folder of the designs' results")
    parser.add_argument("--top", help="full design, synthesized and simulated but not laid out")
    parser.add_argument("--synthesis-only", action="store_true",
                        help="judge the top's synthesis summary alone, as make synth does")
    parser.add_argument("--table", help="file for the units' figures as a Markdown table")
    parser.add_argument("units", nargs="*")
    args = parser.parse_args()
    if not args.top and not args.units:
        parser.error("name the top, a unit or both")
    if args.synthesis_only and (args.units or not args.top):
        parser.error("--synthesis-only takes the top and no unit")

    problems = Problems()
    rows = [(unit, *check_unit(args.build, unit, problems)) for unit in args.units]
    text = table(rows) if rows else ""
    if args.synthesis_only:
        summary = check_synthesis(args.build, args.top, problems)
        text = "%s: %s cells, worst setup slack %s ps, estimate %s ps" % (
            args.top, shown(value(summary, "cells")), shown(value(summary, "slack")),
            shown(value(summary, "estimate")))
    elif args.top:
        summary, gates = check_top(args.build, args.top, problems)
        text += "\n\n%s: %s cells, %s um2, setup slack estimate %s ps, gate-level %s" % (
            args.top, shown(value(summary, "cells")), shown(value(summary, "area"), 0),
            shown(value(summary, "estimate")), shown(value(gates, "result", 1)) + " passed")
    print(text.strip())
    if args.table:
        with open(args.table, "w") as handle:
            handle.write(text.strip() + "\n")
    for line in problems.lines:
        print("check_reports: %s" % line, file=sys.stderr)
    print("reports %s: %d problems" % ("fail" if problems.lines else "pass", len(problems.lines)))
    return 1 if problems.lines else 0


if __name__ == "__main__":
    sys.exit(main())
