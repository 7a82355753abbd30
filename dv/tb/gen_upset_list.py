#!/usr/bin/env python3
"""Write the upset sites of the elaborated design as a testbench include."""

import argparse
import json
import os
import re
import subprocess
import sys
import tempfile

# A site is one copy of a voted flop or one synchronizer flop. Sites come from
# Verilator's elaborated tree, so generate loops and parameters are followed.
COPY_MODULE = "kk_tmr_copy"
COPY_REGISTER = "q"
SYNC_MODULE = "kk_reset_sync"
SYNC_COPY = 3
PER_LINE = 16

# stage of a site for the model: 0 a voted copy, 1 and 2 the first and second
# flop of a synchronizer
SYNC_STAGES = {"meta_q": 1, "sync_q": 2}

# disagreement-counter unit of each instance of the top, as numbered in the specification
UNITS = (
    ("g_channel", 0),
    ("u_buf", 1),
    ("u_readout.u_sched", 2),
    ("u_readout.u_stage", 3),
    ("u_framer", 4),
    ("u_encoder", 5),
    ("u_timer", 4),
    ("u_code", 4),
    ("u_aligner", 6),
    ("u_decoder", 7),
    ("u_fc", 8),
    ("u_sc", 9),
    ("u_regs", 10),
    ("u_monitor", 11),
    ("u_reset", 11),
    ("u_check", 12),
    ("u_clk_mon", 13),
    ("u_bcast", 14),
)


def unit_of(path, root):
    inner = path[len(root) + 1:]
    for prefix, unit in UNITS:
        if inner == prefix or inner.startswith(prefix + ".") or inner.startswith(prefix + "["):
            return unit
    sys.exit("no disagreement-counter unit for " + path)


def elaborate(verilator, file_list, top, defines):
    with tempfile.TemporaryDirectory() as work:
        tree = os.path.join(work, "tree.json")
        command = [verilator, "--json-only", "--json-only-output", tree,
                   "--json-only-meta-output", os.path.join(work, "meta.json"),
                   "-Wno-fatal", "-Wno-lint", "-Wno-style", "--Mdir", work,
                   "-f", file_list, "--top-module", top]
        # Elaborate as synthesis does, because state kept only for simulation
        # assertions is no flop of the chip and cannot be upset.
        command += ["+define+" + define for define in ["SYNTHESIS"] + defines]
        result = subprocess.run(command, capture_output=True, text=True)
        if result.returncode != 0:
            sys.stderr.write(result.stdout + result.stderr)
            sys.exit("elaboration failed")
        with open(tree) as handle:
            return json.load(handle)


def index_nodes(node, table):
    if isinstance(node, dict):
        if "addr" in node:
            table.setdefault(node["addr"], node)
        for value in node.values():
            index_nodes(value, table)
    elif isinstance(node, list):
        for item in node:
            index_nodes(item, table)


class Types:
    def __init__(self, nodes):
        self.nodes = nodes

    def resolve(self, ref):
        return self.nodes.get(ref) if isinstance(ref, str) else None

    def first_child(self, node, *keys):
        for key in keys:
            value = node.get(key)
            if isinstance(value, list) and value:
                return value[0]
            target = self.resolve(value)
            if target is not None and target is not node:
                return target
        return None

    @staticmethod
    def span(text):
        match = re.fullmatch(r"\[?(-?\d+):(-?\d+)\]?", text or "")
        if not match:
            return None
        return abs(int(match.group(1)) - int(match.group(2))) + 1

    def width(self, node):
        return self.describe(node)[0]

    def describe(self, node):
        """Return (width, enum type name or None) of a data type node."""
        kind = node.get("type")
        if kind == "BASICDTYPE":
            span = self.span(node.get("range"))
            if span is not None:
                return span, None
            return {"int": 32, "integer": 32, "byte": 8, "shortint": 16,
                    "longint": 64}.get(node.get("keyword"), 1), None
        if kind == "ENUMDTYPE":
            base = self.first_child(node, "childDTypep", "refDTypep", "subDTypep")
            return self.width(base), self.enum_name(node)
        if kind in ("STRUCTDTYPE", "UNIONDTYPE"):
            widths = [self.width(self.first_child(member, "childDTypep", "subDTypep", "refDTypep", "dtypep"))
                      for member in node.get("membersp", [])]
            return (sum(widths) if kind == "STRUCTDTYPE" else max(widths)), None
        if kind == "PACKARRAYDTYPE":
            count = self.span(node.get("declRange")) or self.range_of(node)
            element = self.first_child(node, "childDTypep", "subDTypep", "refDTypep")
            return count * self.width(element), None
        if kind in ("REFDTYPE", "PARAMTYPEDTYPE", "TYPEDEF", "CONSTDTYPE", "MEMBERDTYPE"):
            target = self.first_child(node, "refDTypep", "childDTypep", "subDTypep", "typedefp", "dtypep")
            if target is None:
                raise ValueError("unresolved type " + node.get("name", "?"))
            width, enum = self.describe(target)
            if enum is None and target.get("type") == "ENUMDTYPE":
                enum = node.get("name")
            return width, enum
        raise ValueError("unknown type node " + str(kind))

    def range_of(self, node):
        for item in node.get("rangep", []):
            left = self.const(item.get("leftp"))
            right = self.const(item.get("rightp"))
            if left is not None and right is not None:
                return abs(left - right) + 1
        raise ValueError("packed array without range")

    @staticmethod
    def const(items):
        if not items:
            return None
        match = re.search(r"'s?h([0-9a-fA-F]+)$", items[0].get("name", ""))
        return int(match.group(1), 16) if match else None

    def enum_name(self, node):
        for typedef in self.nodes.values():
            if typedef.get("type") == "TYPEDEF":
                child = self.first_child(typedef, "childDTypep", "dtypep")
                if child is node:
                    return typedef.get("name")
        return None


def package_of(enum, nodes):
    """Qualify an enum type name with the package that declares it."""
    for node in nodes.values():
        if node.get("type") == "PACKAGE":
            stack = list(node.get("stmtsp", []))
            while stack:
                item = stack.pop()
                if item.get("type") == "TYPEDEF" and item.get("name") == enum:
                    return node.get("origName", node.get("name")) + "::" + enum
    return enum


def walk_items(items, prefix, cells, variables, clocked):
    for item in items:
        kind = item.get("type")
        if kind == "CELL":
            cells.append((prefix + item["name"], item["modp"]))
        elif kind == "VAR":
            variables[item["name"]] = item
        elif kind == "GENBLOCK":
            walk_items(item.get("itemsp", []), prefix + item["name"] + ".", cells, variables, clocked)
        elif kind == "ALWAYS" and item.get("keyword") == "always_ff":
            clocked.update(assigned(item))
        elif kind == "ALWAYS" and item.get("sentreep"):
            clocked.update(assigned(item))


def assigned(node):
    names = set()
    if isinstance(node, dict):
        if node.get("type") == "ASSIGNDLY":
            for target in node.get("lhsp", []):
                names.update(refs(target))
        for value in node.values():
            if isinstance(value, (dict, list)):
                names.update(assigned(value))
    elif isinstance(node, list):
        for item in node:
            names.update(assigned(item))
    return names


def refs(node):
    if node.get("type") == "VARREF":
        return {node["name"]}
    found = set()
    for key in ("fromp", "lhsp"):
        for child in node.get(key, []):
            found.update(refs(child))
    return found


def copy_of(path):
    """Copy number and voter group of a kk_tmr_copy instance.

    Cells name their copies u_copy0 to u_copy2. A block triplicated whole, such
    as an aligner core, holds one copy in each pass of a generate loop instead.
    """
    parent, leaf = path.rsplit(".", 1)
    match = re.fullmatch(r"u_copy(\d)", leaf)
    if match:
        return int(match.group(1)), parent
    outer, block = parent.rsplit(".", 1)
    match = re.fullmatch(r"(\w+)\[(\d)\]", block)
    if match:
        return int(match.group(2)), outer + "." + match.group(1) + "." + leaf
    sys.exit("cannot tell the copy number of " + path)


def collect(tree, top, root):
    nodes = {}
    index_nodes(tree, nodes)
    types = Types(nodes)
    modules = {module["addr"]: module for module in tree["modulesp"]}
    tops = [module for module in tree["modulesp"] if module.get("origName") == top]
    if not tops:
        sys.exit("top " + top + " not found in the elaborated design")

    sites = []
    groups = {}

    def visit(module, path):
        cells, variables, clocked = [], {}, set()
        walk_items(module.get("stmtsp", []), "", cells, variables, clocked)
        name = module.get("origName")
        if name == COPY_MODULE:
            copy, group_path = copy_of(path)
            group = groups.setdefault(group_path, len(groups))
            register = variables[COPY_REGISTER]
            width, enum = types.describe(types.resolve(register["dtypep"]))
            cast = package_of(enum, nodes) + "'" if enum else ""
            sites.append((path + "." + COPY_REGISTER, width, group, copy, cast, unit_of(path, root), 0))
            return
        if name == SYNC_MODULE:
            for variable in sorted(name for name in clocked if not name.startswith("__V")):
                if variable not in SYNC_STAGES:
                    sys.exit("no stage known for synchronizer flop " + variable)
                width, enum = types.describe(types.resolve(variables[variable]["dtypep"]))
                cast = package_of(enum, nodes) + "'" if enum else ""
                sites.append((path + "." + variable, width, -1, SYNC_COPY, cast, unit_of(path, root),
                              SYNC_STAGES[variable]))
            return
        for cell, target in cells:
            visit(modules[target], path + "." + cell)

    visit(tops[0], root)
    return sites


def render(sites, source, top):
    width_max = max(site[1] for site in sites)
    lines = [
        "// Generated by dv/tb/gen_upset_list.py from " + top + " as elaborated for synthesis from " + source + ".",
        "// Do not edit. Regenerate with: make upset-sites",
        "",
        "localparam int UpsetSites = %d;" % len(sites),
        "localparam int UpsetWidthMax = %d;" % width_max,
        "",
    ]
    for name, column in (("UpsetWidth", 1), ("UpsetGroup", 2), ("UpsetCopy", 3), ("UpsetUnit", 5),
                         ("UpsetStage", 6)):
        values = [str(site[column]) for site in sites]
        rows = [", ".join(values[i:i + PER_LINE]) for i in range(0, len(values), PER_LINE)]
        lines.append("localparam int %s[UpsetSites] = '{" % name)
        lines.append(",\n".join("    " + row for row in rows))
        lines.append("};")
        lines.append("")
    lines.append("task automatic upset_force(input int slot, input int site, input logic [UpsetWidthMax-1:0] mask);")
    lines.append("  case (site)")
    for number, (path, width, _, _, cast, *_) in enumerate(sites):
        lines.append("    %d: `KK_UPSET_FORCE(%s, %d, %s)" % (number, path, width - 1, cast))
    lines.append("    default: $fatal(1, \"no upset site %0d\", site);")
    lines.append("  endcase")
    lines.append("endtask")
    lines.append("")
    lines.append("task automatic upset_release(input int site);")
    lines.append("  case (site)")
    for number, (path, *_) in enumerate(sites):
        lines.append("    %d: release %s;" % (number, path))
    lines.append("    default: $fatal(1, \"no upset site %0d\", site);")
    lines.append("  endcase")
    lines.append("endtask")
    return "\n".join(lines) + "\n"


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--file-list", default="rtl/build_default.f")
    parser.add_argument("--top", default="kk_fel_top")
    parser.add_argument("--root", default="tb_top.dut", help="hierarchical name of the design in the testbench")
    parser.add_argument("--define", action="append", default=[], help="extra define, NAME=VALUE")
    parser.add_argument("--verilator", default="verilator")
    parser.add_argument("--out", default="dv/tb/tb_upset_sites.svh")
    args = parser.parse_args()

    tree = elaborate(args.verilator, args.file_list, args.top, args.define)
    sites = collect(tree, args.top, args.root)
    copies = sum(1 for site in sites if site[3] != SYNC_COPY)
    syncs = len(sites) - copies
    if copies == 0 or copies % 3 != 0:
        sys.exit("found %d copies of voted flops, not a multiple of three" % copies)
    if syncs == 0:
        sys.exit("found no reset synchronizer flops")

    text = render(sites, args.file_list, args.top)
    with open(args.out, "w") as handle:
        handle.write(text)
    bits = sum(site[1] for site in sites)
    print("%s: %d sites (%d voted copies, %d synchronizer flops), %d bits"
          % (args.out, len(sites), copies, syncs, bits))


if __name__ == "__main__":
    main()
