from bisect import bisect_left, bisect_right
from collections import deque
from dataclasses import dataclass
from itertools import combinations

import numpy as np
import reedsolo

from fel_codes import GF_EXP, GF_LOG, GF_MUL, GF_POLY, gf_mul
from fel_fec import DATA_BYTES, FEC8, FRAME_BYTES, FRAME_CYCLES, HEADERS, PARITY_BYTES, RS_N, STANDARD

ADDR_CHECK_CONTROL = 0x0030
ADDR_CHECK_PATTERN_HI = 0x0031
ADDR_CHECK_PATTERN_LO = 0x0032
ADDR_CHECK_MASK = 0x0033
ADDR_CHECK_STATUS = 0x0034
ADDR_CHECK_COUNTER_BASE = 0x0038

CHECK_COUNTERS = ["CHECK_FRAMES", "CHECK_HEADER", "CHECK_CORRECTED", "CHECK_SYMBOLS",
                  "CHECK_UNCORRECTABLE", "CHECK_COMPARE", "CHECK_PRBS", "CHECK_LOCK_LOSS"]
SHADOW_FIELDS = {ADDR_CHECK_CONTROL: 0x000F, ADDR_CHECK_PATTERN_HI: 0xFFFF,
                 ADDR_CHECK_PATTERN_LO: 0xFFFF, ADDR_CHECK_MASK: 0x01FF}
COUNTER_MAX = 0xFFFF

CONTROL_ENABLE = 1 << 0
CONTROL_SOURCE = 1 << 1
CONTROL_INJECT_EVERY = 1 << 2
CONTROL_PRBS = 1 << 3
CONTROL_INJECT_ONCE = 1 << 8

STATUS_LOCKED = 1 << 0
STATUS_CODE = 1 << 1
STATUS_ACTIVE = 1 << 2
STATUS_PHASE_SHIFT = 4

INTERNAL = "internal"
LOOPBACK = "loopback"

COUNT_LATENCY = 54
FRAME_WORDS = 9
LOCK_HEADERS = 4
UNLOCK_MISSES = 4
NEAR_BITS = 3
UNCORRECTABLE = -1

DESCRAMBLER_TAPS = (39, 58)
PRBS_TAPS = (28, 31)
# a bit is checked once it and the 31 before it are valid descrambler outputs
PRBS_START = DESCRAMBLER_TAPS[1] + PRBS_TAPS[1]

HEADER_WORDS = {code: (high << 8) | low for code, (high, low) in HEADERS.items()}
CODE_OF_HEADER = {value: code for code, value in HEADER_WORDS.items()}
CLASS_NAMES = {STANDARD: "standard", FEC8: "fec8"}


def header_class(header):
    if header in CODE_OF_HEADER:
        return CLASS_NAMES[CODE_OF_HEADER[header]]
    if any(bin(header ^ value).count("1") <= NEAR_BITS for value in HEADER_WORDS.values()):
        return "near"
    return "neither"


def _ones(count):
    return (1 << count) - 1 if count > 0 else 0


# bounded-distance decoding

_ROOT_MUL = [[gf_mul(value, GF_EXP[power]) for value in range(256)] for power in range(8)]


def codeword_syndromes(codeword, count):
    result = []
    for power in range(count):
        table = _ROOT_MUL[power]
        value = 0
        for symbol in codeword:
            value = table[value] ^ symbol
        result.append(value)
    return result


def _gf_inverse(value):
    return GF_EXP[255 - GF_LOG[value]]


def _solve(matrix, vector):
    size = len(vector)
    rows = [list(matrix[row]) + [vector[row]] for row in range(size)]
    for column in range(size):
        pivot = next(row for row in range(column, size) if rows[row][column])
        rows[column], rows[pivot] = rows[pivot], rows[column]
        scale = _gf_inverse(rows[column][column])
        rows[column] = [gf_mul(scale, value) for value in rows[column]]
        for row in range(size):
            factor = rows[row][column]
            if row != column and factor:
                rows[row] = [value ^ gf_mul(factor, pivot_value)
                             for value, pivot_value in zip(rows[row], rows[column])]
    return [rows[row][size] for row in range(size)]


class ErrorSearch:
    """Tries every set of up to t error positions against the syndromes."""

    def __init__(self, parity):
        self.parity = parity
        self.limit = parity // 2
        self.sets = []
        for size in range(1, self.limit + 1):
            positions = np.array(list(combinations(range(RS_N), size)), dtype=np.int32)
            locators = np.array([[GF_EXP[RS_N - 1 - int(position)] for position in row]
                                 for row in positions], dtype=np.uint8)

            # error locator coefficients, product of (1 + X x)
            coefficients = np.zeros((len(positions), size + 1), dtype=np.uint8)
            coefficients[:, 0] = 1
            for index in range(size):
                shifted = np.zeros_like(coefficients)
                shifted[:, 1:] = GF_MUL[coefficients[:, :-1], locators[:, index:index + 1]]
                coefficients ^= shifted

            # syndrome index of each locator term in each newton identity
            terms = np.arange(size, parity)[None, :] - np.arange(size + 1)[:, None]
            self.sets.append((positions, locators, coefficients[:, :, None], terms))

    def find(self, syndromes):
        syndromes = np.asarray(syndromes, dtype=np.uint8)
        for size, (positions, locators, coefficients, terms) in enumerate(self.sets, start=1):
            residue = np.bitwise_xor.reduce(GF_MUL[coefficients, syndromes[terms][None]], axis=1)
            hits = np.nonzero(~residue.any(axis=1))[0]
            if len(hits):
                hit = hits[0]
                roots = [int(value) for value in locators[hit]]
                matrix = [[GF_EXP[(GF_LOG[root] * power) % 255] for root in roots]
                          for power in range(size)]
                values = _solve(matrix, [int(value) for value in syndromes[:size]])
                return [int(position) for position in positions[hit]], values
        return None


class BoundedDecoder:
    def __init__(self, code):
        self.parity = PARITY_BYTES[code]
        self.limit = self.parity // 2
        self.codec = reedsolo.RSCodec(nsym=self.parity, nsize=255, fcr=0, prim=GF_POLY,
                                      generator=2, c_exp=8)
        self._search = None
        self.overruled = 0

    def _accept(self, candidate, received):
        if candidate is None or len(candidate) != RS_N:
            return None
        candidate = [int(value) for value in candidate]
        distance = sum(a != b for a, b in zip(candidate, received))
        if distance > self.limit or any(codeword_syndromes(candidate, self.parity)):
            return None
        return candidate, distance

    def decode(self, received):
        """Returns the corrected codeword and the symbols changed, or the received word and -1."""
        received = [int(value) for value in received]
        if not any(codeword_syndromes(received, self.parity)):
            return received, 0
        try:
            candidate = list(self.codec.decode(bytearray(received))[1])
        except (reedsolo.ReedSolomonError, ArithmeticError, IndexError, ValueError):
            candidate = None
        accepted = self._accept(candidate, received)
        if accepted is not None:
            return accepted

        # the library gave up or missed, so the search decides
        if self._search is None:
            self._search = ErrorSearch(self.parity)
        found = self._search.find(codeword_syndromes(received, self.parity))
        if found is None:
            if candidate is not None:
                self.overruled += 1
            return received, UNCORRECTABLE
        corrected = list(received)
        for position, value in zip(*found):
            corrected[position] ^= value
        accepted = self._accept(corrected, received)
        if accepted is None:
            raise AssertionError("error search returned a word outside the code")
        self.overruled += 1
        return accepted


# check unit

@dataclass
class CheckedFrame:
    t0: int
    source: str
    code: int
    header: int
    header_class: str
    codewords: tuple
    compare: int
    prbs: int
    prbs_checked: int
    injected: bool

    @property
    def counted(self):
        return self.t0 + COUNT_LATENCY


class _Session:
    __slots__ = ("headers", "codes")

    def __init__(self, header):
        self.headers = [header]
        self.codes = []


class _Assembly:
    __slots__ = ("t0", "words", "session", "index", "injected", "pattern", "mask", "prbs")

    def __init__(self, t0, session, index):
        self.t0 = t0
        self.words = []
        self.session = session
        self.index = index
        self.injected = False
        self.pattern = 0
        self.mask = 0
        self.prbs = False


class CheckUnit:
    def __init__(self):
        self.decoders = {code: BoundedDecoder(code) for code in (STANDARD, FEC8)}

        # inputs
        self.up = {}
        self.loop = {}
        self.payloads = {}
        self.shadow_cycles = {address: [] for address in SHADOW_FIELDS}
        self.shadow_values = {address: [] for address in SHADOW_FIELDS}
        self.arms = set()
        self.clears = {name: [] for name in CHECK_COUNTERS}
        self.fed = -1

        # counter additions and status history
        self.event_cycles = {name: [] for name in CHECK_COUNTERS}
        self.event_sums = {name: [0] for name in CHECK_COUNTERS}
        self.code_cycles = []
        self.code_values = []
        self.lock_cycles = [0]
        self.lock_values = [(False, 0)]
        self.results = []
        self._active_cache = {}

        # unit state
        self.cycle = 0
        self.locked = False
        self.phase = 0
        self.misses = 0
        self.hunt = [0] * FRAME_CYCLES
        self.session = None
        self.assembly = None
        self.flight = deque()
        self._break_stream()

    # feeding

    def _feed(self, cycle):
        if cycle < self.cycle:
            raise ValueError(f"input for cycle {cycle} after the model evaluated cycle {self.cycle - 1}")
        self.fed = max(self.fed, cycle)

    def up_word(self, cycle, word, frame_start):
        self._feed(cycle)
        self.up[cycle] = (word & 0xFFFFFFFF, bool(frame_start))

    def payload(self, n, data, code):
        self.payloads[n] = (bytes(data), code)

    def loop_word(self, cycle, word):
        self._feed(cycle)
        self.loop[cycle] = word & 0xFFFFFFFF

    def write(self, address, data, cycle):
        self._feed(cycle)
        if address in SHADOW_FIELDS:
            self.shadow_cycles[address].append(cycle)
            self.shadow_values[address].append(data & SHADOW_FIELDS[address])
            if address == ADDR_CHECK_CONTROL and data & CONTROL_INJECT_ONCE:
                self.arms.add(FRAME_CYCLES * (cycle // FRAME_CYCLES + 2))
            return True
        if address == ADDR_CHECK_STATUS:
            return True
        if ADDR_CHECK_COUNTER_BASE <= address < ADDR_CHECK_COUNTER_BASE + len(CHECK_COUNTERS):
            self.clears[CHECK_COUNTERS[address - ADDR_CHECK_COUNTER_BASE]].append(cycle)
            return True
        return False

    # reading

    def _shadow(self, address, before):
        index = bisect_left(self.shadow_cycles[address], before) - 1
        return self.shadow_values[address][index] if index >= 0 else 0

    def _active_copy(self, cycle):
        # the copies loaded at enable e are used from cycle 9e + 1
        if cycle < 1:
            return 0, 0, 0
        enable = (cycle - 1) // FRAME_CYCLES
        if enable not in self._active_cache:
            cutoff = FRAME_CYCLES * enable
            pattern = ((self._shadow(ADDR_CHECK_PATTERN_HI, cutoff) << 16)
                       | self._shadow(ADDR_CHECK_PATTERN_LO, cutoff))
            self._active_cache[enable] = (self._shadow(ADDR_CHECK_CONTROL, cutoff), pattern,
                                          self._shadow(ADDR_CHECK_MASK, cutoff))
        return self._active_cache[enable]

    def active(self, cycle):
        if cycle < 1:
            return False
        before = self._active_copy(cycle - 1)[0]
        now = self._active_copy(cycle)[0]
        return bool(before & now & CONTROL_ENABLE) and (before ^ now) & CONTROL_SOURCE == 0

    def counter(self, name, cycle):
        self.run(cycle)
        clears = self.clears[name]
        index = bisect_left(clears, cycle) - 1
        cleared = clears[index] if index >= 0 else -1
        cycles = self.event_cycles[name]
        sums = self.event_sums[name]
        total = sums[bisect_left(cycles, cycle)] - sums[bisect_right(cycles, cleared)]
        return min(COUNTER_MAX, total)

    def status(self, cycle):
        self.run(cycle)
        locked, phase = self.lock_values[bisect_right(self.lock_cycles, cycle) - 1]
        value = STATUS_LOCKED | (phase << STATUS_PHASE_SHIFT) if locked else 0
        index = bisect_left(self.code_cycles, cycle) - 1
        if index >= 0:
            value |= self.code_values[index] * STATUS_CODE
        if self.active(cycle):
            value |= STATUS_ACTIVE
        return value

    def read(self, address, cycle):
        if address in SHADOW_FIELDS:
            return self._shadow(address, cycle)
        if address == ADDR_CHECK_STATUS:
            return self.status(cycle)
        if ADDR_CHECK_COUNTER_BASE <= address < ADDR_CHECK_COUNTER_BASE + len(CHECK_COUNTERS):
            return self.counter(CHECK_COUNTERS[address - ADDR_CHECK_COUNTER_BASE], cycle)
        return None

    def frames(self, until=None):
        self.run(self.fed + 1 if until is None else until)
        return list(self.results)

    # evaluation

    def run(self, until):
        """Evaluates every cycle before until."""
        while self.cycle < until:
            self._step(self.cycle)
            self.cycle += 1

    def _step(self, cycle):
        if not self.active(cycle):
            self.up.pop(cycle, None)
            self.loop.pop(cycle, None)
            self._hold(cycle)
            return
        control = self._active_copy(cycle)[0]
        if control & CONTROL_SOURCE:
            self.up.pop(cycle, None)
            self._loopback(cycle, self.loop.pop(cycle, 0))
        else:
            self.loop.pop(cycle, None)
            self._internal(cycle, *self.up.pop(cycle, (0, False)))
        while self.flight and self.flight[0].t0 + COUNT_LATENCY == cycle:
            self._count(self.flight.popleft(), cycle)

    def _set_lock(self, cycle, locked, phase=0):
        self.lock_cycles.append(cycle)
        self.lock_values.append((locked, phase))
        self.locked = locked
        self.phase = phase

    def _break_stream(self):
        self.last_t0 = None
        self.stream_bits = 0
        self.stream_history = 0
        self.prbs_bits = 0
        self.prbs_history = 0

    def _hold(self, cycle):
        if self.locked:
            self._set_lock(cycle + 1, False)
        self.hunt = [0] * FRAME_CYCLES
        self.misses = 0
        self.session = None
        self.assembly = None
        self.flight.clear()
        self._break_stream()

    def _start(self, cycle, word):
        control, pattern, mask = self._active_copy(cycle)
        index = len(self.session.headers) - 1 if self.session is not None else 0
        frame = _Assembly(cycle, self.session, index)
        frame.prbs = bool(control & CONTROL_PRBS)
        if not control & CONTROL_SOURCE and (control & CONTROL_INJECT_EVERY or cycle in self.arms):
            frame.injected = True
            frame.pattern = pattern
            frame.mask = mask
        self.assembly = frame
        self._add_word(word)

    def _add_word(self, word):
        frame = self.assembly
        position = len(frame.words)
        if frame.injected and frame.mask >> position & 1:
            word ^= frame.pattern
        frame.words.append(word)
        if len(frame.words) == FRAME_WORDS:
            self.flight.append(frame)
            self.assembly = None

    def _internal(self, cycle, word, frame_start):
        if frame_start:
            if cycle % FRAME_CYCLES:
                raise ValueError(f"up_frame_o high in cycle {cycle}, off the frame grid")
            if not self.locked:
                self._set_lock(cycle + 1, True, cycle % FRAME_CYCLES)
            self._start(cycle, word)
        elif self.assembly is not None:
            self._add_word(word)

    def _loopback(self, cycle, word):
        phase = cycle % FRAME_CYCLES
        header = word >> 16
        if not self.locked:
            if header in CODE_OF_HEADER:
                self.hunt[phase] += 1
            else:
                self.hunt[phase] = 0
            if self.hunt[phase] == LOCK_HEADERS:
                self.hunt = [0] * FRAME_CYCLES
                self.misses = 0
                self._set_lock(cycle + 1, True, phase)
                self.session = _Session(header)
                self._start(cycle, word)
            return

        if phase != self.phase:
            if self.assembly is not None:
                self._add_word(word)
            return

        if header_class(header) == "neither":
            self.misses += 1
        else:
            self.misses = 0
        if self.misses == UNLOCK_MISSES:
            self._add_event("CHECK_LOCK_LOSS", cycle, 1)
            self._set_lock(cycle + 1, False)
            self.hunt = [0] * FRAME_CYCLES
            self.misses = 0
            self.session = None
            self.assembly = None
            return
        self.session.headers.append(header)
        self._start(cycle, word)

    def _loopback_code(self, session, index):
        headers = session.headers
        while len(session.codes) <= index:
            frame = len(session.codes)
            if frame == 0:
                session.codes.append(CODE_OF_HEADER[headers[0]])
                continue
            previous = session.codes[-1]
            other = 1 - previous
            ahead = headers[frame:frame + 3]
            switch = (headers[frame] != HEADER_WORDS[previous]
                      and sum(value == HEADER_WORDS[other] for value in ahead) >= 2)
            session.codes.append(other if switch else previous)
        return session.codes[index]

    def _add_event(self, name, cycle, amount):
        self.event_cycles[name].append(cycle)
        self.event_sums[name].append(self.event_sums[name][-1] + amount)

    def _expected_payload(self, t0):
        n = t0 // FRAME_CYCLES - 2
        if n < 0:
            return bytes(26), STANDARD
        if n not in self.payloads:
            raise ValueError(f"payload {n} of the frame at cycle {t0} was not given")
        return self.payloads[n]

    def _count(self, frame, cycle):
        raw = b"".join(word.to_bytes(4, "big") for word in frame.words)
        header = (raw[0] << 8) | raw[1]
        if frame.session is None:
            expected, code = self._expected_payload(frame.t0)
            source = INTERNAL
        else:
            expected, code = None, self._loopback_code(frame.session, frame.index)
            source = LOOPBACK

        # correction
        data_bytes = DATA_BYTES[code]
        decoder = self.decoders[code]
        outcomes = []
        data = bytearray(2 * data_bytes)
        for lane in range(2):
            corrected, symbols = decoder.decode(raw[2 + lane:FRAME_BYTES:2])
            outcomes.append(symbols)
            data[lane::2] = bytes(corrected[:data_bytes])

        # descrambler
        bits = 8 * len(data)
        if self.last_t0 is None or frame.t0 != self.last_t0 + FRAME_CYCLES:
            self._break_stream()
        value = int.from_bytes(data, "big")
        short, long = DESCRAMBLER_TAPS
        history = (self.stream_history << bits) | value
        out = (value ^ (history >> short) ^ (history >> long)) & _ones(bits)
        valid = _ones(bits - max(0, long - self.stream_bits))

        compare = 0
        if expected is not None:
            compare = bin((out ^ int.from_bytes(expected[:len(data)], "big")) & valid).count("1")

        # prbs check
        prbs = checked = 0
        if frame.prbs:
            near, far = PRBS_TAPS
            history_out = (self.prbs_history << bits) | out
            errors = out ^ (history_out >> near) ^ (history_out >> far)
            skip = max(0, PRBS_START - self.stream_bits, far - self.prbs_bits)
            mask = _ones(bits - skip)
            prbs = bin(errors & mask).count("1")
            checked = bin(mask).count("1")
            self.prbs_bits += bits
        else:
            self.prbs_bits = 0
        self.prbs_history = ((self.prbs_history << bits) | out) & _ones(PRBS_TAPS[1])
        self.stream_history = history & _ones(long)
        self.stream_bits += bits
        self.last_t0 = frame.t0

        corrected = [symbols for symbols in outcomes if symbols > 0]
        additions = {
            "CHECK_FRAMES": 1,
            "CHECK_HEADER": int(header != HEADER_WORDS[code]),
            "CHECK_CORRECTED": len(corrected),
            "CHECK_SYMBOLS": sum(corrected),
            "CHECK_UNCORRECTABLE": outcomes.count(UNCORRECTABLE),
            "CHECK_COMPARE": compare,
            "CHECK_PRBS": prbs,
        }
        for name, amount in additions.items():
            self._add_event(name, cycle, amount)
        self.code_cycles.append(cycle)
        self.code_values.append(code)
        self.results.append(CheckedFrame(frame.t0, source, code, header, header_class(header),
                                         tuple(outcomes), compare, prbs, checked, frame.injected))
