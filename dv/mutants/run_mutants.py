#!/usr/bin/env python3
"""Apply each planted fault of the mutant table to a copy and run its test.

A fault is killed when its test fails or its cycle watchdog fires. A survivor
is never counted as passed: it fails the run unless the table lists it as
waived or known, or proves it equivalent where the table says so. A build error, a row whose old text is not
at its line and a wall-clock time-out are no kill and fail the run.
"""
import argparse
import concurrent.futures
import os
import re
import shutil
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
COPY = ["rtl", "dv", "formal", "model", "tools", "Makefile"]
KEYS = ["id", "unit", "file", "line", "class", "operator", "old", "new", "test", "status"]
LIMIT = 1800
SUMMARY = re.compile(r"^(\d+) passed, (\d+) failed$", re.MULTILINE)
# a message from a running simulation, as opposed to one from its compiler
RUNTIME = re.compile(r"^\s*Time: \d+", re.MULTILINE)
# a row whose test is a top-level test of the list rather than a unit testbench
TOP = "top:"
WATCHDOG = re.compile(r"(^FATAL:|%Fatal:).*watchdog", re.MULTILINE | re.IGNORECASE)


def read_table(path):
    rows = []
    for number, text in enumerate(path.read_text().splitlines(), 1):
        if not text or text.startswith("#") or text.startswith("id\t"):
            continue
        fields = text.split("\t")
        if len(fields) != len(KEYS):
            sys.exit(f"{path}:{number}: {len(fields)} columns, expected {len(KEYS)}")
        rows.append(dict(zip(KEYS, fields)))
    return rows


def apply(row, tree):
    """Replace the row's line; the old text must stand exactly at its line."""
    path = tree / row["file"]
    if not path.exists():
        return f"{row['file']} is gone"
    lines = path.read_text().splitlines(keepends=True)
    number = int(row["line"]) - 1
    if number >= len(lines) or lines[number].strip() != row["old"]:
        found = [str(i + 1) for i, text in enumerate(lines) if text.strip() == row["old"]]
        where = f"; the text stands at line {', '.join(found)}" if found else "; the text is gone"
        return f"old text not at {row['file']}:{row['line']}{where}"
    indent = lines[number][:len(lines[number]) - len(lines[number].lstrip())]
    lines[number] = indent + row["new"] + "\n"
    path.write_text("".join(lines))
    return None


def copy_tree(tree):
    if tree.exists():
        shutil.rmtree(tree)
    tree.mkdir(parents=True)
    for name in COPY:
        source = ROOT / name
        if source.is_dir():
            shutil.copytree(source, tree / name, ignore=shutil.ignore_patterns("__pycache__", "build"))
        else:
            shutil.copy2(source, tree / name)


def write_reference(test, build):
    """Run a unit test's model step once, in the unfaulted tree.

    Its files depend on the model and the seed alone, never on the RTL, so every
    faulted copy of the unit runs its whole test on the same files.
    """
    folder = build / "reference"
    result = subprocess.run(["make", "--no-print-directory", f"BUILD_DIR={folder}", "SEED=1",
                             "--eval=mutant-reference-%:\n\t@mkdir -p $(BUILD_DIR)/unit/$*\n\t$(UNIT_PRE_$*)",
                             f"mutant-reference-{test}"], cwd=ROOT, capture_output=True, text=True)
    if result.returncode != 0:
        return test, (result.stdout + result.stderr).strip()[-2000:] or "model step failed"
    return test, None


def top_command(row, build, sim):
    """The top-level test of a row, on vectors that every faulted copy shares."""
    name = row["test"][len(TOP):]
    command = ["make", "--no-print-directory", "test", f"TEST={name}", "SEED=1", "BUILD_DIR=build",
               f"SIM={sim}", "JOBS=1", f"VECTORS={build / 'vectors'}"]
    return command, Path("build") / "tests" / f"{name}_1" / "sim.log"


def run(row, build, sim):
    tree = build / row["id"]
    copy_tree(tree)
    problem = apply(row, tree)
    if problem:
        return row, "error", problem
    top = row["test"].startswith(TOP)
    if top:
        command, sim_log = top_command(row, build, sim)
    elif sim == "verilator":
        shutil.copytree(build / "reference" / "unit" / row["test"], tree / "build" / "unit" / row["test"])
        command = ["make", "--no-print-directory", f"unit-{row['test']}", "SEED=1", "BUILD_DIR=build",
                   "VERILATOR_EXTRA=-CFLAGS -O1", "JOBS=1", f"UNIT_PRE_{row['test']}="]
    else:
        shutil.copytree(build / "reference" / "unit" / row["test"], tree / "build" / "unit" / row["test"])
        # the run ends at its first error, which is a kill, so a caught fault costs a fraction of the test
        command = ["make", "--no-print-directory", f"unit-team-{row['test']}", "SEED=1", "BUILD_DIR=build",
                   "FIRST_ERROR=1", f"UNIT_PRE_{row['test']}="]
    try:
        result = subprocess.run(command, cwd=tree, capture_output=True, text=True, timeout=LIMIT)
    except subprocess.TimeoutExpired:
        return row, "error", f"wall-clock time-out after {LIMIT} s"
    log = result.stdout + result.stderr
    (tree / "mutant.log").write_text(log)

    if top:
        # the runner's own summary counts tests, so the simulation's log decides what ran
        text = (tree / sim_log).read_text() if (tree / sim_log).exists() else ""
        ran = bool(SUMMARY.search(text) or RUNTIME.search(text) or "%Error" in text)
        log += text
    elif sim == "verilator":
        ran = (tree / "build" / "unit" / row["test"] / "obj" / "sim").exists()
    else:
        ran = bool(SUMMARY.search(log) or RUNTIME.search(log))
    if not ran:
        return row, "error", f"does not build, see {tree / 'mutant.log'}"
    if result.returncode != 0:
        return row, "killed", "watchdog" if WATCHDOG.search(log) else ""
    summary = SUMMARY.findall(log)
    if not summary or int(summary[-1][1]) != 0 or int(summary[-1][0]) == 0:
        return row, "killed", "checks failed"
    return row, "survived", ""


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--table", default=str(ROOT / "dv/mutants/mutants.tsv"))
    parser.add_argument("--build", default=str(ROOT / "build/mutants"))
    parser.add_argument("--ci", action="store_true", help="only units listed in ci_units.txt")
    parser.add_argument("--id", action="append", default=[])
    parser.add_argument("--sim", choices=["team", "verilator"], default="team")
    parser.add_argument("--jobs", type=int, default=len(os.sched_getaffinity(0)))
    args = parser.parse_args()

    table = Path(args.table)
    if not table.exists():
        sys.exit(f"mutant table {table} missing")
    rows = read_table(table)
    waived_rows = [row["id"] for row in rows if row["status"].startswith("waived")]
    if len(waived_rows) > 2:
        sys.exit(f"{len(waived_rows)} rows waived ({' '.join(waived_rows)}), at most two allowed")
    if args.ci:
        units = set((ROOT / "dv/mutants/ci_units.txt").read_text().split())
        rows = [row for row in rows if row["unit"] in units]
    if args.id:
        rows = [row for row in rows if row["id"] in args.id]
    if not rows:
        sys.exit("no mutant selected")

    build = Path(args.build).resolve()
    build.mkdir(parents=True, exist_ok=True)
    results = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        shutil.rmtree(build / "reference", ignore_errors=True)
        tests = sorted({row["test"] for row in rows if not row["test"].startswith(TOP)})
        for test, problem in pool.map(lambda test: write_reference(test, build), tests):
            if problem:
                sys.exit(f"model step of unit test {test} failed:\n{problem}")
        for row, outcome, note in pool.map(lambda r: run(r, build, args.sim), rows):
            if outcome == "survived":
                if row["status"].startswith("equivalent"):
                    from prove_equivalent import prove
                    proved, note = prove(row, build / "equivalence")
                    outcome = "proved equivalent" if proved else "new survivor"
                elif row["status"].startswith("waived"):
                    outcome = "waived"
                elif row["status"].startswith("known"):
                    outcome = "known survivor"
                else:
                    outcome = "new survivor"
            results.append((row, outcome, note))
            print(f"{row['id']}\t{row['unit']}\t{outcome}\t{note}".rstrip(), flush=True)

    def ids(kind):
        return [row["id"] for row, outcome, _ in results if outcome == kind]

    killed = ids("killed")
    waived = ids("waived")
    equivalent = ids("proved equivalent")
    known = ids("known survivor")
    survivors = ids("new survivor")
    errors = ids("error")
    listed = [row["id"] for row, outcome, _ in results
              if outcome == "killed" and not row["status"].startswith("open")]
    print(f"simulator {args.sim}: {len(results)} faults, killed {len(killed)}, waived {len(waived)}, "
          f"proved equivalent {len(equivalent)}, known survivors {len(known)}, new survivors {len(survivors)}, errors {len(errors)}")
    if known:
        print("known survivors, not passed: " + " ".join(known))
    if survivors:
        print("new survivors: " + " ".join(survivors))
    if errors:
        print("errors, no kill: " + " ".join(errors))
    if listed:
        print("killed although listed as waived or known: " + " ".join(listed))
    failed = len(survivors) + len(errors)
    print(f"{len(killed)} passed, {failed} failed, {len(waived) + len(equivalent) + len(known)} skipped")
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
