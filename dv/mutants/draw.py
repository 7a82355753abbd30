#!/usr/bin/env python3
"""Draw one-line RTL faults for the mutant table.

Lines are drawn once with shuf from a fixed random source, half from control
logic and half from data logic, spread over the units by their share of
candidate lines. Each drawn line takes the first operator of a fixed list that
applies to it. The table is written once. Later draws (--add-control,
--add-data) append rows from lines not yet in the table and leave every
existing row as it is. --changed-since REV limits the pool to lines added or
changed since a git revision, and --units to the named units.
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
    "ingest_buf": ["kk_ch_ingest.sv", "kk_ch_suppress.sv", "kk_buf_mgr.sv"],
    "readout": ["kk_rd_sched.sv", "kk_rd_stage.sv", "kk_rd_head.sv", "kk_readout.sv"],
    "up_framer": ["kk_up_framer.sv", "kk_up_records.sv", "kk_up_code.sv", "kk_frame_timer.sv"],
    "up_encoder": ["kk_up_encoder.sv", "kk_up_scrambler.sv", "kk_up_rs_enc.sv"],
    "dl_aligner": ["kk_dl_align_core.sv", "kk_dl_aligner.sv"],
    "dl_decoder": ["kk_dl_decoder.sv"],
    "control": ["kk_fc_timing.sv", "kk_sc_agent.sv", "kk_prio_queue.sv", "kk_regfile.sv",
                "kk_regfile_bcast.sv", "kk_regfile_channels.sv", "kk_seu_monitor.sv"],
    "up_check": ["kk_up_check.sv", "kk_up_find.sv", "kk_up_pcheck.sv", "kk_up_chk_counters.sv",
                 "kk_up_rs_dec.sv", "kk_up_rs_syndrome.sv", "kk_up_ribm.sv", "kk_up_chien.sv"],
    "clk_mon": ["kk_clk_mon.sv", "kk_clk_mon_hist.sv", "kk_sync_tmr.sv"],
    "fe_bcast": ["kk_fe_bcast.sv"],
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
    if not path.exists():
        return []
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


HUNK = re.compile(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@")


def changed_lines(rtl, revision):
    """Line numbers of the working tree added or changed since the revision, by file name."""
    result = subprocess.run(["git", "diff", "-U0", "--no-color", revision, "--", rtl],
                            capture_output=True, text=True, check=True)
    changed = {}
    name = None
    for text in result.stdout.splitlines():
        if text.startswith("+++ "):
            name = None if text == "+++ /dev/null" else Path(text[4:]).name
            continue
        match = HUNK.match(text)
        if match and name:
            first = int(match.group(1))
            count = 1 if match.group(2) is None else int(match.group(2))
            changed.setdefault(name, set()).update(range(first, first + count))
    return changed


def draw_pool(rtl, units=None, changed=None):
    pool = {"control": [], "data": []}
    for unit, files in UNITS.items():
        if units and unit not in units:
            continue
        for name in files:
            path = Path(rtl) / name
            for number, text, kind in candidates(path):
                if changed is not None and number not in changed.get(name, ()):
                    continue
                pool[kind].append((unit, name, number, text))
    return pool


def make_row(index, unit, name, number, text, kind):
    operator, new = mutate(text)
    return [f"m{index:02d}", unit, f"rtl/{name}", str(number), kind, operator,
            text.strip(), new.strip(), unit, "open"]


def add_rows(out, pool, counts, seed):
    """Append rows drawn from lines the table does not hold yet."""
    lines = out.read_text().splitlines()
    rows = [line.split("\t") for line in lines if line and not line.startswith("#") and not line.startswith("id\t")]
    taken = {(row[2], row[3]) for row in rows} | {(row[2], row[6]) for row in rows}
    numbers = [int(row[0][1:]) for row in rows if row[0][1:].isdigit()]
    first = max(numbers, default=0) + 1
    added = []
    for kind in ("control", "data"):
        if not counts[kind]:
            continue
        free = [item for item in pool[kind]
                if (f"rtl/{item[1]}", str(item[2])) not in taken and (f"rtl/{item[1]}", item[3].strip()) not in taken]
        if len(free) < counts[kind]:
            sys.exit(f"only {len(free)} {kind} lines left to draw")
        # a seed of its own per addition keeps every earlier draw as it was
        for unit, name, number, text in shuf(free, counts[kind], f"{seed}:add{first + len(added)}:{kind}"):
            added.append(make_row(first + len(added), unit, name, number, text, kind))
    with out.open("a") as handle:
        for row in added:
            handle.write("\t".join(row) + "\n")
    for row in added:
        print("added " + " ".join(row[:5]))
    print(f"{len(added)} rows added to {out}")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--rtl", default="rtl")
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--seed", default="kathakali-fel")
    parser.add_argument("--out", default="dv/mutants/mutants.tsv")
    parser.add_argument("--add-control", type=int, default=0, help="rows to add from control lines")
    parser.add_argument("--add-data", type=int, default=0, help="rows to add from data lines")
    parser.add_argument("--changed-since", metavar="REV",
                        help="draw only from lines added or changed since this git revision")
    parser.add_argument("--units", nargs="+", choices=sorted(UNITS), help="draw only from these units")
    args = parser.parse_args()

    out = Path(args.out)
    changed = changed_lines(args.rtl, args.changed_since) if args.changed_since else None
    pool = draw_pool(args.rtl, args.units, changed)
    if args.add_control or args.add_data:
        if not out.exists():
            sys.exit(f"{out} missing: rows are added to an existing table")
        add_rows(out, pool, {"control": args.add_control, "data": args.add_data}, args.seed)
        return
    if out.exists():
        sys.exit(f"{out} exists: the table is drawn once; use --add-control or --add-data")

    half = args.count // 2
    drawn = [item + ("control",) for item in shuf(pool["control"], half, args.seed + ":control")]
    drawn += [item + ("data",) for item in shuf(pool["data"], args.count - half, args.seed + ":data")]
    rows = [make_row(index, *item) for index, item in enumerate(drawn, 1)]

    with out.open("w") as handle:
        handle.write("# deliberate test bugs: each row is one planted fault, applied to a copy of the RTL\n")
        handle.write("# a fault is killed when its test fails or its cycle watchdog fires; "
                     "a build error or a wall-clock time-out is no kill\n")
        handle.write(f"# drawn once by dv/mutants/draw.py with shuf, seed {args.seed}\n")
        handle.write("id\tunit\tfile\tline\tclass\toperator\told\tnew\ttest\tstatus\n")
        for row in rows:
            handle.write("\t".join(row) + "\n")
    print(f"{len(rows)} rows written to {out}")


if __name__ == "__main__":
    main()
