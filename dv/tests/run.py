#!/usr/bin/env python3
"""Run top-level tests: model vectors, testbench build, simulation and figures."""

import argparse
import concurrent.futures
import fcntl
import hashlib
import heapq
import itertools
import os
import re
import select
import shlex
import shutil
import subprocess
import sys
import threading
import time

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
TEST_LIST = os.path.join(ROOT, "dv", "tests", "tests.tsv")
TB_DIR = os.path.join(ROOT, "dv", "tb")
MODEL = os.path.join(ROOT, "model", "fel.py")
COVER_POINTS = os.path.join(ROOT, "dv", "coverage", "cover.f")
COVERAGE_CONFIG = os.path.join(ROOT, "dv", "coverage", "coverage.vlt")
COLUMNS = ["name", "model", "build", "plusargs", "ci", "known"]
SUMMARY = re.compile(r"^(\d+) passed, (\d+) failed$")
UP_HEADER = bytes([0xF6, 0x28])
FEC8_HEADER = bytes([0xF9, 0x90])
PAYLOAD_BYTES = 26
PAYLOAD_SIZES = {UP_HEADER: 26, FEC8_HEADER: 18}
SHARE_CODES = {"standard": UP_HEADER, "fec8": FEC8_HEADER}
MODEL_DIR = os.path.join(ROOT, "model")
SCRAMBLER_LENGTH = 58
SCRAMBLER_TAP = 39
PLAN_TIMEOUT = 600
# Parameter-build tests that stay in the coverage run, each for the cover point that no test of
# the default build reaches. Every other parameter-build test runs in the team simulator only.
COVERAGE_KEEP = {
    "clkmon_window_max": "c_clkmon_window_max",
}
# generated C++ files above this size are compiled without optimization
LARGE_SOURCE = 4 << 20
# -O1 compiles the testbench in less than half the processor time of -Os and simulates as fast
OPTIMIZE = ["OPT_FAST=-O1", "OPT_GLOBAL=-O1"]


class JobSlots:
    """A make job server: tokens in a pipe, shared by the C++ compiles and the simulations.

    Under a make that runs jobs in parallel, the runner joins that make's job server and lends
    it its own slot until it ends. Otherwise it opens a server of its own with the given count.
    The compiles read tokens themselves. The runner's own steps take theirs in order of
    priority (lowest first), one reader at a time, so long steps are not passed by short ones.
    """

    def __init__(self, count):
        found = re.search(r"--jobserver-auth=(\S+)", os.environ.get("MAKEFLAGS", ""))
        self.joined = False
        if found and found.group(1).startswith("fifo:"):
            path = found.group(1)[len("fifo:"):]
            self.read_end = self.write_end = os.open(path, os.O_RDWR)
            self.auth = found.group(1)
            self.fds = ()
            self.joined = True
        elif found and re.fullmatch(r"\d+,\d+", found.group(1)) and self.open_fds(found.group(1)):
            self.read_end, self.write_end = (int(fd) for fd in found.group(1).split(","))
            self.auth = found.group(1)
            self.fds = (self.read_end, self.write_end)
            self.joined = True
        else:
            self.read_end, self.write_end = os.pipe()
            self.auth = "%d,%d" % (self.read_end, self.write_end)
            self.fds = (self.read_end, self.write_end)
            count = max(1, count)
        os.write(self.write_end, b"+" * (1 if self.joined else count))
        self.waiting = []
        self.order = itertools.count()
        self.reading = False
        self.condition = threading.Condition()
        self.spent = threading.local()

    @staticmethod
    def open_fds(auth):
        try:
            for fd in auth.split(","):
                os.fstat(int(fd))
        except OSError:
            return False
        return True

    def close(self):
        # take back the slot lent to the calling make
        if self.joined:
            self.acquire((0,))

    def acquire(self, priority):
        entry = (priority, next(self.order))
        with self.condition:
            heapq.heappush(self.waiting, entry)
            while self.reading or self.waiting[0] != entry:
                self.condition.wait()
            heapq.heappop(self.waiting)
            self.reading = True
        try:
            token = b""
            while not token:
                # a make that reads from the same pipe may have made it non-blocking
                try:
                    token = os.read(self.read_end, 1)
                except BlockingIOError:
                    select.select([self.read_end], [], [])
        finally:
            with self.condition:
                self.reading = False
                self.condition.notify_all()
        return token

    def release(self, token):
        os.write(self.write_end, token)

    def run(self, priority, step, command, timeout=None, **options):
        """Run a command in a slot, adding its time and processor time to the calling thread's."""
        token = self.acquire(priority)
        started = time.time()
        try:
            return run_timed(command, step, self.spent, timeout, **options)
        finally:
            self.spent.seconds = getattr(self.spent, "seconds", 0.0) + time.time() - started
            self.release(token)

    def make_options(self):
        # the step that starts make holds one token, which make counts as its own
        environment = dict(os.environ)
        flags = "-j --jobserver-auth=%s" % self.auth
        if not self.auth.startswith("fifo:"):
            flags += " --jobserver-fds=%s" % self.auth
        environment["MAKEFLAGS"] = flags
        return {"env": environment, "pass_fds": self.fds}


def run_timed(command, step, spent, timeout=None, **options):
    """subprocess.run, which also adds the processor time of the command and of the processes
    it waited for to spent.cpu[step]."""
    process = subprocess.Popen(command, **options)
    expired = threading.Event()

    def expire():
        expired.set()
        process.kill()

    timer = threading.Timer(timeout, expire) if timeout is not None else None
    if timer is not None:
        timer.start()
    try:
        _, status, usage = os.wait4(process.pid, 0)
    finally:
        if timer is not None:
            timer.cancel()
    process.returncode = os.waitstatus_to_exitcode(status)
    cpu = getattr(spent, "cpu", None)
    if cpu is not None:
        cpu[step] = cpu.get(step, 0.0) + usage.ru_utime + usage.ru_stime
    if expired.is_set():
        raise subprocess.TimeoutExpired(command, timeout)
    return subprocess.CompletedProcess(command, process.returncode)


class Test:
    def __init__(self, fields):
        values = dict(zip(COLUMNS, fields))
        self.name = values["name"]
        self.model = [] if values["model"] == "-" else shlex.split(values["model"])
        self.build = values["build"]
        self.plusargs = [] if values["plusargs"] == "-" else shlex.split(values["plusargs"])
        self.ci = values["ci"] == "yes"
        self.known = values["known"] == "yes"

    def plusarg(self, name):
        for item in self.plusargs:
            if item.startswith("+" + name + "="):
                return item.split("=", 1)[1]
        return None

    @property
    def upsets(self):
        return self.plusarg("UPSETS") is not None


def ci_tests(tests, sim, coverage):
    """The tests of the CI list that one CI step runs.

    The coverage run takes the default build and the tests kept for their cover points. The team
    simulator leaves out the tests that force upsets, which the coverage run forces in Verilator.
    """
    chosen = [test for test in tests if test.ci]
    if sim == "verilator" and coverage:
        return [test for test in chosen if test.build == "default" or test.name in COVERAGE_KEEP]
    if sim == "team":
        return [test for test in chosen if not test.upsets]
    return chosen


def load_tests():
    tests = []
    header_seen = False
    with open(TEST_LIST) as handle:
        for number, line in enumerate(handle, 1):
            line = line.rstrip("\n")
            if not line.strip() or line.startswith("#"):
                continue
            fields = line.split("\t")
            if not header_seen:
                if fields != COLUMNS:
                    sys.exit("%s: header must be %s" % (TEST_LIST, " ".join(COLUMNS)))
                header_seen = True
                continue
            if len(fields) != len(COLUMNS):
                sys.exit("%s:%d: %d columns, expected %d" % (TEST_LIST, number, len(fields), len(COLUMNS)))
            tests.append(Test(fields))
    return tests


# sources and builds

def source_files():
    found = []
    for folder in (os.path.join(ROOT, "rtl"), TB_DIR, os.path.dirname(COVER_POINTS)):
        for name in sorted(os.listdir(folder)):
            if name.endswith((".sv", ".svh", ".f", ".vlt")):
                found.append(os.path.join(folder, name))
    return found


def stamp(options):
    digest = hashlib.sha1(" ".join(options).encode())
    for path in source_files():
        status = os.stat(path)
        digest.update(("%s %d %d" % (path, status.st_mtime_ns, status.st_size)).encode())
    return digest.hexdigest()


def variant_name(build, upsets, coverage):
    name = "tb_" + build
    if upsets:
        name += "_upsets"
    if coverage:
        name += "_cov"
    return name


def variant_defines(upsets):
    return ["+define+KK_UPSETS"] if upsets else []


def check_upset_list(folder):
    """The committed site list must match the design as it stands."""
    fresh = os.path.join(folder, "tb_upset_sites.svh")
    command = [sys.executable, os.path.join(TB_DIR, "gen_upset_list.py"), "--out", fresh]
    result = subprocess.run(command, cwd=ROOT, capture_output=True, text=True)
    if result.returncode != 0:
        return "upset list generation failed:\n" + result.stdout + result.stderr
    with open(fresh) as handle:
        new = handle.read()
    with open(os.path.join(TB_DIR, "tb_upset_sites.svh")) as handle:
        old = handle.read()
    if new != old:
        return "dv/tb/tb_upset_sites.svh is out of date with the design; regenerate it with make upset-sites"
    return None


def build_verilator(build_root, build, upsets, coverage, runtime, slots, priority, log):
    folder = os.path.join(build_root, variant_name(build, upsets, coverage))
    os.makedirs(folder, exist_ok=True)
    # two runs building one folder at once corrupt its precompiled headers
    with open(os.path.join(folder, "lock"), "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        token = slots.acquire(priority)
        try:
            return build_locked(folder, build, upsets, coverage, runtime, slots, log)
        finally:
            slots.release(token)


def large_sources(obj):
    """Make options that compile the large generated files at -O0, or none.

    In the upset build two files hold the force and release cases of every site. They run once
    per upset, and optimized they keep one core busy for most of the build. The precompiled
    header is made at -O1, which -O0 cannot use, so these files read the header itself.
    """
    objects = [name[:-len(".cpp")] + ".o" for name in sorted(os.listdir(obj))
               if name.endswith(".cpp") and "__Slow" not in name
               and os.path.getsize(os.path.join(obj, name)) > LARGE_SOURCE]
    if not objects:
        return []
    with open(os.path.join(obj, "large.mk"), "w") as handle:
        handle.write("%s: override OPT_FAST = -O0\n" % " ".join(objects))
        handle.write("%s: override VK_PCH_I_FAST = -include $(VK_PCH_H)\n" % " ".join(objects))
    return ["-f", "large.mk"]


def build_locked(folder, build, upsets, coverage, runtime, slots, log):
    binary = os.path.join(folder, "obj", "sim")
    # no -j, so Verilator writes one file per part and none grouped, and make spreads them over the slots
    options = ["verilator", "--cc", "--exe", "--main", "--timing", "--assert", "-O2", "-Wall", "-Wno-fatal",
               "--x-assign", "unique", "--x-initial", "unique",
               "-f", os.path.join(ROOT, "rtl", "build_%s.f" % build),
               "+incdir+" + TB_DIR, "-F", os.path.join(TB_DIR, "tb.f"),
               os.path.join(TB_DIR, "tb.vlt"),
               "--top-module", "tb_top", "--Mdir", os.path.join(folder, "obj"), "-o", "sim"]
    options += variant_defines(upsets)
    lint_waivers = os.path.join(ROOT, "rtl", "lint.vlt")
    if os.path.exists(lint_waivers):
        options.insert(options.index("--top-module"), lint_waivers)
    if coverage:
        options += ["--coverage-line", "--coverage-user", "-f", COVER_POINTS, COVERAGE_CONFIG]
    compile_command = ["make", "--no-print-directory", "-C", os.path.join(folder, "obj"), "-f", "Vtb_top.mk"] + OPTIMIZE
    if runtime:
        compile_command += ["VM_GLOBAL_FAST=", "VM_GLOBAL_SLOW=", "USER_LDLIBS=" + " ".join(runtime)]
    key = stamp(options + compile_command + [str(LARGE_SOURCE)])
    stamp_file = os.path.join(folder, "stamp")
    if os.path.exists(binary) and os.path.exists(stamp_file):
        with open(stamp_file) as handle:
            if handle.read() == key:
                return binary, None
    if upsets:
        problem = check_upset_list(folder)
        if problem:
            return None, problem
    log("building %s" % os.path.relpath(folder, ROOT))
    if os.path.exists(binary):
        os.remove(binary)
    spent = threading.local()
    spent.cpu = {}
    started = time.time()
    with open(os.path.join(folder, "build.log"), "w") as output:
        result = run_timed(options, "Verilator", spent, cwd=ROOT, stdout=output, stderr=subprocess.STDOUT)
        if result.returncode == 0:
            compile_command += large_sources(os.path.join(folder, "obj"))
            output.flush()
            result = run_timed(compile_command, "C++", spent, cwd=ROOT, stdout=output,
                               stderr=subprocess.STDOUT, **slots.make_options())
    if result.returncode != 0 or not os.path.exists(binary):
        with open(os.path.join(folder, "build.log")) as handle:
            text = handle.read().splitlines()
        errors = [line for line in text if line.startswith("%Error") or "error:" in line]
        return None, "build failed, see %s:\n%s" % (os.path.join(folder, "build.log"),
                                                   "\n".join((errors or text)[-20:]))
    # the design has its own lint target, while the testbench must build without warnings
    with open(os.path.join(folder, "build.log")) as handle:
        own = [line for line in handle if line.startswith("%Warning") and "/dv/tb/" in line]
    if own:
        return None, "testbench warnings:\n" + "".join(own[:20])
    with open(stamp_file, "w") as handle:
        handle.write(key)
    used = ", ".join("%s %.0f s" % item for item in spent.cpu.items())
    log("built %s in %.0f s; processor time %s" % (os.path.relpath(folder, ROOT), time.time() - started,
                                                   used))
    return binary, None


def team_file_list(build_root, build, upsets):
    folder = os.path.join(build_root, variant_name(build, upsets, False))
    os.makedirs(folder, exist_ok=True)
    path = os.path.join(folder, "sim.f")
    # the design's file lists name their files from the top of the repository
    lines = ["-f " + os.path.join("rtl", "build_%s.f" % build),
             "+incdir+" + TB_DIR] + variant_defines(upsets) + ["-F " + os.path.join(TB_DIR, "tb.f")]
    # tests of one build start side by side, so the list is replaced whole, never rewritten in place
    temporary = "%s.%d.%d" % (path, os.getpid(), threading.get_ident())
    with open(temporary, "w") as handle:
        handle.write("\n".join(lines) + "\n")
    os.replace(temporary, path)
    return path


# uplink channel-data share, decoded from the captured frames

def crc8(data):
    crc = 0xFF
    for value in data:
        crc ^= value
        for _ in range(8):
            crc = ((crc << 1) ^ 0x07) & 0xFF if crc & 0x80 else (crc << 1) & 0xFF
    return crc


def payload_stream(frames):
    """Descrambled payload bytes and the header of every frame, each frame read in the code
    of its header (the captured frames are compared exactly with the model first)."""
    history = (1 << SCRAMBLER_LENGTH) - 1
    mask = history
    stream = []
    headers = []
    for frame in frames:
        data = frame.to_bytes(36, "big")
        header = data[:2]
        if header not in PAYLOAD_SIZES:
            raise ValueError("frame %d without a header" % len(headers))
        headers.append(header)
        # A0 B0 A1 B1 ... puts scrambled payload byte j at frame byte j + 2
        for value in data[2:2 + PAYLOAD_SIZES[header]]:
            plain = 0
            for position in range(7, -1, -1):
                bit = (value >> position) & 1
                plain = (plain << 1) | (bit ^ ((history >> (SCRAMBLER_TAP - 1)) & 1)
                                        ^ ((history >> (SCRAMBLER_LENGTH - 1)) & 1))
                history = ((history << 1) | bit) & mask
            stream.append(plain)
    return stream, headers


def read_frames(up_hex):
    with open(up_hex) as handle:
        return [int(line, 16) for line in handle if line.strip()]


def channel_share(up_hex, from_frame=None, code=None):
    """Share of payload bytes that carry channel data, from a frame on or over the second half,
    over the frames of one code if code is given."""
    frames = read_frames(up_hex)
    if len(frames) < 4:
        raise ValueError("too few frames")
    stream, headers = payload_stream(frames)
    stream = stream[PAYLOAD_SIZES[headers[0]]:]
    data = bytearray(len(stream))
    position = 0
    while position + 3 <= len(stream):
        tag, length = stream[position], stream[position + 1]
        header = 4 if tag & 0x20 else 3
        if position + header > len(stream):
            break
        if crc8(stream[position:position + header - 1]) != stream[position + header - 1]:
            raise ValueError("record header check fails at payload byte %d" % position)
        start = position + header
        if tag >> 6 == 1:
            for index in range(start, min(start + length, len(stream))):
                data[index] = 1
        position = start + length
    first = len(frames) // 2 if from_frame is None else from_frame
    if first >= len(frames) - 1:
        raise ValueError("no frames after frame %d" % first)
    offset = 0
    counted = total = 0
    for frame in range(1, len(frames)):
        size = PAYLOAD_SIZES[headers[frame]]
        if frame >= first and (code is None or headers[frame] == SHARE_CODES[code]):
            counted += sum(data[offset:offset + size])
            total += size
        offset += size
    if not total:
        raise ValueError("no %s frames after frame %d" % (code, first))
    return 100.0 * counted / total, total // PAYLOAD_SIZES[SHARE_CODES[code]] if code else None


# decode of the captured frames by the model's receiver

def frame_array(up_hex):
    import numpy
    rows = [value.to_bytes(36, "big") for value in read_frames(up_hex)]
    return numpy.frombuffer(b"".join(rows), dtype=numpy.uint8).reshape(-1, 36).copy()


def flip_bits(frames, frame, first_bit, length):
    import numpy
    bits = numpy.unpackbits(frames[frame])
    bits[first_bit:first_bit + length] ^= 1
    frames[frame] = numpy.packbits(bits)


def same_records(report, reference):
    return (report["packets"] == reference["packets"] and report["messages"] == reference["messages"]
            and report["markers"] == reference["markers"])


def decode_check(kind, seed, vec, out, lines):
    """Decodes the captured frames with the model's receiver; returns a failure or None."""
    if MODEL_DIR not in sys.path:
        sys.path.insert(0, MODEL_DIR)
    import json
    import numpy
    from fel_fec import FEC8, STANDARD, decode_uplink

    captured = frame_array(os.path.join(out, "up.hex"))
    expected = frame_array(os.path.join(vec, "up.hex"))
    with open(os.path.join(vec, "summary.json")) as handle:
        switches = json.load(handle)["codes"]["switches"]
    clean = decode_uplink(captured)
    model = decode_uplink(expected)
    fec8_frames = [frame for frame, code in enumerate(clean["frame_codes"]) if code == FEC8]
    lines.append("FIGURE decode %d frames, %d in FEC8, code changes %s" % (
        len(captured), len(fec8_frames),
        " ".join("%d:%s:%s" % (change["frame"], change["code"], change["source"])
                 for change in clean["code_changes"]) or "none"))
    problems = []
    if clean["header_errors"] or clean["corrected"] or clean["uncorrectable"] or clean["stream_errors"]:
        problems.append("captured frames decode with %d header errors, %d corrected and %d uncorrectable "
                        "codewords and %d stream errors" % (clean["header_errors"], clean["corrected"],
                                                            clean["uncorrectable"], clean["stream_errors"]))
    wanted = [[n + 1, code] for n, code in switches]
    seen = [[change["frame"], change["code"]] for change in clean["code_changes"]]
    if seen != wanted or any(change["source"] != "announcement" for change in clean["code_changes"]):
        problems.append("code changes seen %s, announced switches of the model %s" % (
            clean["code_changes"], wanted))
    if not same_records(clean, model):
        problems.append("records of the captured frames differ from those of the model's frames")
    if problems or kind == "clean":
        return "; ".join(problems) or None

    rng = numpy.random.default_rng([seed, 57])
    if kind == "header":
        # bursts of 5 to 16 bits in the headers of FEC8 frames and of the frames around each switch
        hit = set(fec8_frames[::7])
        for frame, _ in wanted:
            hit.update(range(max(1, frame - 2), min(len(captured), frame + 3)))
        damaged = captured.copy()
        for index, frame in enumerate(sorted(hit)):
            length = 5 + index % 12
            flip_bits(damaged, frame, int(rng.integers(0, 17 - length)), length)
        report = decode_uplink(damaged)
        lines.append("FIGURE header bursts %d, header errors %d" % (len(hit), report["header_errors"]))
        if (report["header_errors"] != len(hit) or report["frame_codes"] != clean["frame_codes"]
                or report["code_changes"] != clean["code_changes"] or report["uncorrectable"]
                or report["stream_errors"] or not same_records(report, clean)):
            return "header bursts changed the decode: %d header errors for %d bursts, %d uncorrectable" % (
                report["header_errors"], len(hit), report["uncorrectable"])
        return None

    # payload bursts of up to 57 bits in FEC8 frames, one burst past the code
    if len(fec8_frames) < 40:
        return "only %d FEC8 frames to damage" % len(fec8_frames)
    chosen = fec8_frames[4::6]
    damaged = captured.copy()
    for index, frame in enumerate(chosen):
        length = 57 if index % 4 == 0 else int(rng.integers(1, 58))
        flip_bits(damaged, frame, 16 + int(rng.integers(0, 272 - length + 1)), length)
    report = decode_uplink(damaged)
    lines.append("FIGURE payload bursts %d of up to 57 bits, corrected %d, uncorrectable %d" % (
        len(chosen), report["corrected"], report["uncorrectable"]))
    if report["uncorrectable"] or report["decoder_disagreements"] or not same_records(report, clean):
        return "a burst of up to 57 bits was not corrected"
    if report["corrected"] < len(chosen):
        return "%d corrected codewords for %d bursts" % (report["corrected"], len(chosen))

    # 65 bits from a byte boundary reach five symbols of codeword A
    target = fec8_frames[len(fec8_frames) // 2]
    seen_frames, model_frames = captured.copy(), expected.copy()
    flip_bits(seen_frames, target, 16 + 8 * 4, 65)
    flip_bits(model_frames, target, 16 + 8 * 4, 65)
    report = decode_uplink(seen_frames)
    prediction = decode_uplink(model_frames)
    lines.append("FIGURE 65-bit burst in frame %d: uncorrectable %d, model %d" % (
        target, report["uncorrectable"], prediction["uncorrectable"]))
    if prediction["uncorrectable"] < 1:
        return "the 65-bit burst does not defeat the code in the model's frames"
    for field in ("corrected", "uncorrectable", "header_errors", "stream_errors", "code_changes"):
        if report[field] != prediction[field]:
            return "65-bit burst: %s %s, the model predicts %s" % (field, report[field], prediction[field])
    if not same_records(report, prediction):
        return "65-bit burst: records differ from the model's prediction"
    return None


# simulator command line of one run; None and a reason when it cannot be built

def simulation(test, args, binaries, folder, plusargs):
    if args.sim == "verilator":
        binary, problem = binaries[(test.build, test.upsets)].result()
        if problem:
            return None, None, problem
        command = [binary, "+verilator+seed+%d" % args.seed, "+verilator+rand+reset+2"] + plusargs
        return command, folder, None
    runner = os.environ.get("SIM_RUN")
    random_start = os.environ.get("SIM_RANDOM")
    if not runner or random_start is None:
        return None, None, "SIM_RUN and SIM_RANDOM must come from the make include"
    command = shlex.split(runner) + ["-f", team_file_list(args.build_dir, test.build, test.upsets),
                                     "--top", "tb_top", "--seed", str(args.seed)]
    command += shlex.split(random_start) + plusargs
    return command, ROOT, None


def draw_upsets(test, args, binaries, slots, priority, folder, model_options, plusargs):
    """First pass of an upset test: the testbench draws its schedule and writes it for the model."""
    if "--frames" not in model_options:
        return None, "an upset test needs --frames in its model options"
    frames = int(model_options[model_options.index("--frames") + 1])
    count = [item for item in plusargs if item.startswith("+UPSETS=") or item.startswith("+UPSET_UNIT=")]
    plan = os.path.join(folder, "upsets.txt")
    command, cwd, problem = simulation(test, args, binaries, folder, [
        "+UPSET_PLAN_ONLY", "+UPSET_PLAN=" + plan, "+UPSET_FRAMES=%d" % frames, "+SEED=%d" % args.seed] + count)
    if problem:
        return None, problem
    with open(os.path.join(folder, "plan.log"), "w") as output:
        try:
            result = slots.run(priority, "plan", command, cwd=cwd, stdout=output,
                               stderr=subprocess.STDOUT, timeout=min(args.timeout, PLAN_TIMEOUT))
        except subprocess.TimeoutExpired:
            return None, "upset plan not drawn after %d s" % min(args.timeout, PLAN_TIMEOUT)
    if result.returncode != 0 or not os.path.exists(plan):
        return None, "upset plan not drawn (exit %d), see %s" % (result.returncode,
                                                               os.path.join(folder, "plan.log"))
    return plan, None


def model_vectors(options, plan, seed, args, slots, priority):
    """The model's vectors for these options, made once and kept under a hash of the options, the
    upset plan and the model's sources, so that the test and coverage runs share them."""
    digest = hashlib.sha1(("%s\n%d\n" % (sys.version, seed)).encode())
    digest.update(" ".join("PLAN" if item == plan else item for item in options).encode())
    sources = sorted(name for name in os.listdir(MODEL_DIR) if name.endswith(".py"))
    for path in [os.path.join(MODEL_DIR, name) for name in sources] + ([plan] if plan else []):
        with open(path, "rb") as handle:
            digest.update(b"\0" + os.path.basename(path).encode() + b"\0" + handle.read())
    os.makedirs(args.vectors, exist_ok=True)
    vec = os.path.join(args.vectors, digest.hexdigest())
    # tests with the same options wait for the first to write the vectors
    with open(vec + ".lock", "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        if os.path.exists(os.path.join(vec, "model.log")):
            return vec, None
        partial = vec + ".partial"
        shutil.rmtree(partial, ignore_errors=True)
        os.makedirs(partial)
        command = [sys.executable, MODEL, "vectors"] + options + ["--seed", str(seed), "--out", partial]
        with open(os.path.join(partial, "run.log"), "w") as output:
            result = slots.run(priority, "model", command, cwd=ROOT, stdout=output,
                               stderr=subprocess.STDOUT)
        if result.returncode != 0:
            return None, "model failed, see %s" % os.path.join(partial, "run.log")
        os.rename(os.path.join(partial, "run.log"), os.path.join(partial, "model.log"))
        shutil.rmtree(vec, ignore_errors=True)
        os.rename(partial, vec)
    return vec, None


def alarm_changes(path):
    with open(path) as handle:
        return [tuple(int(field) for field in line.split()) for line in handle if line.strip()]


def compare_alarm(expected_file, seen_file, cycles):
    """First difference between the predicted and the seen changes of seu_alarm_o, or None."""
    expected = alarm_changes(expected_file)
    seen = [change for change in alarm_changes(seen_file) if change[0] < cycles]
    for index in range(max(len(expected), len(seen))):
        want = expected[index] if index < len(expected) else None
        got = seen[index] if index < len(seen) else None
        if want != got:
            return "change %d of seu_alarm_o: expected %s, seen %s" % (
                index, "cycle %d to %d" % want if want else "none", "cycle %d to %d" % got if got else "none")
    return None


def model_check(command_name, expected, what, vec, out, folder, slots, lines):
    """Runs one of the model's checks of the captured frames; True when it passes."""
    command = [sys.executable, MODEL, command_name, os.path.join(vec, expected), os.path.join(out, "up.hex")]
    log_path = os.path.join(folder, command_name + ".log")
    try:
        with open(log_path, "w") as output:
            check = run_timed(command, command_name, slots.spent, PLAN_TIMEOUT, cwd=ROOT, stdout=output,
                              stderr=subprocess.STDOUT)
    except subprocess.TimeoutExpired:
        lines.append("FAIL %s check gave no result after %d s" % (what, PLAN_TIMEOUT))
        return False
    with open(log_path) as handle:
        report = handle.read().splitlines()
    found = [line for line in report if line.startswith(("FIGURE ", "FAIL "))]
    lines += found
    if check.returncode != 0 and not any(line.startswith("FAIL ") for line in found):
        lines.append("FAIL %s check did not run: %s" % (what, (report or ["no output"])[-1]))
    return check.returncode == 0


# one test

def cycles_of(vec):
    try:
        with open(os.path.join(vec, "meta.hex")) as handle:
            return int(handle.readline(), 16)
    except (OSError, ValueError):
        return 0


def run_one(test, args, binaries, slots, position):
    seed = args.seed
    folder = os.path.join(args.build_dir, "tests", "%s_%d" % (test.name, seed))
    out = os.path.join(folder, "out")
    shutil.rmtree(folder, ignore_errors=True)
    os.makedirs(out)
    lines = []
    slots.spent.seconds = 0.0
    slots.spent.cpu = {}

    # the time of the test's own steps, without the waits for a build or a slot
    def finish(ok, reason=""):
        return {"test": test, "ok": ok, "reason": reason, "lines": lines, "seconds": slots.spent.seconds,
                "cpu": dict(slots.spent.cpu), "folder": folder}

    if not os.path.exists(MODEL):
        return finish(False, "model/fel.py not found")
    model_options = list(test.model)
    plusargs = list(test.plusargs)
    if test.upsets and args.upsets is not None:
        plusargs = [item for item in plusargs if not item.startswith("+UPSETS=")] + ["+UPSETS=%d" % args.upsets]
        if "--frames" in model_options:
            index = model_options.index("--frames") + 1
            needed = (args.upsets * 16 + 256) // 9
            model_options[index] = str(max(int(model_options[index]), needed))
    # upset tests run the testbench twice, so all their steps go first; other simulations go
    # longest first, and the model runs of other tests take the slots left over
    first = -10 ** 9 if test.upsets else 0
    plan = None
    if test.upsets:
        plan, problem = draw_upsets(test, args, binaries, slots, (first, position), folder, model_options, plusargs)
        if problem:
            return finish(False, problem)
        model_options += ["--upsets", plan]
        plusargs.append("+UPSET_PLAN=" + plan)
    vec, problem = model_vectors(model_options, plan, seed, args, slots, (first, position))
    if problem:
        return finish(False, problem)
    os.symlink(vec, os.path.join(folder, "vec"))

    plusargs = ["+VEC=" + vec, "+OUT=" + out, "+SEED=%d" % seed] + plusargs
    command, cwd, problem = simulation(test, args, binaries, folder, plusargs)
    if problem:
        return finish(False, problem)
    if args.sim == "verilator" and args.coverage:
        os.makedirs(args.coverage, exist_ok=True)
        command.append("+verilator+coverage+file+" + os.path.join(
            os.path.abspath(args.coverage), "%s_%d.dat" % (test.name, seed)))
    try:
        with open(os.path.join(folder, "sim.log"), "w") as output:
            result = slots.run((first - cycles_of(vec), position), "simulation", command, cwd=cwd,
                               stdout=output, stderr=subprocess.STDOUT, timeout=args.timeout)
    except subprocess.TimeoutExpired:
        return finish(False, "no result after %d s" % args.timeout)
    with open(os.path.join(folder, "sim.log")) as handle:
        text = handle.read().splitlines()
    summary = None
    for line in text:
        if line.startswith("FIGURE ") or line.startswith("FAIL "):
            lines.append(line)
        match = SUMMARY.match(line.strip())
        if match:
            summary = (int(match.group(1)), int(match.group(2)))
    if summary is not None:
        lines.append("checks: %d passed, %d failed" % summary)

    share_ok = True
    target = test.plusarg("SHARE_TARGET")
    if target is not None:
        code = test.plusarg("SHARE_CODE")
        try:
            first = test.plusarg("SHARE_FROM")
            if code is not None and code not in SHARE_CODES:
                raise ValueError("no code %s" % code)
            share, frames = channel_share(os.path.join(out, "up.hex"), int(first) if first else None, code)
            share_ok = share >= float(target)
            over = " over %d %s frames" % (frames, code) if code else ""
            lines.append("FIGURE channel_data_share %.2f%% >=%s%%%s" % (share, target, over))
        except (OSError, ValueError) as error:
            share_ok = False
            lines.append("FIGURE channel_data_share none >=%s%% (%s)" % (target, error))

    decode_problem = None
    kind = test.plusarg("DECODE_CHECK")
    if kind is not None and result.returncode == 0:
        try:
            if kind not in ("clean", "header", "payload"):
                raise ValueError("no decode check %s" % kind)
            decoding = time.thread_time()
            decode_problem = decode_check(kind, seed, vec, out, lines)
            slots.spent.cpu["decode"] = time.thread_time() - decoding
        except Exception as error:
            decode_problem = "decode check did not run: %s: %s" % (type(error).__name__, error)
        if decode_problem:
            lines.append("FAIL " + decode_problem)

    # packets lost, channel-reset markers and byte accounts, and the clock-phase monitor's reads,
    # flags and phase estimates, in the captured frames against what the model predicts
    loss_ok = True
    if test.plusarg("LOSS_CHECK") is not None:
        loss_ok = model_check("losses", "losses.json", "lost-packet", vec, out, folder, slots, lines)
    account_ok = True
    if test.plusarg("ACCOUNT_CHECK") is not None:
        account_ok = model_check("accounts", "accounts.json", "byte-accounting", vec, out, folder, slots, lines)
    clkmon_ok = True
    if test.plusarg("CLKMON_CHECK") is not None:
        clkmon_ok = model_check("clkmon", "clkmon.json", "clock-phase", vec, out, folder, slots, lines)
    bcast_ok = True
    if test.plusarg("BCAST_CHECK") is not None:
        bcast_ok = model_check("bcast", "bcast.json", "front-end receiver", vec, out, folder, slots, lines)

    alarm_ok = True
    if (plan is not None or test.plusarg("ALARM_CHECK") is not None) and result.returncode == 0:
        try:
            with open(os.path.join(vec, "meta.hex")) as handle:
                cycles = int(handle.readline(), 16)
            difference = compare_alarm(os.path.join(vec, "alarm.txt"), os.path.join(out, "alarm.txt"), cycles)
        except (OSError, ValueError) as error:
            difference = "alarm changes not compared: %s" % error
        if difference:
            alarm_ok = False
            lines.append("FAIL " + difference)

    if result.returncode != 0 or summary is None:
        tail = [line for line in text[-6:] if line not in lines]
        return finish(False, "simulation failed (exit %d), see %s\n%s"
                      % (result.returncode, os.path.join(folder, "sim.log"), "\n".join(tail)))
    if summary[1] != 0 or summary[0] == 0:
        return finish(False, "%d checks failed" % summary[1] if summary[1] else "no checks ran")
    if not share_ok:
        return finish(False, "channel-data share below target")
    if decode_problem:
        return finish(False, "decode check failed")
    if not loss_ok:
        return finish(False, "lost packets differ from the model")
    if not account_ok:
        return finish(False, "channel-reset markers or byte accounts differ from the model")
    if not alarm_ok:
        return finish(False, "seu_alarm_o differs from the model")
    if not clkmon_ok:
        return finish(False, "clock-phase monitor reads or flags differ from the model")
    if not bcast_ok:
        return finish(False, "bytes of the front-end receivers differ from the model")
    return finish(True)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--test", help="one test by name")
    parser.add_argument("--ci", action="store_true", help="the tests that CI runs")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--sim", choices=["verilator", "team"], default="verilator")
    parser.add_argument("--upsets", type=int, help="upsets for tests that inject them")
    parser.add_argument("--coverage", help="folder for line and branch coverage data")
    parser.add_argument("--build-dir", default=os.path.join(ROOT, "build"))
    parser.add_argument("--runtime", help="folder of Verilator's run-time library, compiled once for "
                                          "every build")
    parser.add_argument("--vectors", help="folder of the model's vectors, shared between runs (default: "
                                          "vectors in the build folder)")
    parser.add_argument("--jobs", type=int, default=len(os.sched_getaffinity(0)))
    parser.add_argument("--timeout", type=int, default=4 * 3600, help="seconds per simulation")
    parser.add_argument("--list", action="store_true", help="print the tests and stop")
    parser.add_argument("--names", action="store_true", help="print the names of the chosen tests and stop")
    args = parser.parse_args()
    args.build_dir = os.path.abspath(args.build_dir)
    args.vectors = os.path.abspath(args.vectors or os.path.join(args.build_dir, "vectors"))

    runtime = None
    if args.runtime:
        runtime = sorted(os.path.join(os.path.abspath(args.runtime), name)
                         for name in os.listdir(args.runtime) if name.endswith(".o"))
        if not runtime:
            sys.exit("no run-time objects in %s" % args.runtime)

    tests = load_tests()
    missing = sorted(set(COVERAGE_KEEP) - {test.name for test in tests if test.ci})
    if missing:
        sys.exit("kept for coverage but not in the CI list: " + " ".join(missing))
    if args.list:
        for test in tests:
            print("%-24s %-10s ci=%s known=%s" % (test.name, test.build, "yes" if test.ci else "no",
                                                  "yes" if test.known else "no"))
        return 0
    if args.test:
        chosen = [test for test in tests if test.name == args.test]
        if not chosen:
            sys.exit("no test %s in %s" % (args.test, os.path.relpath(TEST_LIST, ROOT)))
    else:
        chosen = ci_tests(tests, args.sim, args.coverage)
    if args.names:
        print("\n".join(test.name for test in chosen))
        return 0

    def log(text):
        print(text, flush=True)

    # builds start at once, the upset build first as it takes longest; each holds one slot
    # while Verilator runs and lends it to its compile
    slots = JobSlots(max(1, args.jobs))
    binaries = {}
    keys = sorted({(test.build, test.upsets) for test in chosen},
                  key=lambda key: (not key[1], key[0] != "default", key[0]))
    # Plain tests get a build of their own. In Verilator every flop that an upset can force reads
    # through its force entries, which doubled the run time of a plain test on the upset build.
    build_pool = concurrent.futures.ThreadPoolExecutor(max_workers=max(1, len(keys)))
    if args.sim == "verilator":
        for rank, key in enumerate(keys):
            binaries[key] = build_pool.submit(build_verilator, args.build_dir, key[0], key[1],
                                              bool(args.coverage), runtime, slots, (-2 * 10 ** 9, rank), log)

            def report(future, key=key):
                binary, problem = future.result()
                if problem:
                    log("build of %s failed: %s" % (variant_name(key[0], key[1], False), problem))

            binaries[key].add_done_callback(report)

    results = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, len(chosen))) as pool:
        futures = [pool.submit(run_one, test, args, binaries, slots, position)
                   for position, test in enumerate(chosen)]
        for future in concurrent.futures.as_completed(futures):
            outcome = future.result()
            results.append(outcome)
            test = outcome["test"]
            if outcome["ok"]:
                state = "KNOWN-PASS" if test.known else "PASS"
            else:
                state = "KNOWN-FAIL" if test.known else "FAIL"
            used = ", ".join("%s %.0f s" % item for item in sorted(outcome["cpu"].items()))
            log("%-10s %s (seed %d, %.0f s; processor time %s)" % (state, test.name, args.seed,
                                                                  outcome["seconds"], used or "none"))
            for line in outcome["lines"]:
                log("    " + line)
            if outcome["reason"]:
                log("    " + outcome["reason"].replace("\n", "\n    "))
    build_pool.shutdown()
    slots.close()

    passed = sum(1 for outcome in results if outcome["ok"])
    failed = [outcome for outcome in results if not outcome["ok"] and not outcome["test"].known]
    known_failing = [outcome["test"].name for outcome in results if not outcome["ok"] and outcome["test"].known]
    known_passing = [outcome["test"].name for outcome in results if outcome["ok"] and outcome["test"].known]
    if args.test and not results[0]["ok"]:
        failed = results
    if known_failing:
        log("known issues, still failing: " + " ".join(sorted(known_failing)))
    if known_passing:
        log("known issues that now pass: " + " ".join(sorted(known_passing)))
    log("%d passed, %d failed" % (passed, len(failed)))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
