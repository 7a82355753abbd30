#!/usr/bin/env python3
"""Write zero-delay Verilog models of the standard cells that a netlist uses, from their Liberty
functions, and a testbench that compares them with the kit's own models in four states."""

import argparse
import gzip
import itertools
import re
import sys

CELL = re.compile(r"^\s*cell\s*\(\s*\"?([\w]+)\"?\s*\)\s*\{")
PIN = re.compile(r"^\s*pin\s*\(\s*\"?([\w]+)\"?\s*\)\s*\{")
FF = re.compile(r"^\s*ff\s*\(\s*\"?(\w+)\"?\s*,\s*\"?(\w+)\"?\s*\)\s*\{")
ATTRIBUTE = re.compile(r"^\s*(\w+)\s*:\s*\"?([^\";]*)\"?\s*;")
INSTANCE = re.compile(r"^\s*(\w+)\s+\\?[^\s(]+\s*\(\s*$")
TOKEN = re.compile(r"\s*([A-Za-z_]\w*|[01]|[!*&+|^()'])")
RANDOM_STEPS = 20000


class Cell:
    def __init__(self, name):
        self.name = name
        self.inputs = []
        self.outputs = {}
        self.ff = None


def open_text(path):
    return gzip.open(path, "rt") if path.endswith(".gz") else open(path)


def read_liberty(path, cells):
    """Cells with their pin directions, output functions and flip-flop groups."""
    depth = 0
    cell = pin = ff = None
    with open_text(path) as handle:
        for line in handle:
            match = CELL.match(line)
            if match and depth == 1:
                cell = cells.setdefault(match.group(1), Cell(match.group(1)))
                cell.level = depth + 1
            elif cell is not None and depth == cell.level:
                match = PIN.match(line)
                if match:
                    pin = match.group(1)
                    pin_level = depth + 1
                match_ff = FF.match(line)
                if match_ff:
                    ff = {"state": match_ff.group(1), "inverse": match_ff.group(2)}
                    cell.ff = ff
                    ff_level = depth + 1
            elif pin is not None and depth == pin_level:
                match = ATTRIBUTE.match(line)
                if match and match.group(1) == "direction":
                    if match.group(2) == "input":
                        cell.inputs.append(pin)
                    elif match.group(2) == "output":
                        cell.outputs.setdefault(pin, None)
                elif match and match.group(1) == "function":
                    cell.outputs[pin] = match.group(2)
            elif ff is not None and depth == ff_level:
                match = ATTRIBUTE.match(line)
                if match:
                    ff[match.group(1)] = match.group(2)
            depth += line.count("{") - line.count("}")
            if pin is not None and depth < pin_level:
                pin = None
            if ff is not None and depth < ff_level:
                ff = None
            if cell is not None and depth < cell.level:
                cell = None


def used_cells(netlist, known):
    found = set()
    with open(netlist) as handle:
        for line in handle:
            match = INSTANCE.match(line)
            if match and match.group(1) in known:
                found.add(match.group(1))
    return sorted(found)


# Liberty expressions: ! and ' invert, * & and juxtaposition are and, + and | are or, ^ is xor

def expression(text):
    tokens = TOKEN.findall(text)
    if "".join(tokens) != re.sub(r"\s+", "", text):
        raise ValueError("cannot read function %r" % text)
    position = 0

    def peek():
        return tokens[position] if position < len(tokens) else None

    def take():
        nonlocal position
        position += 1
        return tokens[position - 1]

    def primary():
        token = take()
        if token == "!":
            return "~" + primary()
        if token == "(":
            inner = either()
            if take() != ")":
                raise ValueError("unbalanced function %r" % text)
            value = "(" + inner + ")"
        elif token in ("0", "1"):
            value = "1'b" + token
        elif re.fullmatch(r"[A-Za-z_]\w*", token):
            value = token
        else:
            raise ValueError("unexpected %r in function %r" % (token, text))
        while peek() == "'":
            take()
            value = "~" + value
        return value

    def product():
        terms = [primary()]
        while peek() is not None and peek() not in ("+", "|", "^", ")"):
            if peek() in ("*", "&"):
                take()
            terms.append(primary())
        return " & ".join(terms)

    def exclusive():
        terms = [product()]
        while peek() == "^":
            take()
            terms.append(product())
        return " ^ ".join(terms) if len(terms) == 1 else "(" + ") ^ (".join(terms) + ")"

    def either():
        terms = [exclusive()]
        while peek() in ("+", "|"):
            take()
            terms.append(exclusive())
        return " | ".join(terms)

    result = either()
    if position != len(tokens):
        raise ValueError("trailing text in function %r" % text)
    return result


# models

def combinational(cell, suffix):
    lines = ["module %s%s (%s);" % (cell.name, suffix, ", ".join(list(cell.outputs) + cell.inputs))]
    lines += ["  output %s;" % output for output in cell.outputs]
    lines += ["  input %s;" % pin for pin in cell.inputs]
    for output, function in cell.outputs.items():
        lines.append("  assign %s = %s;" % (output, expression(function)))
    return lines + ["endmodule", ""]


def flip_flop(cell, suffix):
    """One edge-triggered state bit with optional clear and preset, clear winning (var1 L).

    An unknown clear or preset keeps the state only where it already holds the value that
    the pin would force, and a clock edge with an unknown next state or an unknown clear or
    preset that could win gives an unknown state, as the kit's tables do."""
    ff = cell.ff
    clock = ff["clocked_on"].replace(" ", "")
    if not re.fullmatch(r"\w+", clock):
        raise ValueError("%s: only rising-edge flip-flops are modelled" % cell.name)
    if ff.get("clear") and ff.get("preset") and ff.get("clear_preset_var1", "L") != "L":
        raise ValueError("%s: clear and preset together must clear" % cell.name)
    state = ff["state"]
    clear = expression(ff["clear"]) if ff.get("clear") else "1'b0"
    preset = expression(ff["preset"]) if ff.get("preset") else "1'b0"
    lines = ["module %s%s (%s);" % (cell.name, suffix, ", ".join(list(cell.outputs) + cell.inputs))]
    lines += ["  output %s;" % output for output in cell.outputs]
    lines += ["  input %s;" % pin for pin in cell.inputs]
    lines += ["  reg %s;" % state,
              "  wire next_state = %s;" % expression(ff["next_state"]),
              "  wire clear = %s;" % clear,
              "  wire preset = %s;" % preset]
    if any(re.search(r"\b%s\b" % ff["inverse"], function) for function in cell.outputs.values()):
        lines.append("  wire %s = ~%s;" % (ff["inverse"], state))
    for output, function in cell.outputs.items():
        lines.append("  assign %s = %s;" % (output, expression(function)))
    lines += [
        "",
        "  always @(clear or preset) begin",
        "    if (clear === 1'b1) %s <= 1'b0;" % state,
        "    else if (preset === 1'b1) %s <= (clear === 1'b0) ? 1'b1 : 1'bx;" % state,
        "    else if (clear === 1'b0 && preset !== 1'b0) %s <= (%s === 1'b1) ? 1'b1 : 1'bx;" % (state, state),
        "    else if (preset === 1'b0 && clear !== 1'b0) %s <= (%s === 1'b0) ? 1'b0 : 1'bx;" % (state, state),
        "    else if (clear !== 1'b0 && preset !== 1'b0) %s <= 1'bx;" % state,
        "  end",
        "",
        "  always @(posedge %s) begin" % clock,
        "    if (clear === 1'b1) %s <= 1'b0;" % state,
        "    else if (preset === 1'b1) %s <= (clear === 1'b0) ? 1'b1 : 1'bx;" % state,
        "    else if (clear === 1'b0 && preset === 1'b0) %s <= next_state;" % state,
        "    else if (clear === 1'b0) %s <= (next_state === 1'b1) ? 1'b1 : 1'bx;" % state,
        "    else if (preset === 1'b0) %s <= (next_state === 1'b0) ? 1'b0 : 1'bx;" % state,
        "    else %s <= 1'bx;" % state,
        "  end",
        "endmodule",
        ""]
    return lines


def model(cell, suffix=""):
    if not cell.outputs or None in cell.outputs.values():
        raise ValueError("%s has an output without a function" % cell.name)
    names = set(cell.inputs)
    if cell.ff is not None:
        names |= {cell.ff["state"], cell.ff["inverse"]}
    for function in cell.outputs.values():
        unknown = set(re.findall(r"[A-Za-z_]\w*", function)) - names
        if unknown:
            raise ValueError("%s: function %r names %s, which is neither an input nor a flip-flop state"
                             % (cell.name, function, ", ".join(sorted(unknown))))
    if cell.ff is not None:
        return flip_flop(cell, suffix)
    return combinational(cell, suffix)


# comparison with the kit's models: every input value of 0, 1 and x on every combinational
# cell, and a random walk over the same values with a clean clock on every flip-flop

def bench(cells, suffix):
    lines = ["`timescale 1ns/1ps", "module cell_models_check;", "  integer errors = 0;",
             "  integer checks = 0;", ""]
    for index, cell in enumerate(cells):
        prefix = "c%d_" % index
        lines += ["  reg %s%s;" % (prefix, pin) for pin in cell.inputs]
        for side in ("kit", "new"):
            lines += ["  wire %s%s_%s;" % (prefix, output, side) for output in cell.outputs]
        for side, name in (("kit", cell.name), ("new", cell.name + suffix)):
            ports = ["." + pin + "(" + prefix + pin + ")" for pin in cell.inputs]
            ports += ["." + output + "(" + prefix + output + "_" + side + ")" for output in cell.outputs]
            lines.append("  %s %s%s (%s);" % (name, prefix, side, ", ".join(ports)))
        lines.append("")
    lines.append("  initial begin")
    for index, cell in enumerate(cells):
        prefix = "c%d_" % index
        outputs = ["%s%s_kit !== %s%s_new" % (prefix, output, prefix, output) for output in cell.outputs]
        shown = " ".join("%s=%%b/%%b" % output for output in cell.outputs)
        values = ", ".join("%s%s_kit, %s%s_new" % (prefix, output, prefix, output) for output in cell.outputs)
        if cell.ff is None:
            for combination in itertools.product("01x", repeat=len(cell.inputs)):
                assigns = " ".join("%s%s = 1'b%s;" % (prefix, pin, value)
                                   for pin, value in zip(cell.inputs, combination))
                lines.append("    %s #1;" % assigns)
                lines.append("    checks = checks + 1;")
                lines.append("    if (%s) begin errors = errors + 1; $display(\"%s %s: %s\", %s); end"
                             % (" || ".join(outputs), cell.name, "".join(combination), shown, values))
        else:
            # At most one of the clear and preset pins changes in a step, because two changes
            # at once are a race in the kit's tables, whose result follows the event order.
            clock = cell.ff["clocked_on"].strip()
            controls = " ".join(cell.ff.get(name, "") for name in ("clear", "preset"))
            asynchronous = [pin for pin in cell.inputs if re.search(r"\b%s\b" % pin, controls)]
            data = [pin for pin in cell.inputs if pin != clock and pin not in asynchronous]
            lines.append("    %s%s = 1'b0;" % (prefix, clock))
            lines.append("    for (integer step = 0; step < %d; step = step + 1) begin" % RANDOM_STEPS)
            for pin in data:
                lines.append("      if ($urandom %% 4 == 0) %s%s = ($urandom %% 5 == 0) ? 1'bx : 1'($urandom %% 2);"
                             % (prefix, pin))
            if asynchronous:
                lines.append("      case ($urandom %% %d)" % (4 * len(asynchronous)))
                for number, pin in enumerate(asynchronous):
                    lines.append("        %d: %s%s = ($urandom %% 5 == 0) ? 1'bx : 1'($urandom %% 2);"
                                 % (number, prefix, pin))
                lines.append("        default: ;")
                lines.append("      endcase")
            for wait in ("#1", "#1 %s%s = ~%s%s; #1" % (prefix, clock, prefix, clock)):
                lines.append("      %s checks = checks + 1;" % wait)
                lines.append("      if (%s) begin errors = errors + 1; $display(\"%s step %%0d: %s\", step, %s); end"
                             % (" || ".join(outputs), cell.name, shown, values))
            lines.append("    end")
    lines += ["    $display(\"cell models: %0d checks, %0d differences\", checks, errors);",
              "    if (errors != 0 || checks == 0) $fatal(1, \"cell models differ from the kit's\");",
              "    $finish;", "  end", "", "endmodule", ""]
    return lines


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--liberty", nargs="+", required=True)
    parser.add_argument("--netlist", required=True, help="netlist whose cells are modelled")
    parser.add_argument("--out", required=True)
    parser.add_argument("--bench", help="also write the comparison testbench here")
    args = parser.parse_args()

    cells = {}
    for path in args.liberty:
        read_liberty(path, cells)
    names = used_cells(args.netlist, cells)
    if not names:
        sys.exit("cell_models: no cell of the Liberty files in %s" % args.netlist)
    chosen = [cells[name] for name in names]
    try:
        text = [line for cell in chosen for line in model(cell)]
        checked = [line for cell in chosen for line in model(cell, "_liberty")]
    except ValueError as error:
        sys.exit("cell_models: %s" % error)
    with open(args.out, "w") as handle:
        handle.write("// written by syn/cell_models.py from the Liberty functions\n\n")
        handle.write("\n".join(text))
    if args.bench:
        with open(args.bench, "w") as handle:
            handle.write("// written by syn/cell_models.py\n\n")
            handle.write("\n".join(checked + bench(chosen, "_liberty")))
    print("cell_models: %d cells, %d flip-flop kinds" % (len(chosen), sum(1 for cell in chosen if cell.ff)))
    return 0


if __name__ == "__main__":
    sys.exit(main())
