#!/usr/bin/env python3
"""Apply each planted fault of the mutant table to a copy and run its test.

A fault is killed when its test fails or its cycle watchdog fires. A build
error or a wall-clock time-out is no kill and is reported as an error.
"""
import argparse
import concurrent.futures
import os
import shutil
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
COPY = ["rtl", "dv", "model", "tools", "Makefile"]
LIMIT = 1800


def read_table(path):
    rows = []
    for text in path.read_text().splitlines():
        if not text or text.startswith("#") or text.startswith("id\t"):
            continue
        fields = text.split("\t")
        keys = ["id", "unit", "file", "line", "class", "operator", "old", "new", "test", "status"]
        rows.append(dict(zip(keys, fields)))
    return rows


def apply(row, tree):
    path = tree / row["file"]
    lines = path.read_text().splitlines(keepends=True)
    number = int(row["line"]) - 1
    if number < len(lines) and lines[number].strip() == row["old"]:
        target = number
    else:
        matches = [i for i, text in enumerate(lines) if text.strip() == row["old"]]
        if len(matches) != 1:
            return "line gone"
        target = matches[0]
    indent = lines[target][:len(lines[target]) - len(lines[target].lstrip())]
    lines[target] = indent + row["new"] + "\n"
    path.write_text("".join(lines))
    return None


def run(row, build):
    tree = build / row["id"]
    if tree.exists():
        shutil.rmtree(tree)
    tree.mkdir(parents=True)
    for name in COPY:
        source = ROOT / name
        if source.is_dir():
            shutil.copytree(source, tree / name, ignore=shutil.ignore_patterns("__pycache__"))
        else:
            shutil.copy2(source, tree / name)
    problem = apply(row, tree)
    if problem:
        return row, "error", problem
    command = ["make", "--no-print-directory", f"unit-{row['test']}", "SEED=1",
               "BUILD_DIR=build", "VERILATOR_EXTRA=-CFLAGS -O1", "JOBS=1"]
    try:
        result = subprocess.run(command, cwd=tree, capture_output=True, text=True, timeout=LIMIT)
    except subprocess.TimeoutExpired:
        return row, "error", "wall-clock time-out"
    log = result.stdout + result.stderr
    (tree / "mutant.log").write_text(log)
    built = (tree / "build" / "unit" / row["test"] / "obj" / "sim").exists()
    if not built:
        return row, "error", "does not build"
    if result.returncode != 0:
        return row, "killed", ""
    return row, "survived", ""


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", default=str(ROOT / "dv/mutants/mutants.tsv"))
    parser.add_argument("--build", default=str(ROOT / "build/mutants"))
    parser.add_argument("--ci", action="store_true", help="only units listed in ci_units.txt")
    parser.add_argument("--id", action="append", default=[])
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    args = parser.parse_args()

    table = Path(args.table)
    if not table.exists():
        sys.exit(f"mutant table {table} missing")
    rows = read_table(table)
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
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for row, outcome, note in pool.map(lambda r: run(r, build), rows):
            results.append((row, outcome, note))
            print(f"{row['id']}\t{row['unit']}\t{outcome}\t{note}", flush=True)

    killed = sum(1 for _, outcome, _ in results if outcome == "killed")
    waived = {row["id"] for row, outcome, _ in results if outcome != "killed" and row["status"].startswith("waived")}
    known = {row["id"] for row, outcome, _ in results if outcome != "killed" and row["status"].startswith("known")}
    failed = [row["id"] for row, outcome, _ in results
              if outcome != "killed" and row["id"] not in waived | known]
    print(f"killed {killed}, waived {len(waived)}, known survivors {len(known)}, errors or new survivors {len(failed)}")
    print(f"{killed + len(waived) + len(known)} passed, {len(failed)} failed")
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
