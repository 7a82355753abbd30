#!/usr/bin/env python3
"""Stimulus and expected registers for the uplink check unit testbench.

The uplink frames are built from the frame format in the specification, with
the Reed-Solomon parity of a table-driven encoder that is checked against
reedsolo. Every frame the unit takes is predicted by a bounded-distance
decoder: reedsolo decodes, and its result is kept only if it is a codeword
within t symbols of the received word. The activity rules, the frame finder,
the loopback code rule, the descrambler, the payload compare, the PRBS check
and the counters are modelled cycle by cycle from the specification. The
testbench reads the hex files with $readmemh: the inputs of every cycle, the
payloads in order, the expected register outputs at every cycle in which they
change, and the three lengths.
"""

import argparse
import pathlib
import random

import reedsolo

STANDARD = 0
FEC8 = 1
HEADERS = {STANDARD: 0xF628, FEC8: 0xF990}
PAYLOAD_BYTES = {STANDARD: 26, FEC8: 18}
FULL_PAYLOAD = PAYLOAD_BYTES[STANDARD]
GENERATORS = {
    STANDARD: (0x01, 0x0F, 0x36, 0x78, 0x40),
    FEC8: (0x01, 0xFF, 0x0B, 0x51, 0x36, 0xEF, 0xAD, 0xC8, 0x18),
}
FIELD_POLY = 0x11D
SYMBOLS = 17
WORDS = 9
FRAME = 9
LATENCY = 54
SCRAMBLER_LENGTH = 58
SCRAMBLER_TAP = 39
PRBS_LENGTH = 31
PRBS_TAP = 28
NEAR_BITS = 3
SATURATE = 0xFFFF
RESET_CYCLES = 4

# counter indices
FRAMES, HEADER, CORRECTED, SYMBOLS_FIXED, UNCORRECTABLE, COMPARE, PRBS, LOCK_LOSS = range(8)

# test names, in the order of their identifiers in the testbench
TESTS = ("single_symbol", "random_within_t", "random_beyond_t", "header",
         "injection", "loop_lock", "loop_unlock", "loop_code", "internal_code",
         "activity", "saturation", "copy_reset", "outside_root", "clear_add", "chip_reset",
         "copy_upsets")

# voted cells of the unit that the testbench upsets, in the order of its site numbers 1 up
UPSET_SITES = 30


def popcount(value):
    return bin(value).count("1")


def other(code):
    return FEC8 if code == STANDARD else STANDARD


def gf_multiply(a, b):
    product = 0
    while b:
        if b & 1:
            product ^= a
        a = (a << 1) ^ (FIELD_POLY if a & 0x80 else 0)
        b >>= 1
    return product


class Code:
    def __init__(self, code):
        self.code = code
        self.parity_bytes = len(GENERATORS[code]) - 1
        self.data_bytes = SYMBOLS - self.parity_bytes
        self.t = self.parity_bytes // 2
        self.codec = reedsolo.RSCodec(self.parity_bytes, nsize=255, fcr=0, prim=FIELD_POLY,
                                      generator=2)
        if list(reedsolo.rs_generator_poly(self.parity_bytes, 0, 2)) != list(GENERATORS[code]):
            raise SystemExit("reedsolo generator differs from the specification")
        # remainder register as one integer, x^(17 - k - 1) coefficient in the top byte
        self.width = 8 * self.parity_bytes
        self.step = []
        for feedback in range(256):
            value = 0
            for coefficient in GENERATORS[code][1:]:
                value = (value << 8) | gf_multiply(coefficient, feedback)
            self.step.append(value)
        rng = random.Random(code)
        for _ in range(200):
            data = [rng.randrange(256) for _ in range(self.data_bytes)]
            if self.encode(data) != list(self.codec.encode(bytes(data))):
                raise SystemExit("parity differs from reedsolo")

    def remainder(self, data):
        register = 0
        top = self.width - 8
        mask = (1 << self.width) - 1
        for byte in data:
            register = ((register << 8) & mask) ^ self.step[(register >> top) ^ byte]
        return register

    def encode(self, data):
        return list(data) + int_to_bytes(self.remainder(data), self.parity_bytes)

    def is_codeword(self, word):
        return self.remainder(word[:self.data_bytes]) == bytes_to_int(word[self.data_bytes:])

    def decode(self, received):
        """Bounded-distance decoding: (word passed on, symbols changed or None if uncorrectable)."""
        if self.is_codeword(received):
            return list(received), 0
        try:
            _, full, _ = self.codec.decode(bytearray(received))
        except reedsolo.ReedSolomonError:
            return list(received), None
        full = list(full)
        distance = sum(1 for a, b in zip(full, received) if a != b)
        if len(full) == SYMBOLS and distance <= self.t and self.is_codeword(full):
            return full, distance
        return list(received), None


def bytes_to_int(values):
    return int.from_bytes(bytes(values), "big")


def int_to_bytes(value, count):
    return list(value.to_bytes(count, "big"))


CODES = {code: Code(code) for code in (STANDARD, FEC8)}


class Scrambler:
    """x^58 + x^39 + 1 on a bit stream held as an integer, 39 bits at a time."""

    def __init__(self):
        self.history = (1 << SCRAMBLER_LENGTH) - 1

    def run(self, value, width):
        out = 0
        done = 0
        while done < width:
            step = min(SCRAMBLER_TAP, width - done)
            chunk = (value >> (width - done - step)) & ((1 << step) - 1)
            taps = (self.history >> (SCRAMBLER_TAP - step)) ^ (self.history >> (SCRAMBLER_LENGTH - step))
            chunk ^= taps & ((1 << step) - 1)
            self.history = ((self.history << step) | chunk) & ((1 << SCRAMBLER_LENGTH) - 1)
            out = (out << step) | chunk
            done += step
        return out


def frame_words(payload, code, scrambler):
    """Nine words of one frame from a full-width payload."""
    count = PAYLOAD_BYTES[code]
    scrambled = int_to_bytes(scrambler.run(bytes_to_int(payload[:count]), 8 * count), count)
    a = CODES[code].encode(scrambled[0::2])
    b = CODES[code].encode(scrambled[1::2])
    frame = [HEADERS[code] >> 8, HEADERS[code] & 0xFF]
    for j in range(SYMBOLS):
        frame += [a[j], b[j]]
    return [bytes_to_int(frame[4 * w:4 * w + 4]) for w in range(WORDS)]


def symbol_error(code_index, symbol, value):
    """Word index and XOR mask of one symbol error."""
    byte = 2 + 2 * symbol + code_index
    return byte // 4, value << (8 * (3 - byte % 4))


class PrbsSource:
    """PRBS-31 payload bits, each the XOR of the bits 28 and 31 positions earlier."""

    def __init__(self, rng):
        self.history = rng.randrange(1, 1 << PRBS_LENGTH)

    def payload(self, code):
        count = PAYLOAD_BYTES[code]
        value = 0
        done = 0
        while done < 8 * count:
            step = min(PRBS_TAP, 8 * count - done)
            chunk = ((self.history >> (PRBS_TAP - step)) ^ (self.history >> (PRBS_LENGTH - step)))
            chunk &= (1 << step) - 1
            self.history = ((self.history << step) | chunk) & ((1 << PRBS_LENGTH) - 1)
            value = (value << step) | chunk
            done += step
        return int_to_bytes(value, count) + [0] * (FULL_PAYLOAD - count)


class Segment:
    """One run from a reset, described by its payloads, errors, writes and loopback stream."""

    def __init__(self, test, frames):
        self.test = test
        self.cycles = FRAME * (frames + 2) + LATENCY + 2 * FRAME
        self.payloads = []
        self.seen_payload = {}
        self.errors = {}
        self.writes = {}
        self.loop = None
        self.copy_resets = {}
        self.upsets = {}
        self.clean = None

    def payload_count(self):
        return self.cycles // FRAME + 1

    def write(self, cycle, register, value=0):
        self.writes.setdefault(cycle, []).append((register, value))

    def error(self, frame, word, mask):
        self.errors.setdefault(FRAME * frame + FRAME + word, 0)
        self.errors[FRAME * frame + FRAME + word] ^= mask

    def fill(self, rng, codes, prbs=None):
        """Payloads for payload numbers 0 up, in the given code sequence."""
        self.payloads = []
        for n in range(self.payload_count()):
            code = codes[n] if n < len(codes) else codes[-1]
            if prbs is not None:
                payload = prbs.payload(code)
            else:
                payload = [rng.randrange(256) for _ in range(PAYLOAD_BYTES[code])]
                payload += [0] * (FULL_PAYLOAD - len(payload))
            self.payloads.append((payload, code))

    def build(self):
        """The clean internal word stream and its frame strobes."""
        scrambler = Scrambler()
        self.clean = [0] * self.cycles
        self.strobe = [0] * self.cycles
        frame = 0
        while FRAME * frame + FRAME < self.cycles:
            if frame == 0:
                payload, code = [0] * FULL_PAYLOAD, STANDARD
            else:
                payload, code = self.payloads[frame - 1]
            for w, word in enumerate(frame_words(payload, code, scrambler)):
                cycle = FRAME * frame + FRAME + w
                if cycle < self.cycles:
                    self.clean[cycle] = word
            self.strobe[FRAME * frame + FRAME] = 1
            frame += 1
        return self.clean

    def frame_code(self, frame):
        return STANDARD if frame == 0 else self.payloads[frame - 1][1]


def delayed(words, delay, drop=(), repeat=()):
    """A loopback stream: words delayed by some cycles, with words dropped or repeated."""
    out = []
    for index, word in enumerate(words):
        if index in drop:
            continue
        out.append(word)
        if index in repeat:
            out.append(word)
    out = [0] * delay + out
    return (out + [0] * len(words))[:len(words)]


class Model:
    """The unit's visible behaviour, one cycle at a time."""

    def __init__(self):
        self.counters = [0] * 8
        self.status_code = STANDARD
        self.locked = False
        self.phase = 0
        self.previous_enable = 0
        self.previous_source = 0
        self.hunt = [0] * FRAME
        self.misses = 0
        self.frames = []
        self.payload_store = {}
        self.arms = set()
        self.run = None
        self.last_t0 = None
        self.stream_bits = 0
        self.scramble_history = 0
        self.descramble_history = 0
        self.prbs_start = None
        self.counted = 0
        self.locks = []
        self.trace = []

    def outputs(self, regs):
        active = int(bool(regs["enable"] and self.previous_enable
                          and regs["source"] == self.previous_source))
        return (int(self.locked), self.status_code, active, self.phase if self.locked else 0,
                tuple(self.counters))

    def hold(self):
        self.frames = []
        self.locked = False
        self.hunt = [0] * FRAME
        self.misses = 0
        self.run = None

    def classify(self, header):
        for code in (STANDARD, FEC8):
            if header == HEADERS[code]:
                return "exact"
        for code in (STANDARD, FEC8):
            if popcount(header ^ HEADERS[code]) <= NEAR_BITS:
                return "near"
        return "neither"

    def start_frame(self, cycle, source, regs):
        frame = {"t0": cycle, "words": [], "source": source, "prbs": regs["prbs"]}
        if source == 0:
            payload, code = self.payload_store.get(cycle - FRAME, ([0] * FULL_PAYLOAD, STANDARD))
            frame["payload"] = payload
            frame["code"] = code
            injected = regs["every"] or cycle in self.arms
            frame["xor"] = [regs["pattern"] if injected and (regs["mask"] >> w) & 1 else 0
                            for w in range(WORDS)]
        else:
            frame["run"] = self.run
            frame["index"] = len(self.run["headers"]) - 1
            frame["xor"] = [0] * WORDS
        self.frames.append(frame)

    def loop_code(self, run, index):
        codes = run["codes"]
        while len(codes) <= index:
            k = len(codes)
            headers = run["headers"]
            if k == 0:
                codes.append(STANDARD if headers[0] == HEADERS[STANDARD] else FEC8)
                continue
            previous = codes[k - 1]
            target = other(previous)
            ahead = [headers[j] if j < len(headers) else None for j in (k, k + 1, k + 2)]
            exact = sum(1 for h in ahead if h == HEADERS[target])
            codes.append(target if headers[k] != HEADERS[previous] and exact >= 2 else previous)
        return codes[index]

    def count(self, frame):
        words = [w ^ x for w, x in zip(frame["words"], frame["xor"])]
        data = []
        for word in words:
            data += int_to_bytes(word, 4)
        header = (data[0] << 8) | data[1]
        code = frame["code"] if frame["source"] == 0 else self.loop_code(frame["run"], frame["index"])
        codec = CODES[code]
        add = [0] * 8
        add[FRAMES] = 1
        add[HEADER] = int(header != HEADERS[code])
        decoded = []
        for half in (0, 1):
            received = data[2 + half::2]
            word, changed = codec.decode(received)
            if changed is None:
                add[UNCORRECTABLE] += 1
            elif changed > 0:
                add[CORRECTED] += 1
                add[SYMBOLS_FIXED] += changed
            decoded.append(word)
        count = PAYLOAD_BYTES[code]
        payload = [decoded[i % 2][i // 2] for i in range(count)]
        width = 8 * count

        # stream and descrambler
        if self.last_t0 is None or frame["t0"] != self.last_t0 + FRAME:
            self.stream_bits = 0
            self.scramble_history = 0
            self.descramble_history = 0
            self.prbs_start = None
        value = bytes_to_int(payload)
        full = (self.scramble_history << width) | value
        descrambled = (full ^ (full >> SCRAMBLER_TAP) ^ (full >> SCRAMBLER_LENGTH)) & ((1 << width) - 1)
        invalid = max(0, SCRAMBLER_LENGTH - self.stream_bits)
        valid_mask = (1 << max(0, width - invalid)) - 1
        if frame["source"] == 0:
            built = bytes_to_int(frame["payload"][:count])
            add[COMPARE] = popcount((descrambled ^ built) & valid_mask)
        if frame["prbs"]:
            if self.prbs_start is None:
                self.prbs_start = self.stream_bits
            first = max(SCRAMBLER_LENGTH, self.prbs_start) + PRBS_LENGTH - self.stream_bits
            checked = (1 << max(0, width - max(0, first))) - 1
            history = (self.descramble_history << width) | descrambled
            wrong = history ^ (history >> PRBS_TAP) ^ (history >> PRBS_LENGTH)
            add[PRBS] = popcount(wrong & checked)
        else:
            self.prbs_start = None
        self.scramble_history = full & ((1 << SCRAMBLER_LENGTH) - 1)
        self.descramble_history = ((self.descramble_history << width) | descrambled) & (
            (1 << PRBS_LENGTH) - 1)
        self.stream_bits += width
        self.last_t0 = frame["t0"]
        self.counted += 1
        return add, code

    def step(self, cycle, regs, inputs):
        """Advance over one cycle; the outputs of the cycle are read before."""
        active = regs["enable"] and self.previous_enable and regs["source"] == self.previous_source
        if inputs["payload_valid"]:
            self.payload_store[cycle] = (inputs["payload"], inputs["payload_code"])
            self.payload_store.pop(cycle - 3 * FRAME, None)
        if regs["inject_once"]:
            self.arms.add(FRAME * (cycle // FRAME + 2))
        add = [0] * 8
        frame_code = None
        if not active:
            self.hold()
            self.last_t0 = None
        else:
            source = regs["source"]
            word = inputs["loop"] if source else inputs["data"]
            if source == 0:
                if inputs["frame"]:
                    if not self.locked:
                        self.locks.append(cycle)
                    self.locked = True
                    self.phase = 0
                    self.start_frame(cycle, 0, regs)
            elif not self.locked:
                phase = cycle % FRAME
                if (word >> 16) in HEADERS.values():
                    self.hunt[phase] += 1
                else:
                    self.hunt[phase] = 0
                if self.hunt[phase] == 4:
                    self.locked = True
                    self.phase = phase
                    self.hunt = [0] * FRAME
                    self.misses = 0
                    self.run = {"headers": [word >> 16], "codes": []}
                    self.locks.append(cycle)
                    self.trace.append(f"{cycle} lock phase {phase}")
                    self.start_frame(cycle, 1, regs)
            elif cycle % FRAME == self.phase:
                header = word >> 16
                self.run["headers"].append(header)
                if self.classify(header) == "neither":
                    self.misses += 1
                else:
                    self.misses = 0
                if self.misses == 4:
                    self.locked = False
                    self.run = None
                    self.hunt = [0] * FRAME
                    add[LOCK_LOSS] = 1
                    self.trace.append(f"{cycle} unlock")
                else:
                    self.start_frame(cycle, 1, regs)
            for frame in self.frames:
                if len(frame["words"]) < WORDS and cycle >= frame["t0"]:
                    frame["words"].append(word)
            for frame in list(self.frames):
                if frame["t0"] + LATENCY == cycle:
                    frame_add, frame_code = self.count(frame)
                    self.trace.append(f"{frame['t0']} src {frame['source']} code {frame_code} "
                                      f"inj {int(any(frame['xor']))} add {frame_add}")
                    add = [a + b for a, b in zip(add, frame_add)]
                    self.frames.remove(frame)
        if frame_code is not None:
            self.status_code = frame_code
        for j in range(8):
            self.counters[j] = min(SATURATE, self.counters[j] + add[j])
            if (regs["clear"] >> j) & 1:
                self.counters[j] = 0
        self.previous_enable = regs["enable"]
        self.previous_source = regs["source"]


class Program:
    """The hex files: inputs per cycle, payloads and expected output changes."""

    def __init__(self):
        self.lines = []
        self.payload_lines = []
        self.events = []
        self.expected = None
        self.stats = {}
        self.trace = []

    def expect(self, value):
        if value != self.expected:
            locked, code, active, phase, counters = value
            packed = (locked << 134) | (code << 133) | (active << 132) | (phase << 128)
            for j, count in enumerate(counters):
                packed |= count << (16 * j)
            self.events.append(f"{len(self.lines):08x}{packed:036x}")
            self.expected = value

    def line(self, test, resets=0, quiet=0, frame_en=0, strobe=0, payload_valid=0, data=0, loop=0,
             regs=None, payload_code=0, upset=0):
        regs = regs or {}
        value = (TESTS.index(test) << 136) | (resets << 132) | (quiet << 131)
        value |= (frame_en << 130) | (strobe << 129) | (payload_valid << 128)
        value |= (data << 96) | (loop << 64)
        value |= regs.get("pattern", 0) << 32
        value |= regs.get("mask", 0) << 23
        value |= regs.get("clear", 0) << 15
        value |= regs.get("inject_once", 0) << 14
        value |= regs.get("prbs", 0) << 13
        value |= regs.get("every", 0) << 12
        value |= regs.get("source", 0) << 11
        value |= regs.get("enable", 0) << 10
        value |= payload_code << 9
        value |= upset
        self.lines.append(f"{value:036x}")

    def add(self, segment):
        test = segment.test
        for _ in range(RESET_CYCLES):
            self.expect((0, 0, 0, 0, (0,) * 8))
            self.line(test, resets=0xF)
        if segment.clean is None:
            segment.build()
        model = Model()
        reset_state = {"enable": 0, "source": 0, "every": 0, "prbs": 0, "pattern": 0, "mask": 0}
        shadow = dict(reset_state)
        active = dict(shadow)
        pending = None
        quiet_until = -1
        counted = 0
        locks = 0
        trace = []
        for cycle in range(segment.cycles):
            # rst_ni in mid-traffic, which also resets the register file
            if segment.copy_resets.get(cycle, 0) == 0xF:
                assert cycle not in segment.writes
                counted += model.counted
                locks += len(model.locks)
                trace += model.trace
                model = Model()
                shadow = dict(reset_state)
                active = dict(shadow)
                pending = None
                self.expect(model.outputs(active))
                self.line(test, resets=0xF)
                continue

            # register file: shadow writes, loads at enables and pulses
            if cycle % FRAME == 1 and pending is not None:
                active = pending
            if cycle % FRAME == 0:
                pending = dict(shadow)
            regs = dict(active)
            regs["inject_once"] = 0
            regs["clear"] = 0
            for register, value in segment.writes.get(cycle, ()):
                if register == "control":
                    shadow.update(enable=value & 1, source=(value >> 1) & 1, every=(value >> 2) & 1,
                                  prbs=(value >> 3) & 1)
                    regs["inject_once"] |= (value >> 8) & 1
                elif register == "pattern_hi":
                    shadow["pattern"] = (shadow["pattern"] & 0xFFFF) | (value << 16)
                elif register == "pattern_lo":
                    shadow["pattern"] = (shadow["pattern"] & 0xFFFF0000) | value
                elif register == "mask":
                    shadow["mask"] = value & 0x1FF
                else:
                    regs["clear"] |= 1 << register
            self.expect(model.outputs(regs))

            # sources
            data = segment.clean[cycle] ^ segment.errors.get(cycle, 0)
            loop = segment.loop[cycle] if segment.loop is not None else 0
            valid = int(cycle % FRAME == 0 and cycle >= FRAME)
            payload, code = ([0] * FULL_PAYLOAD, STANDARD)
            if valid:
                n = cycle // FRAME - 1
                payload, code = segment.payloads[n]
                seen = segment.seen_payload.get(n, payload)
                self.payload_lines.append(bytes(seen).hex())
                payload = seen
            resets = segment.copy_resets.get(cycle, 0)
            if resets:
                quiet_until = cycle + 4
            upset = segment.upsets.get(cycle, 0)
            inputs = {"data": data, "loop": loop, "frame": segment.strobe[cycle],
                      "payload_valid": valid, "payload": payload, "payload_code": code}
            self.line(test, resets=resets, quiet=int(cycle <= quiet_until or upset != 0),
                      frame_en=int(cycle % FRAME == 0), strobe=segment.strobe[cycle],
                      payload_valid=valid, data=data, loop=loop, regs=regs, payload_code=code,
                      upset=upset)
            model.step(cycle, regs, inputs)
        self.trace.append(f"segment {test} from line {len(self.lines) - segment.cycles}")
        self.trace += trace + model.trace
        stats = self.stats.setdefault(test, [0, 0, 0])
        stats[0] += counted + model.counted
        stats[1] += locks + len(model.locks)
        stats[2] += segment.cycles + RESET_CYCLES
        return model

    def write(self, out):
        out.mkdir(parents=True, exist_ok=True)
        (out / "up_check_stimulus.hex").write_text("\n".join(self.lines) + "\n")
        (out / "up_check_payloads.hex").write_text("\n".join(self.payload_lines) + "\n")
        (out / "up_check_expected.hex").write_text("\n".join(self.events) + "\n")
        (out / "up_check_sizes.hex").write_text(
            f"{len(self.lines):08x}\n{len(self.payload_lines):08x}\n{len(self.events):08x}\n")


CONTROL_ENABLE = 0x1
CONTROL_LOOP = 0x2
CONTROL_EVERY = 0x4
CONTROL_PRBS = 0x8
CONTROL_ONCE = 0x100


def code_runs(rng, count, first, lengths):
    codes = []
    code = first
    while len(codes) < count:
        codes += [code] * rng.choice(lengths)
        code = other(code)
    return codes[:count]


# scenarios

def single_symbol(rng, program):
    # every symbol value at every position of codeword A, with one of codeword B in the same frame
    values = [(symbol, value) for symbol in range(SYMBOLS) for value in range(1, 256)]
    cases = []
    for code in (STANDARD, FEC8):
        partners = list(values)
        rng.shuffle(partners)
        cases += [(code, a, b) for a, b in zip(values, partners)]
    lead = 3
    segment = Segment("single_symbol", len(cases) + lead + 2)
    codes = [STANDARD] * (lead + 1) + [case[0] for case in cases]
    segment.fill(rng, codes)
    segment.write(0, "control", CONTROL_ENABLE)
    for index, (code, a, b) in enumerate(cases):
        frame = lead + 2 + index
        assert segment.frame_code(frame) == code
        for half, (symbol, value) in enumerate((a, b)):
            word, mask = symbol_error(half, symbol, value)
            segment.error(frame, word, mask)
    program.add(segment)


def random_errors(rng, program, beyond, frames):
    test = "random_beyond_t" if beyond else "random_within_t"
    segment = Segment(test, frames + 4)
    prbs = PrbsSource(rng) if beyond else None
    segment.fill(rng, code_runs(rng, segment.payload_count(), STANDARD, (1, 2, 5, 40)), prbs)
    segment.write(0, "control", CONTROL_ENABLE | (CONTROL_PRBS if beyond else 0))
    for frame in range(3, frames + 3):
        code = CODES[segment.frame_code(frame)]
        t = code.t
        if beyond and frame % 8 == 0:
            # t + 1 symbols of a weight 2t + 1 codeword, so the word lies within t of another one
            half = rng.randrange(2)
            weight = 0
            while weight != 2 * t + 1:
                data = [0] * code.data_bytes
                data[rng.randrange(code.data_bytes)] = rng.randrange(1, 256)
                nearest = code.encode(data)
                weight = sum(1 for value in nearest if value)
            positions = [j for j in range(SYMBOLS) if nearest[j]]
            for symbol in rng.sample(positions, t + 1):
                word, mask = symbol_error(half, symbol, nearest[symbol])
                segment.error(frame, word, mask)
            continue
        for half in (0, 1):
            if beyond:
                count = rng.randint(t + 1, 8) if half == 0 or rng.random() < 0.5 else rng.randint(0, t)
            else:
                count = rng.randint(1, t) if rng.random() < 0.8 else 0
            for symbol in rng.sample(range(SYMBOLS), count):
                word, mask = symbol_error(half, symbol, rng.randrange(1, 256))
                segment.error(frame, word, mask)
    program.add(segment)


def flip_bits(rng, value, count, width=16):
    for position in rng.sample(range(width), count):
        value ^= 1 << position
    return value


def far_header(rng):
    while True:
        value = rng.randrange(1 << 16)
        if all(popcount(value ^ h) > NEAR_BITS for h in HEADERS.values()):
            return value


def header_cases(rng, program):
    # internal source
    segment = Segment("header", 320)
    segment.fill(rng, code_runs(rng, segment.payload_count(), STANDARD, (3, 7, 20)))
    segment.write(5, "control", CONTROL_ENABLE)
    for frame in range(3, 310):
        code = segment.frame_code(frame)
        kind = rng.randrange(6)
        if kind == 0:
            header = flip_bits(rng, HEADERS[code], rng.randint(1, 3))
        elif kind == 1:
            header = flip_bits(rng, HEADERS[other(code)], rng.randint(0, 3))
        elif kind == 2:
            header = far_header(rng)
        else:
            continue
        segment.error(frame, 0, (header ^ HEADERS[code]) << 16)
    program.add(segment)

    # loopback source, never four neithers in a row
    segment = Segment("header", 320)
    segment.fill(rng, code_runs(rng, segment.payload_count(), FEC8, (12, 30)))
    clean = segment.build()
    loop = delayed(clean, 4)
    run = 0
    for frame in range(12, 310):
        t0 = FRAME * frame + FRAME + 4
        code_header = loop[t0] >> 16
        kind = rng.randrange(5)
        if kind == 0 and run < 3:
            header = far_header(rng)
            run += 1
        elif kind == 1:
            header = flip_bits(rng, code_header, rng.randint(1, 3))
            run = 0
        else:
            run = 0
            continue
        loop[t0] = (loop[t0] & 0xFFFF) | (header << 16)
    segment.loop = loop
    segment.write(3, "control", CONTROL_ENABLE | CONTROL_LOOP)
    program.add(segment)


def injection(rng, program):
    segment = Segment("injection", 420)
    segment.fill(rng, code_runs(rng, segment.payload_count(), STANDARD, (10, 25)))
    # enable and inject once in one write, then targeted patterns
    segment.write(2, "pattern_lo", 0x5A00)
    segment.write(2, "mask", 0x006)
    segment.write(4, "control", CONTROL_ENABLE | CONTROL_ONCE)
    cycle = 60
    while cycle < FRAME * 400:
        kind = rng.randrange(5)
        if kind == 0:
            # t or t + 1 symbols of codeword A, lane 2 of words 1 to 8
            segment.write(cycle, "pattern_hi", 0)
            segment.write(cycle + 1, "pattern_lo", rng.randrange(1, 256) << 8)
            words = rng.sample(range(1, 9), rng.choice((2, 3, 4, 5)))
            segment.write(cycle + 2, "mask", sum(1 << w for w in words))
        elif kind == 1:
            segment.write(cycle, "pattern_hi", rng.randrange(1 << 16))
            segment.write(cycle + 1, "pattern_lo", rng.randrange(1 << 16))
            segment.write(cycle + 2, "mask", rng.randrange(1 << 9))
        elif kind == 2:
            segment.write(cycle, "control", CONTROL_ENABLE | CONTROL_EVERY)
        elif kind == 3:
            segment.write(cycle, "control", CONTROL_ENABLE)
        else:
            segment.write(cycle, "control", CONTROL_ENABLE | CONTROL_ONCE |
                          (CONTROL_EVERY if rng.random() < 0.3 else 0))
        cycle += rng.randrange(5, 60)
    program.add(segment)

    # once at every phase of the write, and an arm whose frame is not taken
    segment = Segment("injection", 160)
    segment.fill(rng, [FEC8] * segment.payload_count())
    segment.write(0, "pattern_lo", 0x0000_00C3)
    segment.write(0, "mask", 0x1FF)
    segment.write(0, "control", CONTROL_ENABLE)
    for phase in range(FRAME):
        segment.write(FRAME * (8 + 12 * phase) + phase, "control", CONTROL_ENABLE | CONTROL_ONCE)
    # two arms outstanding at once, for consecutive frames
    segment.write(FRAME * 110 + 5, "control", CONTROL_ENABLE | CONTROL_ONCE)
    segment.write(FRAME * 111 + 1, "control", CONTROL_ENABLE | CONTROL_ONCE)
    segment.write(FRAME * 120 + 3, "control", CONTROL_ONCE)
    segment.write(FRAME * 130 + 5, "control", CONTROL_ENABLE | CONTROL_ONCE)
    segment.write(FRAME * 140 + 5, "control", CONTROL_ENABLE | CONTROL_LOOP | CONTROL_ONCE)
    segment.write(FRAME * 150 + 5, "control", CONTROL_ENABLE | CONTROL_ONCE)
    segment.loop = delayed(segment.build(), 0)
    program.add(segment)


def loop_lock(rng, program):
    for delay in list(range(FRAME)) + [9, 13, 22, 40]:
        segment = Segment("loop_lock", 60)
        segment.fill(rng, code_runs(rng, segment.payload_count(), rng.randrange(2), (6, 30)),
                     PrbsSource(rng))
        segment.loop = delayed(segment.build(), delay)
        start = rng.randrange(FRAME * 3)
        segment.write(start, "control", CONTROL_ENABLE | CONTROL_LOOP | CONTROL_PRBS)
        # hunt again from another phase
        off = FRAME * 30 + rng.randrange(FRAME)
        again = off + FRAME + rng.randrange(FRAME)
        segment.write(off, "control", 0)
        segment.write(again, "control", CONTROL_ENABLE | CONTROL_LOOP | CONTROL_PRBS)
        model = program.add(segment)
        # the lock bound, on the model: hunting from cycle s on a clean stream locks by s + 36
        hunts = [FRAME * (start // FRAME + 1) + 2, FRAME * (again // FRAME + 1) + 2]
        for hunt, lock in zip(hunts, model.locks):
            first = max(hunt, delay + FRAME)
            if lock + 1 > first + 36:
                raise SystemExit(f"loop_lock scenario: delay {delay} locked late")


def damage(loop, t0, header):
    loop[t0] = (loop[t0] & 0xFFFF) | (header << 16)


def loop_unlock(rng, program):
    segment = Segment("loop_unlock", 300)
    segment.fill(rng, [STANDARD] * segment.payload_count())
    clean = segment.build()
    delay = 6
    loop = delayed(clean, delay)

    def t0(frame):
        return FRAME * frame + FRAME + delay

    # three misses keep the lock, a near header resets the count, four unlock
    for frame in (20, 21, 22):
        damage(loop, t0(frame), far_header(rng))
    for frame in (30, 31, 33, 34, 35):
        damage(loop, t0(frame), far_header(rng))
    damage(loop, t0(32), flip_bits(rng, HEADERS[STANDARD], 3))
    for frame in (50, 51, 52, 53):
        damage(loop, t0(frame), far_header(rng))
    for frame in (70, 71, 72, 73, 74, 75):
        damage(loop, t0(frame), far_header(rng))
    segment.loop = loop
    segment.write(1, "control", CONTROL_ENABLE | CONTROL_LOOP)
    # clear the lock loss count in the cycle it advances
    segment.write(t0(73), LOCK_LOSS)
    program.add(segment)

    # a dropped word, a repeated word, then another drop
    segment = Segment("loop_unlock", 200)
    segment.fill(rng, code_runs(rng, segment.payload_count(), FEC8, (9, 40)), PrbsSource(rng))
    clean = segment.build()
    segment.loop = delayed(clean, 2, drop={FRAME * 30 + 4, FRAME * 130 + 8}, repeat={FRAME * 80 + 1})
    segment.write(0, "control", CONTROL_ENABLE | CONTROL_LOOP | CONTROL_PRBS)
    program.add(segment)


def loop_code(rng, program):
    """Code changes on the loopback source with damaged headers at each case."""
    cases = ("clean", "last_near", "last_neither", "first_near", "first_neither", "second",
             "third", "first_old", "first_and_second", "isolated_near", "isolated_other",
             "two_other")
    for first in (STANDARD, FEC8):
        for prbs in (False, True):
            per_case = 24
            segment = Segment("loop_code", per_case * len(cases) + 10)
            codes = []
            code = first
            for _ in cases:
                codes += [code] * 12
                code = other(code)
                codes += [code] * 12
            codes += [code] * 40
            source = PrbsSource(rng) if prbs else None
            segment.fill(rng, codes, source)
            clean = segment.build()
            delay = rng.randrange(1, 30)
            loop = delayed(clean, delay)
            for index, case in enumerate(cases):
                # payload n is in frame n + 1, so the first frame in the new code is this one
                change = per_case * index + 12 + 1
                old = segment.frame_code(change - 1)
                new = segment.frame_code(change)
                assert old != new

                def at(frame):
                    return FRAME * frame + FRAME + delay

                if case == "last_near":
                    damage(loop, at(change - 1), flip_bits(rng, HEADERS[old], 2))
                elif case == "last_neither":
                    damage(loop, at(change - 1), far_header(rng))
                elif case == "first_near":
                    damage(loop, at(change), flip_bits(rng, HEADERS[new], 1))
                elif case == "first_neither":
                    damage(loop, at(change), far_header(rng))
                elif case == "second":
                    damage(loop, at(change + 1), flip_bits(rng, HEADERS[new], 3))
                elif case == "third":
                    damage(loop, at(change + 2), far_header(rng))
                elif case == "first_old":
                    damage(loop, at(change), HEADERS[old])
                elif case == "first_and_second":
                    damage(loop, at(change), far_header(rng))
                    damage(loop, at(change + 1), flip_bits(rng, HEADERS[new], 2))
                elif case == "isolated_near":
                    damage(loop, at(change - 6), flip_bits(rng, HEADERS[old], 3))
                elif case == "isolated_other":
                    damage(loop, at(change - 6), HEADERS[new])
                elif case == "two_other":
                    damage(loop, at(change - 7), HEADERS[new])
                    damage(loop, at(change - 5), HEADERS[new])
            segment.loop = loop
            segment.write(2, "control", CONTROL_ENABLE | CONTROL_LOOP | (CONTROL_PRBS if prbs else 0))
            program.add(segment)


def internal_code(rng, program):
    segment = Segment("internal_code", 500)
    source = PrbsSource(rng)
    segment.fill(rng, code_runs(rng, segment.payload_count(), STANDARD, (1, 1, 2, 3, 17)), source)
    segment.write(7, "control", CONTROL_ENABLE | CONTROL_PRBS)
    # mismatching payload bits, some in the first frame after a gap
    for n in rng.sample(range(10, 480), 60):
        payload, code = segment.payloads[n]
        seen = list(payload)
        byte = rng.randrange(PAYLOAD_BYTES[code])
        seen[byte] ^= 1 << rng.randrange(8)
        segment.seen_payload[n] = seen
    # PRBS errors in the source, and frames with the check off
    for n in rng.sample(range(10, 480), 40):
        payload, code = segment.payloads[n]
        payload[rng.randrange(PAYLOAD_BYTES[code])] ^= 1 << rng.randrange(8)
    for frame in rng.sample(range(10, 480), 30):
        segment.error(frame, rng.randrange(1, 9), rng.randrange(1, 1 << 32))
    for cycle in sorted(rng.sample(range(200, 4300), 14)):
        segment.write(cycle, "control", CONTROL_ENABLE | (CONTROL_PRBS if rng.random() < 0.6 else 0))
    segment.write(FRAME * 250 + 4, "control", 0)
    segment.write(FRAME * 252 + 6, "control", CONTROL_ENABLE | CONTROL_PRBS)
    for n in range(250, 256):
        payload, code = segment.payloads[n]
        seen = list(payload)
        seen[0] ^= 0x80
        seen[PAYLOAD_BYTES[code] - 1] ^= 0x01
        segment.seen_payload[n] = seen
    program.add(segment)


def activity(rng, program):
    # enable, disable and source switch with writes at every phase
    segment = Segment("activity", 700)
    segment.fill(rng, code_runs(rng, segment.payload_count(), STANDARD, (4, 30)), PrbsSource(rng))
    clean = segment.build()
    segment.loop = delayed(clean, 3)
    settings = (CONTROL_ENABLE, 0, CONTROL_ENABLE | CONTROL_LOOP, CONTROL_ENABLE,
                CONTROL_LOOP, CONTROL_ENABLE | CONTROL_LOOP | CONTROL_PRBS, CONTROL_ENABLE | CONTROL_PRBS)
    cycle = 0
    for step in range(60):
        phase = step % FRAME
        cycle = FRAME * (cycle // FRAME + rng.choice((1, 2, 7, 12))) + phase
        segment.write(cycle, "control", settings[rng.randrange(len(settings))])
        if rng.random() < 0.2:
            # a second write before the first has loaded replaces it
            segment.write(cycle + rng.randrange(1, FRAME - phase + 1), "control",
                          settings[rng.randrange(len(settings))])
    program.add(segment)

    # a write in the enable cycle loads one frame later
    segment = Segment("activity", 60)
    segment.fill(rng, [STANDARD] * segment.payload_count())
    segment.write(FRAME * 4, "control", CONTROL_ENABLE)
    segment.write(FRAME * 30, "control", 0)
    segment.write(FRAME * 30 + 8, "control", CONTROL_ENABLE)
    program.add(segment)


def saturation(rng, program):
    segment = Segment("saturation", 420)
    source = PrbsSource(rng)
    segment.fill(rng, [STANDARD] * segment.payload_count(), source)
    for n, (payload, code) in enumerate(segment.payloads):
        segment.payloads[n] = ([b ^ 0xFF for b in payload], code)
        segment.seen_payload[n] = payload
    segment.write(0, "control", CONTROL_ENABLE | CONTROL_PRBS)
    # first frame counted: word 0 in cycle 18, counted in 72
    for frame, offset in ((360, 0), (364, -1), (368, 1), (372, 0)):
        counted = FRAME * frame + FRAME + LATENCY
        segment.write(counted + offset, COMPARE)
        segment.write(counted + offset, FRAMES)
    segment.write(FRAME * 380 + FRAME + LATENCY, PRBS)
    program.add(segment)


def copy_reset(rng, program):
    segment = Segment("copy_reset", 120)
    segment.fill(rng, code_runs(rng, segment.payload_count(), STANDARD, (5, 9)))
    segment.loop = delayed(segment.build(), 7)
    segment.write(0, "control", CONTROL_ENABLE)
    for counter in range(8):
        segment.write(counter, counter)
    for frame in range(3, 110):
        if rng.random() < 0.3:
            word, mask = symbol_error(rng.randrange(2), rng.randrange(SYMBOLS), rng.randrange(1, 256))
            segment.error(frame, word, mask)
    for index, cycle in enumerate((FRAME * 20 + 3, FRAME * 40 + 7, FRAME * 60 + 2)):
        segment.copy_resets[cycle] = 1 << index
        segment.copy_resets[cycle + 1] = 1 << index
    segment.write(FRAME * 70, "control", CONTROL_ENABLE | CONTROL_LOOP)
    segment.copy_resets[FRAME * 90 + 5] = 0x2
    program.add(segment)


def copy_upsets(rng, program):
    # one copy of every voted cell flipped for a cycle under traffic, once per copy, on the
    # internal source and then on the loopback source; the vote must hide every one
    segment = Segment("copy_upsets", 2 * 3 * UPSET_SITES + 40)
    segment.fill(rng, code_runs(rng, segment.payload_count(), STANDARD, (4, 9)), PrbsSource(rng))
    segment.loop = delayed(segment.build(), 4)
    segment.write(0, "control", CONTROL_ENABLE | CONTROL_PRBS)
    segment.write(1, "mask", 0x002)
    segment.write(2, "pattern_lo", 0x0100)
    half = 3 * UPSET_SITES + 12
    segment.write(FRAME * 20 + 4, "control", CONTROL_ENABLE | CONTROL_PRBS | CONTROL_EVERY)
    segment.write(FRAME * half, "control", CONTROL_ENABLE | CONTROL_LOOP | CONTROL_PRBS)
    for frame in range(3, 2 * half - 4):
        if rng.random() < 0.4:
            word, mask = symbol_error(rng.randrange(2), rng.randrange(SYMBOLS), rng.randrange(1, 256))
            segment.error(frame, word, mask)
    for start in (6, half + 8):
        for copy in range(3):
            for site in range(1, UPSET_SITES + 1):
                frame = start + copy * UPSET_SITES + site - 1
                segment.upsets[FRAME * frame + rng.randrange(1, FRAME)] = site + 32 * copy
    program.add(segment)


def poly_multiply(a, b):
    product = [0] * (len(a) + len(b) - 1)
    for i, x in enumerate(a):
        for j, y in enumerate(b):
            product[i + j] ^= gf_multiply(x, y)
    return product


def outside_pattern(rng, code):
    """Symbols 0 to 16 of a full-length codeword of degree 17, whose syndromes are those of one
    error at degree 17, the position just ahead of the shortened codeword."""
    parity = CODES[code].parity_bytes
    message = [rng.randrange(1, 256)] + [rng.randrange(256) for _ in range(SYMBOLS - parity)]
    full = poly_multiply(message, GENERATORS[code])
    assert len(full) == SYMBOLS + 1 and full[0] != 0
    return full[1:]


def outside_root(rng, program):
    # locators with a root at degree 17, alone and beside t - 1 errors in the codeword
    cases = []
    for code in (STANDARD, FEC8):
        for extra in range(CODES[code].t):
            cases += [(code, extra)] * 6
    rng.shuffle(cases)
    lead = 3
    segment = Segment("outside_root", len(cases) + lead + 2)
    segment.fill(rng, [STANDARD] * (lead + 1) + [case[0] for case in cases])
    segment.write(0, "control", CONTROL_ENABLE)
    for index, (code, extra) in enumerate(cases):
        frame = lead + 2 + index
        half = rng.randrange(2)
        pattern = outside_pattern(rng, code)
        for symbol in rng.sample(range(SYMBOLS), extra):
            pattern[symbol] ^= rng.randrange(1, 256)
        zero = CODES[code].encode([0] * CODES[code].data_bytes)
        assert CODES[code].decode([a ^ b for a, b in zip(zero, pattern)])[1] is None
        for symbol, value in enumerate(pattern):
            if value:
                word, mask = symbol_error(half, symbol, value)
                segment.error(frame, word, mask)
        # the other codeword corrected at t in half of the frames
        if rng.random() < 0.5:
            for symbol in rng.sample(range(SYMBOLS), CODES[code].t):
                word, mask = symbol_error(1 - half, symbol, rng.randrange(1, 256))
                segment.error(frame, word, mask)
    program.add(segment)


def clear_add(rng, program):
    # every counter cleared one cycle before, in and one cycle after a cycle that adds to it
    segment = Segment("clear_add", 40)
    segment.fill(rng, code_runs(rng, segment.payload_count(), FEC8, (3, 5)), PrbsSource(rng))
    segment.write(0, "control", CONTROL_ENABLE | CONTROL_PRBS)
    for frame in range(3, 38):
        code = segment.frame_code(frame)
        segment.error(frame, 0, (1 << rng.randrange(16)) << 16)
        for symbol in rng.sample(range(SYMBOLS), CODES[code].t):
            word, mask = symbol_error(0, symbol, rng.randrange(1, 256))
            segment.error(frame, word, mask)
        for symbol in rng.sample(range(SYMBOLS), 8):
            word, mask = symbol_error(1, symbol, rng.randrange(1, 256))
            segment.error(frame, word, mask)
    frame = 5
    for counter in range(LOCK_LOSS):
        for offset in (-1, 0, 1):
            segment.write(FRAME * frame + FRAME + LATENCY + offset, counter)
            frame += 1
    for counter in range(8):
        segment.write(FRAME * 34 + FRAME + LATENCY, counter)
    program.add(segment)

    # the lock loss count, cleared around each unlock
    segment = Segment("clear_add", 70)
    segment.fill(rng, [STANDARD] * segment.payload_count())
    delay = 5
    loop = delayed(segment.build(), delay)
    segment.write(0, "control", CONTROL_ENABLE | CONTROL_LOOP)
    for first, offset in ((12, -1), (32, 0), (52, 1)):
        for frame in range(first, first + 4):
            damage(loop, FRAME * frame + FRAME + delay, far_header(rng))
        segment.write(FRAME * (first + 3) + FRAME + delay + offset, LOCK_LOSS)
    segment.loop = loop
    program.add(segment)


def chip_reset(rng, program):
    # rst_ni in mid-traffic on each source, with accesses in the first cycle after it
    segment = Segment("chip_reset", 150)
    segment.fill(rng, code_runs(rng, segment.payload_count(), FEC8, (4, 11)), PrbsSource(rng))
    delay = 4
    segment.loop = delayed(segment.build(), delay)
    segment.write(0, "control", CONTROL_ENABLE | CONTROL_PRBS)
    for frame in range(3, 140):
        if rng.random() < 0.5:
            word, mask = symbol_error(rng.randrange(2), rng.randrange(SYMBOLS), rng.randrange(1, 256))
            segment.error(frame, word, mask)
    # internal source, the reset beginning in mid-frame
    for cycle in range(FRAME * 40 - 7, FRAME * 40):
        segment.copy_resets[cycle] = 0xF
    segment.write(FRAME * 40, "control", CONTROL_ENABLE | CONTROL_ONCE)
    segment.write(FRAME * 40 + 1, "pattern_lo", 0x00A5)
    segment.write(FRAME * 40 + 2, "mask", 0x1FE)
    segment.write(FRAME * 40 + 3, "pattern_hi", 0x3C00)
    segment.write(FRAME * 60, "control", CONTROL_ENABLE | CONTROL_LOOP | CONTROL_PRBS)
    # loopback source, locked, then a counter clear in the first cycle
    for cycle in range(FRAME * 100 - RESET_CYCLES, FRAME * 100):
        segment.copy_resets[cycle] = 0xF
    segment.write(FRAME * 100, FRAMES)
    segment.write(FRAME * 100 + 1, "control", CONTROL_ENABLE | CONTROL_LOOP)
    program.add(segment)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True, type=pathlib.Path)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--random-frames", type=int, default=2000)
    parser.add_argument("--trace", type=pathlib.Path, help="list every counted frame in this file")
    args = parser.parse_args()

    rng = random.Random(args.seed)
    program = Program()
    single_symbol(rng, program)
    random_errors(rng, program, False, args.random_frames * 2)
    random_errors(rng, program, True, args.random_frames * 2)
    header_cases(rng, program)
    injection(rng, program)
    loop_lock(rng, program)
    loop_unlock(rng, program)
    loop_code(rng, program)
    internal_code(rng, program)
    activity(rng, program)
    saturation(rng, program)
    copy_reset(rng, program)
    outside_root(rng, program)
    clear_add(rng, program)
    chip_reset(rng, program)
    copy_upsets(rng, program)
    program.write(args.out)
    if args.trace:
        args.trace.write_text("\n".join(program.trace) + "\n")
    for test, (frames, locks, cycles) in program.stats.items():
        print(f"check_ref: {test}: {cycles} cycles, {frames} frames counted, {locks} locks")
    print(f"check_ref: {len(program.lines)} cycles, {len(program.events)} output changes "
          f"written to {args.out}")


if __name__ == "__main__":
    main()
