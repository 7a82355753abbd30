import random
from functools import lru_cache
from itertools import combinations

import pytest
import reedsolo

from fel_check import (ADDR_CHECK_CONTROL, ADDR_CHECK_COUNTER_BASE, ADDR_CHECK_MASK,
                       ADDR_CHECK_PATTERN_HI, ADDR_CHECK_PATTERN_LO, ADDR_CHECK_STATUS,
                       CHECK_COUNTERS, UNCORRECTABLE, BoundedDecoder, CheckUnit)
from fel_codes import GF_EXP, GF_LOG, gf_mul, rs_syndromes
from fel_fec import ENCODERS, FEC8, PAYLOAD_SIZES, STANDARD, encode_frames
from fel_prbs import Prbs31

STANDARD_HEADER = 0xF628
FEC8_HEADER = 0xF990
HEADER_OF = {STANDARD: STANDARD_HEADER, FEC8: FEC8_HEADER}
LIMIT = {STANDARD: 2, FEC8: 4}
DATA = {STANDARD: 13, FEC8: 9}
NEITHER = 0x0000
NEAR = STANDARD_HEADER ^ 0x0007

ENABLE = 0x001
LOOPBACK = 0x002
EVERY = 0x004
PRBS = 0x008
ONCE = 0x100

LOCKED = 0x1
CODE = 0x2
ACTIVE = 0x4

COUNTER = {name: ADDR_CHECK_COUNTER_BASE + index for index, name in enumerate(CHECK_COUNTERS)}


# independent decoding oracle

def _solve(rows, columns):
    # gaussian elimination over gf(2^8) of an overdetermined system, None if inconsistent
    rows = [list(row) for row in rows]
    rank = 0
    for column in range(columns):
        pivot = next((index for index in range(rank, len(rows)) if rows[index][column]), None)
        if pivot is None:
            continue
        rows[rank], rows[pivot] = rows[pivot], rows[rank]
        inverse = GF_EXP[255 - GF_LOG[rows[rank][column]]]
        rows[rank] = [gf_mul(inverse, value) for value in rows[rank]]
        for index in range(len(rows)):
            factor = rows[index][column]
            if index != rank and factor:
                rows[index] = [a ^ gf_mul(factor, b) for a, b in zip(rows[index], rows[rank])]
        rank += 1
    if any(row[columns] for row in rows[rank:]):
        return None
    return [row[columns] for row in rows[:columns]]


@lru_cache(maxsize=None)
def oracle(received, code):
    """Symbols changed by a bounded-distance decoder, or UNCORRECTABLE."""
    parity = 2 * LIMIT[code]
    syndromes = rs_syndromes(list(received), parity)
    if not any(syndromes):
        return 0
    for size in range(1, LIMIT[code] + 1):
        for positions in combinations(range(17), size):
            system = [[GF_EXP[(power * (16 - position)) % 255] for position in positions]
                      + [syndromes[power]] for power in range(parity)]
            values = _solve(system, size)
            if values is not None and all(values):
                return size
    return UNCORRECTABLE


def descrambled_flips(flips, length):
    out = set()
    for position in flips:
        for shift in (0, 39, 58):
            if position + shift < length:
                out ^= {position + shift}
    return out


def prbs_payloads(count, flips=()):
    generator = Prbs31()
    payloads = [bytearray(generator.take(26)) for _ in range(count)]
    for n, bit in flips:
        payloads[n][bit // 8] ^= 0x80 >> (bit % 8)
    return [bytes(payload) for payload in payloads]


class Bench:
    """Uplink frame m has its word 0 in cycle 9m + 9 and carries payload m - 1."""

    def __init__(self, codes, payloads=None, seed=1, delay=None):
        rng = random.Random(seed)
        self.codes = list(codes)
        self.payloads = payloads or [bytes(rng.randrange(256) for _ in range(PAYLOAD_SIZES[code]))
                                     for code in self.codes]
        self.frames = encode_frames(self.payloads, self.codes, len(self.codes) + 1)
        self.delay = delay
        self.headers = {}
        self.override = {}
        self.writes = []
        self.unit = CheckUnit()

    def word(self, cycle):
        frame, index = divmod(cycle - 9, 9)
        if cycle < 9 or frame >= len(self.frames):
            return 0, False
        return int.from_bytes(bytes(self.frames[frame, 4 * index:4 * index + 4]), "big"), index == 0

    def loop(self, cycle):
        if cycle in self.override:
            return self.override[cycle]
        if self.delay is None:
            return None
        value, start = self.word(cycle - self.delay)
        frame = (cycle - self.delay - 9) // 9
        if start and frame in self.headers:
            value = (self.headers[frame] << 16) | (value & 0xFFFF)
        return value

    def write(self, cycle, address, data):
        self.writes.append((cycle, address, data))

    def run(self, cycles=None):
        # long enough to count the last frame, short of counting the zero words after it
        end = cycles if cycles is not None else 9 * len(self.frames) + 63 + (self.delay or 0)
        writes = sorted(self.writes, key=lambda entry: entry[0])
        for cycle in range(end):
            while writes and writes[0][0] == cycle:
                _, address, data = writes.pop(0)
                self.unit.write(address, data, cycle)
            n = cycle // 9 - 1
            if cycle % 9 == 0 and 0 <= n < len(self.codes):
                self.unit.payload(n, self.payloads[n].ljust(26, b"\0"), self.codes[n])
            self.unit.up_word(cycle, *self.word(cycle))
            loop = self.loop(cycle)
            if loop is not None:
                self.unit.loop_word(cycle, loop)
        return self

    def count(self, name, cycle):
        return self.unit.read(COUNTER[name], cycle)

    def status(self, cycle):
        return self.unit.read(ADDR_CHECK_STATUS, cycle)

    def frames_by_t0(self):
        return {frame.t0: frame for frame in self.unit.frames()}

    def received(self, frame, lane, words=None):
        data = bytes(self.frames[frame]) if words is None else b"".join(
            word.to_bytes(4, "big") for word in words)
        return tuple(data[2 + lane::2])


def injected_words(bench, frame, pattern, mask):
    words = [int.from_bytes(bytes(bench.frames[frame, 4 * index:4 * index + 4]), "big")
             for index in range(9)]
    return [word ^ pattern if mask >> index & 1 else word for index, word in enumerate(words)]


# activity

def test_activity_window_and_counting_latency():
    bench = Bench([STANDARD] * 40)
    bench.write(20, ADDR_CHECK_CONTROL, ENABLE)
    bench.write(300, ADDR_CHECK_CONTROL, 0)
    bench.run()

    # enable loaded at enable 3, disable at enable 34
    assert not bench.status(28) & ACTIVE
    assert bench.status(29) & ACTIVE
    assert bench.status(306) & ACTIVE
    assert not bench.status(307) & ACTIVE

    t0s = [frame.t0 for frame in bench.unit.frames()]
    assert t0s == list(range(36, 252 + 1, 9))
    assert bench.count("CHECK_FRAMES", 90) == 0
    assert bench.count("CHECK_FRAMES", 91) == 1
    assert bench.count("CHECK_FRAMES", 306) == 24
    assert bench.count("CHECK_FRAMES", 307) == 25
    assert bench.count("CHECK_FRAMES", 600) == 25
    assert all(frame.codewords == (0, 0) and frame.compare == 0 for frame in bench.unit.frames())
    assert bench.count("CHECK_HEADER", 600) == 0

    # locked from the cycle after the first word 0, low after the first cycle held in reset
    assert not bench.status(36) & LOCKED
    assert bench.status(37) & LOCKED
    assert bench.status(307) & LOCKED
    assert not bench.status(308) & LOCKED


def test_write_in_an_enable_cycle_loads_one_enable_later():
    bench = Bench([STANDARD] * 20)
    bench.write(27, ADDR_CHECK_CONTROL, ENABLE)
    bench.run()
    assert not bench.status(37) & ACTIVE
    assert bench.status(38) & ACTIVE
    assert bench.unit.frames()[0].t0 == 45


def test_source_change_holds_the_unit_in_reset_for_one_cycle():
    bench = Bench([STANDARD] * 40, delay=0)
    bench.write(20, ADDR_CHECK_CONTROL, ENABLE)
    bench.write(200, ADDR_CHECK_CONTROL, ENABLE | LOOPBACK)
    bench.run()

    # source change loaded at enable 23, cycle 208 held in reset
    assert bench.status(207) & ACTIVE
    assert not bench.status(208) & ACTIVE
    assert bench.status(209) & ACTIVE
    frames = bench.unit.frames()
    internal = [frame.t0 for frame in frames if frame.source == "internal"]
    loopback = [frame.t0 for frame in frames if frame.source == "loopback"]
    assert internal == list(range(36, 207 - 54 + 1, 9))

    # headers of the delayed copy at 216, 225, 234 and 243
    assert loopback[0] == 243
    assert not bench.status(243) & LOCKED
    assert bench.status(244) == LOCKED | ACTIVE


# injection

@pytest.mark.parametrize("code", [STANDARD, FEC8])
@pytest.mark.parametrize("extra", [0, 1])
def test_inject_once_t_and_t_plus_one_symbols(code, extra):
    symbols = LIMIT[code] + extra
    mask = (1 << symbols) - 1
    bench = Bench([code] * 24)
    bench.write(20, ADDR_CHECK_PATTERN_LO, 0xFFFF)
    bench.write(20, ADDR_CHECK_MASK, mask)
    bench.write(20, ADDR_CHECK_CONTROL, ENABLE | ONCE)
    bench.write(100, ADDR_CHECK_CONTROL, ENABLE | ONCE)
    bench.run()
    frames = bench.frames_by_t0()

    # the first frame taken and the frame at 9(e + 1) for the write at 100
    assert [t0 for t0, frame in frames.items() if frame.injected] == [36, 117]

    bits = 16 * DATA[code]
    flips = {32 * index + bit for index in range(symbols) for bit in range(16)}
    errors = descrambled_flips(flips, 2 * bits)
    expected_compare = {}
    for t0, first in ((36, True), (117, False)):
        frame = t0 // 9 - 1
        words = injected_words(bench, frame, 0x0000FFFF, mask)
        outcome = tuple(oracle(bench.received(frame, lane, words), code) for lane in range(2))
        assert frames[t0].codewords == outcome
        if extra == 0:
            assert outcome == (symbols, symbols)
        else:
            assert outcome == (UNCORRECTABLE, UNCORRECTABLE)
            expected_compare[t0] = len([bit for bit in errors if bit < bits and (bit >= 58 or not first)])
            expected_compare[t0 + 9] = len([bit for bit in errors if bit >= bits])

    for t0, frame in frames.items():
        assert frame.compare == expected_compare.get(t0, 0), t0
        if t0 not in (36, 117):
            assert frame.codewords == (0, 0)
    end = max(frames) + 55
    assert bench.count("CHECK_CORRECTED", end) == (4 if extra == 0 else 0)
    assert bench.count("CHECK_SYMBOLS", end) == (4 * symbols if extra == 0 else 0)
    assert bench.count("CHECK_UNCORRECTABLE", end) == (0 if extra == 0 else 4)
    assert bench.count("CHECK_COMPARE", end) == sum(expected_compare.values())
    assert bench.count("CHECK_HEADER", end) == 0


def test_inject_once_is_dropped_when_its_frame_is_not_taken():
    bench = Bench([STANDARD] * 30, delay=0)
    bench.write(20, ADDR_CHECK_MASK, 0x1FF)
    bench.write(20, ADDR_CHECK_PATTERN_LO, 0x0001)
    bench.write(100, ADDR_CHECK_CONTROL, ONCE)
    bench.write(120, ADDR_CHECK_CONTROL, ENABLE)
    bench.write(200, ADDR_CHECK_CONTROL, ENABLE | LOOPBACK | ONCE | EVERY)
    bench.run()
    frames = bench.unit.frames()
    assert frames and not any(frame.injected for frame in frames)
    assert bench.count("CHECK_CORRECTED", 400) == 0


def test_inject_every_frame_follows_the_active_copy_at_word_0():
    bench = Bench([STANDARD] * 40)
    bench.write(20, ADDR_CHECK_PATTERN_HI, 0x0001)
    bench.write(20, ADDR_CHECK_PATTERN_LO, 0x00FF)
    bench.write(20, ADDR_CHECK_MASK, 0x002)
    bench.write(20, ADDR_CHECK_CONTROL, ENABLE | EVERY)
    bench.write(150, ADDR_CHECK_MASK, 0x001)
    bench.write(150, ADDR_CHECK_PATTERN_LO, 0x0000)
    bench.write(200, ADDR_CHECK_CONTROL, ENABLE)
    bench.run()
    frames = bench.frames_by_t0()

    # mask loaded at enable 17, inject bit cleared at enable 23
    injected = sorted(t0 for t0, frame in frames.items() if frame.injected)
    assert injected == list(range(36, 207 + 1, 9))
    for t0 in injected:
        if t0 <= 153:
            # bytes 5 and 7 are B1 and B2
            assert frames[t0].codewords == (0, 2)
            assert frames[t0].header_class == "standard"
        else:
            assert frames[t0].codewords == (0, 0)
            assert frames[t0].header == STANDARD_HEADER ^ 0x0001
            assert frames[t0].header_class == "near"
    end = max(frames) + 55
    assert bench.count("CHECK_HEADER", end) == len([t0 for t0 in injected if t0 > 153])
    assert bench.count("CHECK_CORRECTED", end) == len([t0 for t0 in injected if t0 <= 153])
    assert bench.count("CHECK_COMPARE", end) == 0


def test_descrambler_validity_after_a_gap():
    bench = Bench([STANDARD] * 50)
    bench.write(20, ADDR_CHECK_PATTERN_LO, 0xFFFF)
    bench.write(20, ADDR_CHECK_MASK, 0x007)
    bench.write(20, ADDR_CHECK_CONTROL, ENABLE)
    bench.write(100, ADDR_CHECK_CONTROL, ENABLE | ONCE)
    bench.write(200, ADDR_CHECK_CONTROL, 0)
    bench.write(230, ADDR_CHECK_CONTROL, ENABLE | ONCE)
    bench.run()
    frames = bench.frames_by_t0()

    # A0, A2, A4, B0, B2, B4 inverted: bits 0-15, 32-47 and 64-79 of the stream
    flips = set(range(0, 16)) | set(range(32, 48)) | set(range(64, 80))
    errors = descrambled_flips(flips, 208)
    assert max(errors) < 208
    assert frames[117].codewords == (UNCORRECTABLE, UNCORRECTABLE)
    assert frames[117].compare == len(errors)

    # re-enabled at enable 26, first frame at 243
    assert 207 - 54 in frames and 207 - 45 not in frames
    assert min(t0 for t0 in frames if t0 > 207) == 243
    assert frames[243].injected
    assert frames[243].compare == len([bit for bit in errors if bit >= 58])
    assert sum(frame.compare for frame in frames.values()) == 2 * len(errors) - len(
        [bit for bit in errors if bit < 58])


# prbs

def test_prbs_check_validity_and_errors():
    flips = [(2, 70), (5, 100), (8, 200)]
    bench = Bench([STANDARD] * 20, payloads=prbs_payloads(20, flips))
    bench.write(20, ADDR_CHECK_CONTROL, ENABLE | PRBS)
    bench.run()
    frames = bench.frames_by_t0()

    # first frame checked from bit 89, the rest whole
    assert frames[36].prbs_checked == 208 - 89
    assert all(frame.prbs_checked == 208 for t0, frame in frames.items() if t0 > 36)

    # a wrong bit at i fails the check at i, i + 28 and i + 31 where checked
    assert frames[36].prbs == 2
    assert frames[63].prbs == 3
    assert frames[90].prbs == 1
    assert frames[99].prbs == 2
    assert sum(frame.prbs for frame in frames.values()) == 8
    end = max(frames) + 55
    assert bench.count("CHECK_PRBS", end) == 8
    assert bench.count("CHECK_COMPARE", end) == 0


def test_prbs_check_needs_31_bits_of_checked_frames():
    bench = Bench([STANDARD] * 30, payloads=prbs_payloads(30, [(11, 10), (17, 20)]))
    bench.write(20, ADDR_CHECK_CONTROL, ENABLE)
    bench.write(100, ADDR_CHECK_CONTROL, ENABLE | PRBS)
    bench.write(145, ADDR_CHECK_CONTROL, ENABLE)
    bench.write(160, ADDR_CHECK_CONTROL, ENABLE | PRBS)
    bench.run()
    frames = bench.frames_by_t0()

    # bit 3 loaded at enables 12 and 18, cleared at enable 17
    checked = {t0: frame.prbs_checked for t0, frame in frames.items()}
    assert checked[108] == 0 and checked[117] == 208 - 31 and checked[126] == 208
    assert checked[153] == 208 and checked[162] == 0 and checked[171] == 208 - 31

    # wrong bits at 10 of payload 11 and 20 of payload 17
    assert frames[117].prbs == 2
    assert frames[171].prbs == 2
    assert bench.count("CHECK_PRBS", max(frames) + 55) == 4


# frame finder

@pytest.mark.parametrize("delay", list(range(9)) + [40])
def test_finder_locks_on_the_fourth_header_at_every_phase(delay):
    bench = Bench([STANDARD] * 16, payloads=prbs_payloads(16), delay=delay)
    bench.write(20, ADDR_CHECK_CONTROL, ENABLE | LOOPBACK | PRBS)
    bench.run()
    first = min(9 * frame + 9 + delay for frame in range(20) if 9 * frame + 9 + delay >= 29)
    lock = first + 27
    phase = delay % 9
    assert bench.status(lock) == ACTIVE
    assert bench.status(lock + 1) == LOCKED | ACTIVE | (phase << 4)
    frames = bench.unit.frames()
    assert frames[0].t0 == lock and frames[0].source == "loopback"
    assert [frame.t0 for frame in frames] == list(range(lock, frames[-1].t0 + 1, 9))
    assert all(frame.codewords == (0, 0) and frame.code == STANDARD for frame in frames)
    assert frames[0].prbs_checked == 208 - 89 and frames[0].prbs == 0
    assert sum(frame.prbs for frame in frames) == 0
    assert bench.count("CHECK_FRAMES", lock + 54) == 0
    assert bench.count("CHECK_FRAMES", lock + 55) == 1


def test_finder_lock_bound():
    # headers at phase 1, first active cycle 29: the fourth taken header is at 64
    bench = Bench([STANDARD] * 10, delay=1)
    bench.write(20, ADDR_CHECK_CONTROL, ENABLE | LOOPBACK)
    bench.run()
    assert bench.status(64) == ACTIVE
    assert bench.status(65) == LOCKED | ACTIVE | (1 << 4)

    # every word a header: the phase of the first active cycle locks in cycle 29 + 28
    bench = Bench([STANDARD] * 4)
    for cycle in range(200):
        bench.override[cycle] = (FEC8_HEADER << 16) | cycle
    bench.write(20, ADDR_CHECK_CONTROL, ENABLE | LOOPBACK)
    bench.run(200)
    assert bench.status(56) == ACTIVE
    assert bench.status(57) == LOCKED | ACTIVE | (2 << 4)


def test_finder_count_restarts_on_a_non_header():
    bench = Bench([STANDARD] * 4)
    for cycle in range(300):
        bench.override[cycle] = 0x12345678
    for cycle in (30, 39, 48, 66, 75, 84, 93):
        bench.override[cycle] = (STANDARD_HEADER << 16) | 0x00FF
    bench.override[57] = (STANDARD_HEADER ^ 0x0001) << 16
    bench.write(20, ADDR_CHECK_CONTROL, ENABLE | LOOPBACK)
    bench.run(300)
    assert not bench.status(93) & LOCKED
    assert bench.status(94) == LOCKED | ACTIVE | (3 << 4)


def test_near_neither_unlock_and_relock():
    bench = Bench([STANDARD] * 30, payloads=prbs_payloads(30), delay=3)
    bench.write(20, ADDR_CHECK_CONTROL, ENABLE | LOOPBACK | PRBS)
    bench.headers = {8: NEAR, 9: NEITHER, 10: NEITHER, 11: NEITHER,
                     13: NEITHER, 14: NEITHER, 15: NEITHER, 16: NEITHER}
    bench.run()
    frames = bench.frames_by_t0()

    # frame m has its header in cycle 9m + 12, lock on frame 5 in cycle 57
    assert bench.status(58) == LOCKED | ACTIVE | (3 << 4)
    unlock = 9 * 16 + 12
    assert bench.status(unlock) & LOCKED
    assert bench.status(unlock + 1) == ACTIVE
    assert bench.count("CHECK_LOCK_LOSS", unlock) == 0
    assert bench.count("CHECK_LOCK_LOSS", unlock + 1) == 1

    # frames 5 to 15 taken, 16 not, relock on frame 20
    assert sorted(frames) == [9 * frame + 12 for frame in range(5, 16)] + [
        9 * frame + 12 for frame in range(20, 31)]
    assert bench.status(9 * 20 + 12) == ACTIVE
    assert bench.status(9 * 20 + 13) == LOCKED | ACTIVE | (3 << 4)
    classes = {(t0 - 12) // 9: frame.header_class for t0, frame in frames.items()}
    assert classes[8] == "near"
    assert [classes[frame] for frame in (9, 10, 11, 13, 14, 15)] == ["neither"] * 6
    assert classes[12] == "standard"
    assert all(frame.code == STANDARD and frame.codewords == (0, 0) for frame in frames.values())
    end = max(frames) + 55
    assert bench.count("CHECK_HEADER", end) == 7
    assert bench.count("CHECK_FRAMES", end) == 22

    # the unlock is a gap for the descrambler and the prbs check
    assert frames[9 * 20 + 12].prbs_checked == 208 - 89
    assert bench.count("CHECK_PRBS", end) == 0


def test_repeated_word_moves_the_phase():
    bench = Bench([STANDARD] * 30, delay=3)
    for cycle in range(150, 9 * 31 + 9 + 4):
        value, start = bench.word(cycle - 4)
        bench.override[cycle] = value
    bench.write(20, ADDR_CHECK_CONTROL, ENABLE | LOOPBACK)
    bench.run()

    # words 8 of the shifted frames sit at the old phase in 156, 165, 174 and 183
    assert bench.status(183) == LOCKED | ACTIVE | (3 << 4)
    assert bench.status(184) == ACTIVE
    assert bench.count("CHECK_LOCK_LOSS", 184) == 1
    assert [frame.header_class for frame in bench.unit.frames() if 156 <= frame.t0 <= 183] == [
        "neither"] * 3

    # hunt from 184, which holds a header of phase 4
    assert bench.status(211) == ACTIVE
    assert bench.status(212) == LOCKED | ACTIVE | (4 << 4)
    frames = bench.unit.frames()
    assert [frame.t0 for frame in frames if frame.t0 > 183][:2] == [211, 220]
    assert all(frame.codewords == (0, 0) for frame in frames if frame.t0 >= 211)


def test_reset_unlocks_without_a_lock_loss():
    bench = Bench([STANDARD] * 30, delay=5)
    bench.write(20, ADDR_CHECK_CONTROL, ENABLE | LOOPBACK)
    bench.write(150, ADDR_CHECK_CONTROL, LOOPBACK)
    bench.run()

    # disable loaded at enable 17, cycle 153 is the last active one
    assert bench.status(153) == LOCKED | ACTIVE | (5 << 4)
    assert bench.status(154) == LOCKED | (5 << 4)
    assert bench.status(155) == 0
    assert bench.count("CHECK_LOCK_LOSS", 300) == 0
    assert [frame.t0 for frame in bench.unit.frames()] == [59, 68, 77, 86, 95]


# code of a frame on the loopback source

SWITCH = 10
CODE_CASES = {
    "clean": ({}, SWITCH),
    "first new header damaged": ({SWITCH: NEITHER}, SWITCH),
    "second new header damaged": ({SWITCH + 1: NEITHER}, SWITCH),
    "third new header damaged": ({SWITCH + 2: NEITHER}, SWITCH),
    "last old header damaged": ({SWITCH - 1: NEITHER}, SWITCH - 1),
    "last old header near": ({SWITCH - 1: NEAR}, SWITCH - 1),
    "first new header turned old": ({SWITCH: STANDARD_HEADER}, SWITCH + 1),
    "second and third new damaged": ({SWITCH + 1: NEITHER, SWITCH + 2: NEITHER}, SWITCH + 2),
    "one damaged header before": ({7: NEITHER}, SWITCH),
    "one other header before": ({7: FEC8_HEADER}, SWITCH),
    "one old header after": ({SWITCH + 3: STANDARD_HEADER}, SWITCH),
}


@pytest.mark.parametrize("case", list(CODE_CASES))
def test_loopback_code_rule(case):
    damage, switch = CODE_CASES[case]
    codes = [STANDARD] * (SWITCH - 1) + [FEC8] * 12
    bench = Bench(codes, delay=3)
    bench.headers = dict(damage)
    bench.write(20, ADDR_CHECK_CONTROL, ENABLE | LOOPBACK)
    bench.run()
    frames = bench.unit.frames()
    assert [(frame.t0 - 12) // 9 for frame in frames] == list(range(5, len(codes) + 1))

    header_errors = 0
    for frame in frames:
        index = (frame.t0 - 12) // 9
        code = FEC8 if index >= switch else STANDARD
        assert frame.code == code, index
        header = damage.get(index, HEADER_OF[codes[index - 1]])
        assert frame.header == header
        header_errors += header != HEADER_OF[code]
        expected = tuple(oracle(bench.received(index, lane), code) for lane in range(2))
        assert frame.codewords == expected, index
    end = frames[-1].t0 + 55
    assert bench.count("CHECK_HEADER", end) == header_errors
    assert bool(bench.status(end) & CODE)


def test_loopback_lock_takes_the_code_of_its_header():
    codes = [FEC8] * 8 + [STANDARD] * 8
    bench = Bench(codes, delay=7)
    bench.headers = {8: NEITHER}
    bench.write(20, ADDR_CHECK_CONTROL, ENABLE | LOOPBACK)
    bench.run()
    frames = bench.unit.frames()
    indices = [(frame.t0 - 16) // 9 for frame in frames]
    assert indices[0] == 5
    assert [frame.code for frame in frames] == [FEC8 if index < 8 else STANDARD for index in indices]

    # the fec8 frame decoded in the standard code is still a codeword
    assert frames[indices.index(8)].codewords == (0, 0)
    assert all(frame.codewords == (0, 0) for frame in frames)


def test_internal_source_follows_the_payload_code():
    codes = [STANDARD] * 10 + [FEC8] * 10 + [STANDARD] * 5
    bench = Bench(codes)
    bench.write(20, ADDR_CHECK_CONTROL, ENABLE)
    bench.write(230, ADDR_CHECK_CONTROL, 0)
    bench.run()
    frames = bench.frames_by_t0()
    for t0, frame in frames.items():
        assert frame.code == codes[t0 // 9 - 2]
        assert frame.codewords == (0, 0) and frame.compare == 0
    assert bench.count("CHECK_HEADER", 400) == 0

    # frame 11 at 108 is the first in fec8
    assert not bench.status(162) & CODE
    assert bench.status(163) & CODE

    # disable at enable 26, the code field and counters stay
    last = max(frames)
    assert last == 9 * 26 - 54
    assert frames[last].code == FEC8
    assert bench.status(600) == CODE
    assert bench.count("CHECK_FRAMES", 600) == len(frames)


# counters

def test_counter_saturates():
    frames_needed = 0xFFFF // 88 + 6
    bench = Bench([STANDARD] * frames_needed)
    bench.write(20, ADDR_CHECK_PATTERN_LO, 0xFFFF)
    bench.write(20, ADDR_CHECK_MASK, 0x007)
    bench.write(20, ADDR_CHECK_CONTROL, ENABLE | EVERY)
    bench.run()

    # 88 descrambled bits differ per frame, 58 in the first
    flips = set(range(0, 16)) | set(range(32, 48)) | set(range(64, 80))
    assert len(descrambled_flips(flips, 208)) == 88
    assert oracle(bench.received(3, 0, injected_words(bench, 3, 0xFFFF, 7)), STANDARD) == UNCORRECTABLE
    totals = 58
    t0 = 36
    while totals + 88 <= 0xFFFF:
        t0 += 9
        totals += 88
    assert bench.count("CHECK_COMPARE", t0 + 55) == totals
    assert bench.count("CHECK_COMPARE", t0 + 9 + 54) == totals
    assert bench.count("CHECK_COMPARE", t0 + 9 + 55) == 0xFFFF
    assert bench.count("CHECK_COMPARE", t0 + 200) == 0xFFFF
    assert bench.count("CHECK_UNCORRECTABLE", t0 + 55) == 2 * ((t0 - 36) // 9 + 1)


def test_counter_clear_and_addition_in_one_cycle():
    bench = Bench([STANDARD] * 30)
    bench.write(20, ADDR_CHECK_CONTROL, ENABLE)
    bench.write(36 + 54 + 9, COUNTER["CHECK_FRAMES"], 0x1234)
    bench.write(36 + 54 + 27 - 1, COUNTER["CHECK_HEADER"], 0)
    bench.write(36 + 54 + 27 - 1 + 9, COUNTER["CHECK_FRAMES"], 0)
    bench.run()

    # the clear in the cycle of the second addition leaves zero
    assert bench.count("CHECK_FRAMES", 36 + 54 + 9) == 1
    assert bench.count("CHECK_FRAMES", 36 + 54 + 10) == 0
    assert bench.count("CHECK_FRAMES", 36 + 54 + 19) == 1

    # a clear the cycle before an addition keeps the addition
    assert bench.count("CHECK_FRAMES", 36 + 54 + 35) == 2
    assert bench.count("CHECK_FRAMES", 36 + 54 + 36) == 0
    assert bench.count("CHECK_FRAMES", 36 + 54 + 37) == 1


def test_lock_loss_cleared_in_its_own_cycle():
    bench = Bench([STANDARD] * 30, delay=3)
    bench.headers = {frame: NEITHER for frame in range(13, 17)}
    unlock = 9 * 16 + 12
    bench.write(20, ADDR_CHECK_CONTROL, ENABLE | LOOPBACK)
    bench.write(unlock, COUNTER["CHECK_LOCK_LOSS"], 0)
    bench.run()
    assert bench.count("CHECK_LOCK_LOSS", unlock + 1) == 0
    assert bench.count("CHECK_LOCK_LOSS", 300) == 0


# registers

def test_register_reads_and_writes():
    unit = CheckUnit()
    assert unit.write(ADDR_CHECK_CONTROL, 0xFFFF, 5)
    assert unit.write(ADDR_CHECK_MASK, 0xFFFF, 6)
    assert unit.write(ADDR_CHECK_PATTERN_HI, 0xABCD, 7)
    assert unit.write(ADDR_CHECK_STATUS, 0xFFFF, 8)
    assert not unit.write(0x0035, 1, 9)
    assert unit.read(ADDR_CHECK_CONTROL, 5) == 0
    assert unit.read(ADDR_CHECK_CONTROL, 6) == 0x000F
    assert unit.read(ADDR_CHECK_MASK, 7) == 0x01FF
    assert unit.read(ADDR_CHECK_PATTERN_HI, 8) == 0xABCD
    assert unit.read(ADDR_CHECK_PATTERN_LO, 8) == 0
    assert unit.read(0x0035, 10) is None

    # shadow loaded at enable 1 and used from cycle 10, active from 11
    assert unit.read(ADDR_CHECK_STATUS, 10) == 0
    assert unit.read(ADDR_CHECK_STATUS, 11) == ACTIVE
    assert all(unit.read(address, 12) == 0 for address in COUNTER.values())


# decoder

def _codeword(code, rng):
    data = [rng.randrange(256) for _ in range(DATA[code])]
    return ENCODERS[code].encode(data)


@pytest.mark.parametrize("code", [STANDARD, FEC8])
def test_bounded_decoder_against_the_syndrome_equations(code):
    rng = random.Random(7 + code)
    decoder = BoundedDecoder(code)
    for trial in range(60):
        codeword = _codeword(code, rng)
        errors = trial % (LIMIT[code] + 3)
        received = list(codeword)
        for position in rng.sample(range(17), errors):
            received[position] ^= rng.randrange(1, 256)
        corrected, symbols = decoder.decode(received)
        if errors <= LIMIT[code]:
            assert (corrected, symbols) == (codeword, errors)
        elif errors <= LIMIT[code] + 1 or code == STANDARD:
            expected = oracle(tuple(received), code)
            assert symbols == expected
            if expected == UNCORRECTABLE:
                assert corrected == received
            else:
                assert not any(rs_syndromes(corrected, 2 * LIMIT[code]))


@pytest.mark.parametrize("code", [STANDARD, FEC8])
def test_bounded_decoder_overrules_the_library(code):
    rng = random.Random(3)
    decoder = BoundedDecoder(code)
    codeword = _codeword(code, rng)
    received = list(codeword)
    for position in (1, 5):
        received[position] ^= 0x5A

    # a codeword too far away, a word that is not a codeword, and a failure
    far = [0] * 17
    near = list(codeword)
    near[1] ^= 1
    for answer in (far, near, None):
        def fake(data, answer=answer):
            if answer is None:
                raise reedsolo.ReedSolomonError("fake")
            return bytearray(answer[:-2 * LIMIT[code]]), bytearray(answer), bytearray()
        decoder.codec.decode = fake
        assert decoder.decode(received) == (codeword, 2)

    # an uncorrectable word stays uncorrectable whatever the library says
    bad = list(codeword)
    for position in range(LIMIT[code] + 1):
        bad[2 * position] ^= 0xFF
    if oracle(tuple(bad), code) == UNCORRECTABLE:
        decoder.codec.decode = lambda data: (bytearray(), bytearray(codeword), bytearray())
        assert decoder.decode(bad) == (bad, UNCORRECTABLE)
