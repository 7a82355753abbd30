#!/usr/bin/env python3

import argparse
import concurrent.futures
import os
import re
import shutil
import signal
import subprocess
import sys
import threading
import time

# name, sby file, how a task whose depth is not a bound is read, and whether depths count frames
PROOFS = [
    ("tmr_reg", "formal/tmr/kk_tmr_reg.sby", {}, False),
    ("tmr_counter", "formal/tmr/kk_tmr_counter.sby", {}, False),
    ("tmr_fsm", "formal/tmr/kk_tmr_fsm.sby", {}, False),
    ("up_rs_enc", "formal/up_encoder/kk_up_rs_enc.sby",
     {f"{kind}_root{j}": "every state" for kind in ("facts", "steps", "update")
      for j in range(8)}, False),
    ("dl_aligner", "formal/dl_aligner/kk_dl_aligner.sby", {}, True),
    ("readout", "formal/readout/kk_readout.sby", {}, True),
    ("ingest", "formal/ingest/kk_ch_ingest.sby", {}, False),
    ("up_find", "formal/up_check/kk_up_find.sby", {}, True),
    ("clk_mon", "formal/clk_mon/kk_clk_mon.sby", {}, False),
    ("fe_bcast", "formal/fe_bcast/kk_fe_bcast.sby", {}, False),
    ("up_rs_dec", "formal/up_check/kk_up_rs_dec.sby",
     {task: f"result step {step} of {step + 1} cycles" for task, step in
      [("standard", 43), ("fec8", 43), ("standard_two", 43), ("fec8_four", 43), ("cover", 43),
       ("standard_after", 52), ("fec8_after", 52)]
      + [(f"free_root{j}", 43) for j in range(4)]}, False),
]

FRAME_CYCLES = 9

# tasks left out of the default run, each with its reason; --long runs them too
LONG = {
    "readout:records": "passed at the small size in 447 s in the long run of release 1.5, left "
                       "out to keep two-core CI inside its time",
    "readout:safety_wide": "3 channels and 64-byte regions, 468 s on a loaded eight-core machine "
                           "before the voted copies were merged",
    "readout:service_wide": "3 channels and 64-byte regions, 346 s on a loaded eight-core machine "
                            "before the voted copies were merged",
    "readout:service_2_wide": "3 channels and 64-byte regions, 553 s on a loaded eight-core "
                              "machine before the voted copies were merged",
    "readout:service_3_wide": "3 channels and 64-byte regions, 2035 s on eight cores beside "
                              "coverage",
    "readout:records_wide": "2 channels and 64-byte regions, 1410 s in the long run of release "
                            "1.5",
    "readout:cover_wide": "3 channels and 64-byte regions, kept with the other wide tasks",
    "readout:service_cover_wide": "3 channels and 64-byte regions, timed out at its 1800 s limit "
                                  "on eight cores beside coverage",
    "readout:damage_cover_wide": "3 channels and 64-byte regions, reached step 54 of 58 in 30 "
                                 "minutes",
    "readout:records_cover_wide": "2 channels and 64-byte regions, no verdict within an hour on "
                                  "eight cores",
    "up_rs_dec:standard": "the frame of standard_after checked from reset instead, left out to "
                          "save CI time, 87 s on a loaded eight-core machine",
    "up_rs_dec:fec8": "the frame of fec8_after checked from reset instead, left out to save CI "
                      "time, 176 s on a loaded eight-core machine",
    "up_rs_dec:standard_two": "t errors in one codeword, no verdict within its 3600 s limit in "
                              "the long run of release 1.5",
    "up_rs_dec:fec8_four": "t errors in one codeword, no verdict within its 3600 s limit in the "
                           "long run of release 1.5",
    **{f"up_rs_dec:free_root{j}": "free received bytes, no verdict within its 3600 s limit in the "
                                  "long run of release 1.5" for j in range(4)},
}

# sby stops a task at its own time-out; the runner kills it this much later if it hangs there
KILL_MARGIN = 120


def sby_lines(sby, root, *arguments):
    result = subprocess.run([sby, *arguments], cwd=root, capture_output=True, text=True,
                            check=False)
    if result.returncode != 0:
        raise RuntimeError(result.stderr.strip() or f"sby {' '.join(arguments)} failed")
    return result.stdout.splitlines()


def read_tasks(sby, root, path):
    tasks = [line.strip() for line in sby_lines(sby, root, "--dumptasks", path) if line.strip()]
    return tasks or [None]


def read_options(sby, root, path, task):
    arguments = ["--dumpcfg", path] + ([task] if task else [])
    options = {}
    section = None
    for line in sby_lines(sby, root, *arguments):
        line = line.split("#", 1)[0].strip()
        heading = re.fullmatch(r"\[(\w+)\]", line)
        if heading:
            section = heading.group(1)
        elif section == "options" and line:
            key, _, value = line.partition(" ")
            options[key] = value.strip()
    return options


def read_status(workdir):
    # sby writes "STATUS RETCODE PROCESS_SECONDS" when a task ends
    status = os.path.join(workdir, "status")
    if not os.path.exists(status):
        return "ERROR"
    with open(status) as text:
        words = text.read().split()
    if len(words) != 3 or not words[1].isdigit():
        return "ERROR"
    if words[0] == "PASS" and words[1] != "0":
        return "ERROR"
    return words[0]


def describe(options, note, frames):
    mode = options.get("mode", "?")
    depth = options.get("depth", "20")
    if note:
        return mode, note
    if mode == "prove":
        return mode, "unbounded"
    if mode in ("bmc", "cover"):
        if frames and depth.isdigit():
            return mode, f"{depth} cycles, {int(depth) / FRAME_CYCLES:.1f} frames"
        return mode, f"{depth} cycles"
    return mode, "?"


class Job:
    def __init__(self, name, path, task, note, frames, prefix):
        self.name = name
        self.path = path
        self.task = task
        self.note = note
        self.frames = frames
        self.workdir = prefix if task is None else f"{prefix}_{task}"
        self.label = name if task is None else f"{name}:{task}"
        self.options = {}
        self.limit = None
        self.status = "ERROR"
        self.reason = ""
        self.seconds = None
        self.cpu = None


RUNNING = set()
STOP = threading.Event()


class Slots:
    """Tasks that may run at once, raised once a marker file appears."""

    def __init__(self, jobs, later_jobs, later_file):
        self.jobs = jobs
        self.later_jobs = later_jobs
        self.later_file = later_file
        self.running = 0
        self.condition = threading.Condition()

    def allowed(self):
        if self.later_file and os.path.exists(self.later_file):
            return max(self.jobs, self.later_jobs)
        return self.jobs

    def __enter__(self):
        with self.condition:
            while self.running >= self.allowed():
                self.condition.wait(timeout=5)
            self.running += 1

    def __exit__(self, *exception):
        with self.condition:
            self.running -= 1
            self.condition.notify_all()


def stop_all(signum, frame):
    STOP.set()
    for group in list(RUNNING):
        try:
            os.killpg(group, signal.SIGKILL)
        except ProcessLookupError:
            pass
    sys.exit(1)


def wait_tree(process, limit):
    # wait4 returns the processor time of sby and of every process it waited for
    deadline = time.monotonic() + limit
    while True:
        pid, status, usage = os.wait4(process.pid, os.WNOHANG)
        if pid:
            process.returncode = os.waitstatus_to_exitcode(status)
            return usage.ru_utime + usage.ru_stime
        if time.monotonic() > deadline:
            return None
        time.sleep(0.5)


def run_job(job, sby, root, slots):
    with slots:
        return run_task(job, sby, root)


def run_task(job, sby, root):
    shutil.rmtree(job.workdir, ignore_errors=True)
    if STOP.is_set():
        job.reason = "not started"
        return job
    command = [sby, "-f", "-j", "1", "-d", job.workdir, job.path]
    if job.task:
        command.append(job.task)
    started = time.monotonic()
    with open(job.workdir + ".log", "w") as log:
        process = subprocess.Popen(command, cwd=root, stdout=log, stderr=subprocess.STDOUT,
                                   start_new_session=True)
        RUNNING.add(process.pid)
        try:
            job.cpu = wait_tree(process, job.limit + KILL_MARGIN)
            if job.cpu is None:
                os.killpg(process.pid, signal.SIGKILL)
                process.wait()
                job.status = "TIMEOUT"
                job.reason = "killed by the runner"
        finally:
            RUNNING.discard(process.pid)
    job.seconds = int(time.monotonic() - started)
    if job.reason:
        return job
    job.status = read_status(job.workdir)
    if job.status == "PASS" and process.returncode != 0:
        job.status = "ERROR"
        job.reason = f"sby exit code {process.returncode}"
    return job


def main():
    parser = argparse.ArgumentParser(description="Run the formal proofs, one line per task.")
    parser.add_argument("--build", default="build/formal", help="folder for the proof runs")
    parser.add_argument("--only", action="append",
                        help="run the named proofs only, or one task as proof:task")
    parser.add_argument("--long", action="store_true", help="also run the tasks listed in LONG")
    parser.add_argument("--jobs", type=int, default=len(os.sched_getaffinity(0)),
                        help="tasks run at once (default: the cores this process may use)")
    parser.add_argument("--later-jobs", type=int, default=0,
                        help="tasks run at once from the time --later-file exists")
    parser.add_argument("--later-file", help="marker file that raises the jobs to --later-jobs")
    args = parser.parse_args()

    root = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
    build = os.path.abspath(args.build)
    os.makedirs(build, exist_ok=True)
    sby = shutil.which("sby")
    if sby is None:
        print("sby not found", file=sys.stderr)
        print("0 passed, 1 failed")
        return 1

    known = {name for name, _, _, _ in PROOFS}
    selected = set(args.only or [])
    unknown = sorted(label for label in selected if label.split(":", 1)[0] not in known)
    if unknown:
        print(f"unknown proofs: {' '.join(unknown)}", file=sys.stderr)
        return 1

    # every task must carry its own time-out
    jobs = []
    left_out = []
    for name, path, notes, frames in PROOFS:
        if args.only and not any(label.split(":", 1)[0] == name for label in selected):
            continue
        for task in read_tasks(sby, root, path):
            label = name if task is None else f"{name}:{task}"
            if args.only and name not in selected and label not in selected:
                continue
            # a task named alone runs even when it is listed as long
            if label in LONG and not args.long and label not in selected:
                left_out.append(f"{label:26} not run: {LONG[label]}")
                continue
            job = Job(name, path, task, notes.get(task), frames, os.path.join(build, name))
            job.options = read_options(sby, root, path, task)
            if job.options.get("expect", "pass") != "pass":
                job.reason = "expect option is not allowed"
            elif not job.options.get("timeout", "").isdigit():
                job.reason = "no timeout option"
            else:
                job.limit = int(job.options["timeout"])
            jobs.append(job)

    seen = {job.label for job in jobs} | {line.split()[0] for line in left_out}
    missing = sorted(label for label in selected if ":" in label and label not in seen)
    if missing:
        print(f"unknown tasks: {' '.join(missing)}", file=sys.stderr)
        return 1

    # longest time-outs first, so the long proofs start at once
    runnable = sorted((job for job in jobs if job.limit is not None), key=lambda job: -job.limit)
    signal.signal(signal.SIGTERM, stop_all)
    started = time.monotonic()
    workers = max(1, args.jobs)
    slots = Slots(workers, args.later_jobs, args.later_file)
    print(f"{len(jobs)} tasks on {workers} jobs"
          + (f", {args.later_jobs} once {args.later_file} exists" if args.later_file else ""),
          flush=True)
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(workers, args.later_jobs)) as pool:
        futures = [pool.submit(run_job, job, sby, root, slots) for job in runnable]
        try:
            for future in concurrent.futures.as_completed(futures):
                job = future.result()
                print(f"  {job.label} {job.status.lower()} {job.seconds} s", file=sys.stderr,
                      flush=True)
        except KeyboardInterrupt:
            stop_all(None, None)
    wall = int(time.monotonic() - started)

    passed = 0
    cpu = 0.0
    lines = [f"{'task':26} {'mode':6} {'depth':28} {'verdict':8} {'wall':>6}   "
             f"{'cpu':>6}   {'limit':>6}"]
    for job in jobs:
        mode, depth = describe(job.options, job.note, job.frames)
        seconds = "-" if job.seconds is None else str(job.seconds)
        used = "-" if job.cpu is None else str(int(job.cpu))
        limit = "-" if job.limit is None else str(job.limit)
        line = (f"{job.label:26} {mode:6} {depth:28} {job.status.lower():8} {seconds:>6} s "
                f"{used:>6} s {limit:>6} s")
        if job.reason:
            line += f"  ({job.reason})"
        lines.append(line)
        passed += job.status == "PASS"
        cpu += job.cpu or 0.0
    failed = len(jobs) - passed
    lines += left_out
    lines.append(f"{passed} passed, {failed} failed, {wall} s on {workers} jobs, "
                 f"{int(cpu)} s of processor time"
                 + (f", {len(left_out)} not run" if left_out else ""))
    print("\n".join(lines), flush=True)
    with open(os.path.join(build, "summary.txt"), "w") as summary:
        summary.write("\n".join(lines) + "\n")
    return 1 if failed or not jobs else 0


if __name__ == "__main__":
    sys.exit(main())
