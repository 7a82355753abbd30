#!/usr/bin/env python3
"""Prove a planted fault equivalent to the original RTL with Yosys's equivalence checker.

The fault is applied to a copy, both versions of its module are flattened, and
equiv_make, equiv_simple and equiv_induct must prove every output and register
equal. Anything short of a proof fails.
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
}


# Nets that a fault changes by design, left out of the matching. Every output and register
# must still be proven equal.
UNMATCHED = {
    "m44": ["other"],
}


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
