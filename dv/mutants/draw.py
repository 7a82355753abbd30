#!/usr/bin/env python3
"""Draw one-line RTL faults for the mutant table.

Lines are drawn once with shuf from a fixed random source, half from control
logic and half from data logic, spread over the units by their share of
candidate lines. Each drawn line takes the first operator of a fixed list that
applies to it. The table is written once and later draws only add rows.
"""
import argparse
import hashlib
import re
import subprocess
import sys
import tempfile
from pathlib import Path

UNITS = {
    "prim": ["kk_tmr_reg.sv", "kk_tmr_counter.sv", "kk_tmr_fsm.sv", "kk_secded_pkg.sv",
             "kk_secded_dec.sv", "kk_reset_tmr.sv", "kk_sram_1p.sv"],
    "ingest_buf": ["kk_ch_ingest.sv", "kk_buf_mgr.sv"],
    "readout": ["kk_rd_sched.sv", "kk_rd_stage.sv"],
    "up_framer": ["kk_up_framer.sv", "kk_up_records.sv", "kk_frame_timer.sv"],
    "up_encoder": ["kk_up_encoder.sv", "kk_up_scrambler.sv", "kk_up_rs_enc.sv"],
    "dl_aligner": ["kk_dl_align_core.sv", "kk_dl_aligner.sv"],
    "dl_decoder": ["kk_dl_decoder.sv"],
    "control": ["kk_fc_timing.sv", "kk_sc_agent.sv", "kk_prio_queue.sv", "kk_regfile.sv",
                "kk_seu_monitor.sv"],
}

# fixed operator list, tried in this order
OPERATORS = [
    ("==", " == ", " != "),
    ("!=", " != ", " == "),
    ("&&", " && ", " || "),
    ("||", " || ", " && "),
    ("+", " + ", " - "),
    ("-", " - ", " + "),
    ("<", " < ", " <= "),
    (">", " > ", " >= "),
    (">=", " >= ", " > "),
    ("&", " & ", " | "),
    ("|", " | ", " & "),
    ("^", " ^ ", " ~^ "),
    ("1'b1", "1'b1", "1'b0"),
    ("1'b0", "1'b0", "1'b1"),
    ("!", "!", ""),
]

CONTROL = re.compile(r"\b(if|case|else)\b|\?|_valid|_ready|valid|ready|state|grant|pop|push|done|take|lock|enable|_en\b|clear|pending|full|empty")
SKIP = re.compile(r"^\s*(//|/\*|\*|`|input|output|inout|parameter|localparam|typedef|import|module|endmodule|function|endfunction|task|endtask|for\s*\(|genvar|logic\b|wire\b|int\b|\)|\(|begin|end\b|always|assign\s+\w+\s*=\s*\w+\s*;)")


def candidates(path):
    lines = path.read_text().splitlines()
    in_assert = 0
    out = []
    for number, text in enumerate(lines, 1):
        stripped = text.strip()
        if stripped.startswith("`ifndef SYNTHESIS"):
            in_assert += 1
            continue
        if in_assert and stripped.startswith("`endif"):
            in_assert -= 1
            continue
        if in_assert or not stripped or SKIP.match(stripped):
            continue
        if "assert" in stripped or "$" in stripped:
            continue
        code = stripped.split("//")[0]
        for name, old, new in OPERATORS:
            if old in f" {code} ":
                if name == "!" and ("!=" in code or "!" not in code):
                    continue
                kind = "control" if CONTROL.search(code) else "data"
                out.append((number, text, kind))
                break
    return out


def mutate(text):
    for name, old, new in OPERATORS:
        code = text.split("//")[0]
        if name == "!":
            index = code.find("!")
            while index >= 0 and code[index:index + 2] == "!=":
                index = code.find("!", index + 2)
            if index >= 0:
                return name, text[:index] + text[index + 1:]
            continue
        if old in code:
            index = text.find(old)
            return name, text[:index] + new + text[index + len(old):]
    return None, None


def shuf(items, count, seed):
    stream = b"".join(hashlib.sha256(f"{seed}:{i}".encode()).digest() for i in range(4096))
    with tempfile.NamedTemporaryFile(delete=False) as handle:
        handle.write(stream)
    source = Path(handle.name)
    keys = [f"{i}" for i in range(len(items))]
    result = subprocess.run(["shuf", "-n", str(count), f"--random-source={source}"],
                            input="\n".join(keys) + "\n", capture_output=True, text=True, check=True)
    source.unlink()
    return [items[int(k)] for k in result.stdout.split()]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--rtl", default="rtl")
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--seed", default="kathakali-fel")
    parser.add_argument("--out", default="dv/mutants/mutants.tsv")
    args = parser.parse_args()

    out = Path(args.out)
    if out.exists():
        sys.exit(f"{out} exists: the table is drawn once; later draws add rows by hand")

    pool = {"control": [], "data": []}
    for unit, files in UNITS.items():
        for name in files:
            path = Path(args.rtl) / name
            for number, text, kind in candidates(path):
                pool[kind].append((unit, name, number, text))

    half = args.count // 2
    drawn = shuf(pool["control"], half, args.seed + ":control")
    drawn += shuf(pool["data"], args.count - half, args.seed + ":data")

    rows = []
    for index, (unit, name, number, text) in enumerate(drawn, 1):
        operator, new = mutate(text)
        kind = "control" if (unit, name, number, text) in pool["control"] else "data"
        rows.append([f"m{index:02d}", unit, f"rtl/{name}", str(number), kind, operator,
                     text.strip(), new.strip(), unit, "open"])

    with out.open("w") as handle:
        handle.write("# deliberate test bugs: each row is one planted fault, applied to a copy of the RTL\n")
        handle.write(f"# drawn once by dv/mutants/draw.py with shuf, seed {args.seed}\n")
        handle.write("id\tunit\tfile\tline\tclass\toperator\told\tnew\ttest\tstatus\n")
        for row in rows:
            handle.write("\t".join(row) + "\n")
    print(f"{len(rows)} rows written to {out}")


if __name__ == "__main__":
    main()
