#!/usr/bin/env python3
"""Prove a planted fault equivalent to the original RTL with Yosys and ABC.

The fault is applied to a copy and both versions of its module are flattened.
By default equiv_make, equiv_simple and equiv_induct must prove every output and
register equal. A row listed in MITER is proved on a miter of the two versions
instead, which ABC's sequential sweep must reduce to a constant from the reset
state, so registers may differ where no output can see them. Anything short of a
proof fails.
"""
import argparse
import subprocess
import sys
from pathlib import Path

from run_mutants import ROOT, apply, read_table

# units and the files that the faulted module needs, in order
SOURCES = {
    "up_framer": ["rtl/kk_pkg.sv", "rtl/kk_tmr_copy.sv", "rtl/kk_tmr_reg.sv", "rtl/kk_tmr_counter.sv",
                  "rtl/kk_up_code.sv", "rtl/kk_up_records.sv"],
    "readout": ["rtl/kk_pkg.sv", "rtl/kk_secded_pkg.sv", "rtl/kk_secded_enc.sv", "rtl/kk_secded_dec.sv",
                "rtl/kk_tmr_copy.sv", "rtl/kk_tmr_reg.sv", "rtl/kk_rd_scan.sv", "rtl/kk_rd_ring.sv",
                "rtl/kk_rd_head.sv", "rtl/kk_rd_stage.sv"],
    "fe_bcast": ["rtl/kk_pkg.sv", "rtl/kk_tmr_copy.sv", "rtl/kk_tmr_reg.sv", "rtl/kk_tmr_counter.sv",
                 "rtl/kk_tmr_fsm.sv", "rtl/kk_fe_bcast.sv"],
}


# Nets that a fault changes by design, left out of the matching. Every output and register
# must still be proven equal.
UNMATCHED = {
    "m44": ["other"],
}

# Rows proved on a miter, each with the submodules cut out of both versions. A cut submodule's
# inputs become miter outputs that must stay equal, and its outputs become inputs shared by both
# versions. Sharing them is sound because two copies of one submodule that always see equal
# inputs agree. The cut keeps the staging ring's words and the packet-start scan out of the sweep.
MITER = {
    "m39": ["kk_rd_ring", "kk_rd_scan"],
}

# latch and signal correspondence by induction from the reset state, then a check of what is left
SWEEP = "strash; lcorr; dc2; scorr; dprove"
SWEEP_LIMIT = 1200


def script(sources, gold, gate, top, blacklist=None):
    lines = []
    for name, path in (("gold", gold), ("gate", gate)):
        lines += [
            "read_slang " + " ".join(str(ROOT / source) for source in sources) + f" {path} --top {top}",
            f"prep -flatten -top {top}",
            f"rename {top} {name}",
            f"design -stash {name}",
        ]
    lines += [
        "design -copy-from gold -as gold gold",
        "design -copy-from gate -as gate gate",
        f"equiv_make -blacklist {blacklist} gold gate equiv" if blacklist else "equiv_make gold gate equiv",
        "hierarchy -top equiv",
        "async2sync",
        "equiv_simple -seq 2",
        "equiv_induct",
        "equiv_status -assert",
    ]
    return "\n".join(lines) + "\n"


def miter_script(sources, gold, gate, top, cut, aiger):
    lines = []
    for name, path in (("gold", gold), ("gate", gate)):
        lines += [
            "read_slang -D SYNTHESIS " + " ".join(str(ROOT / source) for source in sources)
            + f" {path} --top {top}" + "".join(f" --blackboxed-module {module}" for module in cut),
            f"prep -top {top}",
        ]
        for module in cut:
            lines += [
                f"select -assert-count 1 {top}/t:{module}",
                f"expose -evert {top}/t:{module}",
            ]
        lines += [
            f"rename {top} {name}",
            f"design -stash {name}",
        ]
    lines += [
        "design -copy-from gold -as gold gold",
        "design -copy-from gate -as gate gate",
        "miter -equiv -flatten gold gate miter",
        "hierarchy -top miter",
        "check -assert",
        "opt -fast",
        "techmap",
        "opt -fast",
        # the zero initial state below is the reset state only if every flop resets to zero
        "select -assert-none t:$_*DFF* t:$_*FF* t:$_DLATCH* %u %u t:$_DFF_PN0_ t:$_DFFE_PN0?_ %u %d",
        "async2sync",
        "dffunmap",
        "setundef -init -zero",
        "opt_clean",
        "aigmap",
        f"write_aiger -zinit {aiger}",
    ]
    return "\n".join(lines) + "\n"


def prove_miter(row, folder, sources, gate, top):
    aiger = folder / "miter.aig"
    status = folder / "status.txt"
    aiger.unlink(missing_ok=True)
    status.unlink(missing_ok=True)
    (folder / "miter.ys").write_text(miter_script(sources, ROOT / row["file"], gate, top, MITER[row["id"]],
                                                  aiger))
    log = folder / "prove.log"
    with log.open("w") as out:
        result = subprocess.run(["yosys", "-q", str(folder / "miter.ys")], stdout=out,
                                stderr=subprocess.STDOUT, check=False)
        if result.returncode != 0 or not aiger.exists():
            return False, str(log)
        command = f"read_aiger {aiger.name}; {SWEEP}; write_status {status.name}"
        try:
            subprocess.run(["yosys-abc", "-c", command], cwd=folder, stdout=out, stderr=subprocess.STDOUT,
                           check=False, timeout=SWEEP_LIMIT)
        except subprocess.TimeoutExpired:
            return False, f"no verdict after {SWEEP_LIMIT} s, see {log}"
    # ABC writes snl_UNSAT when no reachable state asserts the miter output
    proved = status.exists() and status.read_text().split()[:1] == ["snl_UNSAT"]
    return proved, str(log)


def prove(row, build):
    """Return whether the row's fault was proved equivalent, with the log's path or the reason."""
    if row["unit"] not in SOURCES:
        return False, f"no source list for unit {row['unit']}"
    folder = (build / row["id"]).resolve()
    (folder / Path(row["file"]).parent).mkdir(parents=True, exist_ok=True)
    gate = folder / row["file"]
    gate.write_text((ROOT / row["file"]).read_text())
    problem = apply(row, folder)
    if problem:
        return False, problem
    top = Path(row["file"]).stem
    sources = [source for source in SOURCES[row["unit"]] if source != row["file"]]
    if row["id"] in MITER:
        return prove_miter(row, folder, sources, gate, top)
    blacklist = None
    if row["id"] in UNMATCHED:
        blacklist = folder / "unmatched.txt"
        blacklist.write_text("\n".join(UNMATCHED[row["id"]]) + "\n")
    (folder / "prove.ys").write_text(script(sources, ROOT / row["file"], gate, top, blacklist))
    log = folder / "prove.log"
    result = subprocess.run(["yosys", "-q", "-l", str(log), str(folder / "prove.ys")],
                            stdout=subprocess.DEVNULL, stderr=subprocess.STDOUT, check=False)
    proved = result.returncode == 0 and log.exists() and "Equivalence successfully proven" in log.read_text()
    return proved, str(log)


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--id", required=True)
    parser.add_argument("--build", default=str(ROOT / "build/mutants/equivalence"))
    args = parser.parse_args()

    rows = [row for row in read_table(ROOT / "dv/mutants/mutants.tsv") if row["id"] == args.id]
    if len(rows) != 1:
        sys.exit(f"{args.id}: not one row in the table")
    proved, note = prove(rows[0], Path(args.build))
    print(f"{args.id}: {'proved equivalent' if proved else 'not proved'} ({note})")
    return 0 if proved else 1


if __name__ == "__main__":
    sys.exit(main())
