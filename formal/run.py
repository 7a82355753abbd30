#!/usr/bin/env python3

import argparse
import os
import re
import shutil
import subprocess
import sys
import time

# name, sby file, and how a task whose depth is not a bound is read
PROOFS = [
    ("tmr_reg", "formal/tmr/kk_tmr_reg.sby", {}),
    ("tmr_counter", "formal/tmr/kk_tmr_counter.sby", {}),
    ("tmr_fsm", "formal/tmr/kk_tmr_fsm.sby", {}),
    ("up_rs_enc", "formal/up_encoder/kk_up_rs_enc.sby",
     {"facts": "every state", "steps": "every state"}),
    ("dl_aligner", "formal/dl_aligner/kk_dl_aligner.sby", {}),
    ("readout", "formal/readout/kk_readout.sby", {}),
]


def read_tasks(path):
    tasks = []
    section = None
    with open(path) as sby:
        for line in sby:
            line = line.split("#", 1)[0].strip()
            if not line:
                continue
            heading = re.fullmatch(r"\[(\w+)\]", line)
            if heading:
                section = heading.group(1)
            elif section == "tasks":
                tasks.append(line.split()[0])
    return tasks or [None]


def read_options(workdir):
    options = {}
    section = None
    config = os.path.join(workdir, "config.sby")
    if not os.path.exists(config):
        return options
    with open(config) as sby:
        for line in sby:
            line = line.strip()
            heading = re.fullmatch(r"\[(\w+)\]", line)
            if heading:
                section = heading.group(1)
            elif section == "options" and line:
                key, _, value = line.partition(" ")
                options[key] = value.strip()
    return options


def read_status(workdir):
    status = os.path.join(workdir, "status")
    if not os.path.exists(status):
        return "ERROR"
    with open(status) as text:
        words = text.read().split()
    return words[0] if words else "ERROR"


def read_seconds(workdir):
    log = os.path.join(workdir, "logfile.txt")
    if not os.path.exists(log):
        return None
    with open(log) as text:
        found = re.findall(r"Elapsed clock time \[H:MM:SS \(secs\)\]: \S+ \((\d+)\)", text.read())
    return int(found[-1]) if found else None


def describe(options, note):
    mode = options.get("mode", "?")
    depth = options.get("depth", "20")
    if note:
        return f"{mode}, {note}"
    if mode == "prove":
        return "prove, unbounded"
    if mode == "bmc":
        return f"bmc, bounded, depth {depth}"
    if mode == "cover":
        return f"cover, depth {depth}"
    return mode


def main():
    parser = argparse.ArgumentParser(description="Run the formal proofs, one line per task.")
    parser.add_argument("--build", default="build/formal", help="folder for the proof runs")
    parser.add_argument("--only", action="append", help="run the named proofs only")
    args = parser.parse_args()

    root = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
    build = os.path.abspath(args.build)
    os.makedirs(build, exist_ok=True)
    sby = shutil.which("sby")

    results = []
    for name, path, notes in PROOFS:
        if args.only and name not in args.only:
            continue
        tasks = read_tasks(os.path.join(root, path))
        prefix = os.path.join(build, name)
        for task in tasks:
            # a stale status from an earlier run must never count
            shutil.rmtree(prefix if task is None else f"{prefix}_{task}", ignore_errors=True)
        started = time.monotonic()
        if sby is None:
            print(f"{name}: sby not found", file=sys.stderr)
        else:
            with open(prefix + ".log", "w") as log:
                subprocess.run([sby, "-f", "--prefix", prefix, path], cwd=root, stdout=log,
                               stderr=subprocess.STDOUT, check=False)
        wall = int(time.monotonic() - started)
        for task in tasks:
            workdir = prefix if task is None else f"{prefix}_{task}"
            status = read_status(workdir) if sby else "ERROR"
            options = read_options(workdir)
            seconds = read_seconds(workdir)
            label = name if task is None else f"{name}:{task}"
            results.append(status == "PASS")
            print(f"{label:28} {describe(options, notes.get(task)):34} {status.lower():8} "
                  f"{seconds if seconds is not None else wall:>5} s", flush=True)

    passed = sum(results)
    failed = len(results) - passed
    print(f"{passed} passed, {failed} failed")
    return 1 if failed or not results else 0


if __name__ == "__main__":
    sys.exit(main())
