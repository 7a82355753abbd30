#!/usr/bin/env python3
"""Count the flops of every copy of every voted cell in a hierarchical gate netlist."""

import argparse
import gzip
import re
import sys

COPY_NAMES = ("u_copy0", "u_copy1", "u_copy2")
SYNC_NAMES = ("u_sync0", "u_sync1", "u_sync2")
DECLARATIONS = {"input", "output", "inout", "wire", "reg", "logic", "tri", "supply0", "supply1",
                "assign", "parameter", "localparam", "integer", "genvar", "specify", "defparam"}

TOKEN = re.compile(r"""
    (?P<space>\s+)
  | (?P<comment>//[^\n]*|/\*.*?\*/)
  | (?P<attribute>\(\*.*?\*\))
  | (?P<escaped>\\\S+)
  | (?P<string>"(?:[^"\\]|\\.)*")
  | (?P<number>\d*'[sS]?[bodhBODH][0-9a-fA-FxXzZ_?]+|\d+(?:\.\d+)?)
  | (?P<name>\$?[A-Za-z_][A-Za-z0-9_$]*)
  | (?P<symbol>[()\[\]{},;:.#=+\-*/?~&|^!<>@'])
""", re.VERBOSE | re.DOTALL)


class ParseError(Exception):
    pass


def tokens(text, source):
    position = 0
    line = 1
    while position < len(text):
        match = TOKEN.match(text, position)
        if not match:
            raise ParseError("%s:%d: cannot read %r" % (source, line, text[position:position + 20]))
        kind = match.lastgroup
        value = match.group(kind)
        if kind == "escaped":
            yield value[1:], line
        elif kind not in ("space", "comment", "attribute"):
            yield value, line
        line += value.count("\n")
        position = match.end()


def statements(text, source):
    current = []
    for value, line in tokens(text, source):
        if value == ";" and current:
            yield current
            current = []
        elif value == "endmodule":
            if current:
                yield current
            yield [("endmodule", line)]
            current = []
        elif value != ";":
            current.append((value, line))
    if current:
        raise ParseError("%s:%d: text ends inside a statement" % (source, current[0][1]))


def skip_group(words, index, opening, closing):
    depth = 0
    while index < len(words):
        if words[index] == opening:
            depth += 1
        elif words[index] == closing:
            depth -= 1
            if depth == 0:
                return index + 1
        index += 1
    raise ParseError("unbalanced %s" % opening)


def module_names(path, text):
    names = []
    previous = None
    for value, _ in tokens(text, path):
        if previous == "module":
            names.append(value)
        previous = value
    return names


def read_netlist(path, strict=True):
    """Modules as name -> list of (cell type, instance name).

    A reference of elaborated RTL holds processes too, so it is read loosely: only instances
    of its own modules count there.
    """
    with open(path) as handle:
        text = handle.read()
    if not strict:
        return read_instances(path, text)
    modules = {}
    current = None
    for statement in statements(text, path):
        words = [value for value, _ in statement]
        line = statement[0][1]
        if words[0] == "module":
            if current is not None:
                raise ParseError("%s:%d: module inside module %s" % (path, line, current))
            current = words[1]
            modules[current] = []
            continue
        if words[0] == "endmodule":
            current = None
            continue
        if current is None:
            raise ParseError("%s:%d: statement outside a module: %s" % (path, line, " ".join(words[:4])))
        if words[0] in DECLARATIONS:
            continue
        index = 1
        if index < len(words) and words[index] == "#":
            index = skip_group(words, index + 1, "(", ")")
        if index + 1 >= len(words) or words[index + 1] != "(":
            raise ParseError("%s:%d: not an instance: %s" % (path, line, " ".join(words[:6])))
        instance = words[index]
        end = skip_group(words, index + 1, "(", ")")
        if end != len(words):
            raise ParseError("%s:%d: text after the connections of %s" % (path, line, instance))
        modules[current].append((words[0], instance))
    if current is not None:
        raise ParseError("%s: module %s has no endmodule" % (path, current))
    return modules


def read_instances(path, text):
    known = set(module_names(path, text))
    words = [value for value, _ in tokens(text, path)]
    modules = {}
    current = None
    index = 0
    while index < len(words):
        word = words[index]
        if word == "module":
            current = words[index + 1]
            modules[current] = []
            index = words.index(";", index) + 1
            continue
        if word == "endmodule":
            current = None
        elif current is not None and word in known:
            after = index + 1
            if after < len(words) and words[after] == "#":
                after = skip_group(words, after + 1, "(", ")")
            if after + 1 < len(words) and words[after + 1] == "(":
                modules[current].append((word, words[after]))
                index = skip_group(words, after + 1, "(", ")")
                continue
        index += 1
    return modules


def flop_cells(paths):
    """Liberty cells that hold an ff group."""
    flops = set()
    cells = set()
    cell_header = re.compile(r"\bcell\s*\(\s*\"?([^\s\"()]+)\"?\s*\)")
    for path in paths:
        opener = gzip.open if path.endswith(".gz") else open
        with opener(path, "rt") as handle:
            text = handle.read()
        headers = list(cell_header.finditer(text))
        if not headers:
            raise ParseError("%s: no cell found" % path)
        for number, header in enumerate(headers):
            end = headers[number + 1].start() if number + 1 < len(headers) else len(text)
            cells.add(header.group(1))
            if re.search(r"\bff(_bank)?\s*\(", text[header.end():end]):
                flops.add(header.group(1))
    return flops, cells


def base_name(module):
    """Module name as written in the RTL, without the marks of parameter sets and variants."""
    return re.sub(r"(__[0-9a-f]+)?(\$v?\d+)*$", "", module)


class Design:
    def __init__(self, modules, flops, cells):
        self.modules = modules
        self.flops = flops
        self.cells = cells
        self.counts = {}

    def flop_count(self, module):
        if module in self.counts:
            return self.counts[module]
        total = 0
        for cell, instance in self.modules[module]:
            if cell in self.modules:
                total += self.flop_count(cell)
            elif cell in self.flops:
                total += 1
            elif cell not in self.cells:
                raise ParseError("cell %s of %s in %s is neither a module nor a library cell"
                                 % (instance, cell, module))
        self.counts[module] = total
        return total

    def walk(self, module, path="", parent=None):
        yield path, module, parent
        for cell, instance in self.modules[module]:
            if cell in self.modules:
                yield from self.walk(cell, path + "/" + instance if path else instance, module)


def split_flat(path):
    """A kept module inside flattened levels is named with dots: a/b.c/d.e gives (a/b.c/d, e)."""
    parent, _, leaf = path.rpartition("/")
    prefix, dot, leaf = leaf.rpartition(".")
    if dot:
        parent = parent + "/" + prefix if parent else prefix
    return parent, leaf


def voted_groups(design, top, count=True):
    """Groups as (path, kind, {copy name: flop count, or None when it is missing})."""
    groups = []
    syncs = {}
    for path, module, parent in design.walk(top):
        kind = base_name(module)
        children = {instance: cell for cell, instance in design.modules[module] if cell in design.modules}
        if kind == "kk_tmr_reg":
            copies = {}
            for name in COPY_NAMES:
                cell = children.get(name)
                present = cell is not None and base_name(cell) == "kk_tmr_copy"
                copies[name] = (design.flop_count(cell) if count else 0) if present else None
            if parent is not None and base_name(parent) in ("kk_tmr_counter", "kk_tmr_fsm"):
                path = path.rpartition("/")[0]
                kind = base_name(parent)
            groups.append((path, kind, copies))
        elif kind in ("kk_tmr_counter", "kk_tmr_fsm"):
            inner = [cell for cell in children.values() if base_name(cell) == "kk_tmr_reg"]
            if len(inner) != 1:
                groups.append((path, kind, {name: None for name in COPY_NAMES}))
        elif kind == "kk_reset_sync":
            group, leaf = split_flat(path)
            syncs.setdefault(group, {})[leaf] = design.flop_count(module) if count else 0
    for group, found in sorted(syncs.items()):
        extra = sorted(set(found) - set(SYNC_NAMES))
        if extra:
            raise ParseError("reset synchronizers %s under %s are not of a voted reset"
                             % (", ".join(extra), group or "the top"))
        groups.append((group, "kk_reset_tmr", {name: found.get(name) for name in SYNC_NAMES}))
    return groups


def expected_groups(reference, top):
    modules = read_netlist(reference, strict=False)
    if top not in modules:
        raise ParseError("%s: no module %s" % (reference, top))
    design = Design(modules, set(), set())
    return {(path, kind) for path, kind, _ in voted_groups(design, top, count=False)}


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("netlist")
    parser.add_argument("--top", required=True)
    parser.add_argument("--liberty", nargs="+", required=True, help="libraries of every cell in use")
    parser.add_argument("--reference", help="elaborated RTL with the same kept modules")
    parser.add_argument("--report", help="file for the table")
    args = parser.parse_args()

    try:
        modules = read_netlist(args.netlist)
        if args.top not in modules:
            raise ParseError("%s: no module %s" % (args.netlist, args.top))
        flops, cells = flop_cells(args.liberty)
        design = Design(modules, flops, cells)
        groups = voted_groups(design, args.top)
        expected = expected_groups(args.reference, args.top) if args.reference else None
        total_flops = design.flop_count(args.top)
    except (OSError, ParseError) as error:
        print("check_tmr_groups: %s" % error, file=sys.stderr)
        return 1

    lines = ["%-64s %-15s %6s %6s %6s  %s" % ("voted cell", "kind", "copy0", "copy1", "copy2", "result")]
    failures = 0
    voted_flops = 0
    for path, kind, copies in sorted(groups):
        counts = list(copies.values())
        if None in counts:
            result = "lost a copy"
        elif len(set(counts)) != 1:
            result = "copies differ"
        elif counts[0] == 0:
            result = "no flops"
        else:
            result = "ok"
            voted_flops += sum(counts)
        if result != "ok":
            failures += 1
        shown = ["-" if count is None else str(count) for count in counts]
        lines.append("%-64s %-15s %6s %6s %6s  %s" % (path or "(top)", kind, *shown, result))

    if expected is not None:
        found = {(path, kind) for path, kind, _ in groups}
        for path, kind in sorted(expected - found):
            lines.append("%-64s %-15s %6s %6s %6s  %s" % (path or "(top)", kind, "-", "-", "-", "missing"))
            failures += 1

    lines.append("")
    lines.append("voted cells: %d" % len(groups))
    lines.append("flops in voted cells: %d of %d" % (voted_flops, total_flops))
    lines.append("failed cells: %d" % failures)
    if not groups:
        lines.append("no voted cell found")
        failures += 1
    text = "\n".join(lines) + "\n"
    if args.report:
        with open(args.report, "w") as handle:
            handle.write(text)
    sys.stdout.write(text)
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
