#!/usr/bin/env python3
"""Run the formal proofs and report each task."""
import argparse
import re
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[1]

# proof file, tasks, depth note
PROOFS = [
    ("formal/tmr/kk_tmr_reg.sby", "unbounded (abc pdr)"),
    ("formal/tmr/kk_tmr_counter.sby", "unbounded (abc pdr)"),
    ("formal/tmr/kk_tmr_fsm.sby", "unbounded (abc pdr)"),
]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="build/formal")
    args = parser.parse_args()
    build = (ROOT / args.build).resolve()
    build.mkdir(parents=True, exist_ok=True)
    passed = failed = 0
    for path, depth in PROOFS:
        name = Path(path).stem
        command = ["sby", "-f", "--prefix", str(build / name), path]
        result = subprocess.run(command, cwd=ROOT, capture_output=True, text=True)
        (build / f"{name}.log").write_text(result.stdout + result.stderr)
        done = re.findall(r"\[([^\]]+)\] DONE \((\w+), rc=(\d+)\)", result.stdout)
        if result.returncode != 0 or not done:
            failed += 1
            print(f"FAIL  {name}: exit {result.returncode}, {len(done)} tasks reported")
            continue
        for task, status, code in done:
            ok = status == "PASS" and code == "0"
            passed += ok
            failed += not ok
            label = Path(task).name
            kind = "cover reached" if label.endswith("cover") else depth
            print(f"{'PASS' if ok else 'FAIL'}  {label}: {status}, {kind}")
    print(f"{passed} passed, {failed} failed")
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
