from bisect import bisect_left, bisect_right

import galois
import numpy as np
import reedsolo

from fel_codes import GF_EXP, GF_MUL, GF_POLY, RsEncoder, UP_RS, up_descrambler, up_scrambler

STANDARD = 0
FEC8 = 1
CODE_NAMES = {STANDARD: "standard", FEC8: "fec8"}

RS_N = 17
DATA_BYTES = {STANDARD: 13, FEC8: 9}
PARITY_BYTES = {STANDARD: 4, FEC8: 8}
PAYLOAD_SIZES = {STANDARD: 26, FEC8: 18}
HEADERS = {STANDARD: (0xF6, 0x28), FEC8: (0xF9, 0x90)}
ENCODERS = {STANDARD: UP_RS, FEC8: RsEncoder(RS_N, DATA_BYTES[FEC8])}
FRAME_BYTES = 36

FRAME_CYCLES = 9
FRAME_NUMBERS = 1 << 16
LEAD_FRAMES = 16
# the nine-byte record begins by payload F - 8, so it ends seven frames ahead of the switch
ANNOUNCE_MARGIN = 8
MSG_ANNOUNCE = 0x03
ANNOUNCE_BYTES = 6
KIND_PRIORITY = 3

# the descrambler's 58-bit history spoils the head of the payload after a bad frame
SPOILED_BYTES = 8
FALLBACK_FRAMES = 4


class ScheduleError(Exception):
    pass


def announcement_message(code, switch, send):
    return bytes([MSG_ANNOUNCE, code, switch >> 8, switch & 0xFF, send >> 8, send & 0xFF])


class Announcement:
    __slots__ = ("code", "switch", "loaded", "chosen")

    def __init__(self, code, switch, loaded):
        self.code = code
        self.switch = switch
        self.loaded = loaded
        self.chosen = None


class CodeSchedule:
    def __init__(self):
        self.requested = STANDARD
        self.writes = []
        self.in_force = STANDARD
        self.pending = None
        self.announcement = None
        self.payload_codes = []
        self.state_cycles = []
        self.states = []
        self.sent = []
        self.loads = []
        self.switches = []
        self.held_modes = []

    def write(self, value, cycle):
        self.writes.append((cycle, value & 1))

    def enable(self, n, load_mode=None):
        """Runs the steps of enable n. load_mode(allowed) loads UP_MODE when allowed and
        tells whether the active mode is record mode."""
        cycle = FRAME_CYCLES * n
        number = n % FRAME_NUMBERS
        loads = [value for written, value in self.writes if written < cycle]
        if loads:
            self.requested = loads[-1]
            self.writes = [write for write in self.writes if write[0] >= cycle]

        # switch frame reached
        if self.pending is not None and self.pending[1] == number:
            if self.announcement is None or self.announcement.chosen is None:
                raise ScheduleError(f"the change switching at enable {n} went unannounced")
            if (self.pending[1] - self.announcement.chosen) % FRAME_NUMBERS < ANNOUNCE_MARGIN:
                raise ScheduleError(f"the announcement of the switch at enable {n} began in payload "
                                    f"{self.announcement.chosen}")
            self.switches.append((n, self.pending[0]))
            self.in_force = self.pending[0]
            self.pending = None

        # mode held while a change is pending
        allowed = self.pending is None
        records = load_mode(allowed) if load_mode is not None else True
        if not allowed:
            self.held_modes.append(n)

        # new request
        if self.pending is None and records and self.requested != self.in_force:
            self.pending = (self.requested, (n + LEAD_FRAMES) % FRAME_NUMBERS)
            self.announcement = Announcement(self.requested, self.pending[1], n)
            self.loads.append((n, self.requested, self.pending[1]))

        self.payload_codes.append(self.in_force)
        self.state_cycles.append(cycle)
        self.states.append((self.in_force, self.pending))
        return self.in_force

    def choosable(self, n):
        # loaded in cycle 9n + 1, so available from the next enable
        announcement = self.announcement
        return announcement is not None and announcement.chosen is None and announcement.loaded < n

    def choose(self, n):
        announcement = self.announcement
        announcement.chosen = n
        message = announcement_message(announcement.code, announcement.switch, n % FRAME_NUMBERS)
        self.sent.append((n, message))
        return message

    def _state(self, cycle):
        # a read in the cycle of enable n sees the state after enable n - 1
        index = bisect_left(self.state_cycles, cycle) - 1
        if index < 0:
            return STANDARD, None
        return self.states[index]

    def register(self, cycle):
        in_force, pending = self._state(cycle)
        value = in_force << 8
        if pending is not None:
            value |= (1 << 9) | (pending[0] << 10)
        return value

    def switch_register(self, cycle):
        _, pending = self._state(cycle)
        return pending[1] if pending is not None else 0


# encoder

def encode_frames(payloads, codes, frames):
    scrambler = up_scrambler()
    out = np.zeros((frames, FRAME_BYTES), dtype=np.uint8)
    frame_codes = np.zeros(frames, dtype=np.uint8)
    scrambled = []
    for frame in range(frames):
        if frame == 0:
            code, payload = STANDARD, bytes(PAYLOAD_SIZES[STANDARD])
        else:
            code, payload = codes[frame - 1], payloads[frame - 1]
        size = PAYLOAD_SIZES[code]
        if len(payload) != size:
            raise ValueError(f"payload {frame - 1} has {len(payload)} bytes in a {size}-byte code")
        value = scrambler.run(int.from_bytes(payload, "big"), 8 * size)
        scrambled.append(np.frombuffer(value.to_bytes(size, "big"), dtype=np.uint8))
        frame_codes[frame] = code
    for code, encoder in ENCODERS.items():
        rows = np.nonzero(frame_codes == code)[0]
        if not len(rows):
            continue
        data = np.array([scrambled[row] for row in rows], dtype=np.uint8)
        for column, words in ((2, data[:, 0::2]), (3, data[:, 1::2])):
            out[rows, column::2] = np.concatenate([words, encoder.parity(words)], axis=1)
        out[rows, 0], out[rows, 1] = HEADERS[code]
    return out


# decoder

_codecs = {}


def codecs(code):
    # galois objects take seconds to build, so they are made on first use
    if code not in _codecs:
        field = galois.GF(2 ** 8, irreducible_poly=GF_POLY, primitive_element=2, verify=False)
        parity = PARITY_BYTES[code]
        _codecs[code] = (field,
                         galois.ReedSolomon(255, 255 - parity, field=field, alpha=field(2), c=0),
                         reedsolo.RSCodec(nsym=parity, nsize=255, fcr=0, prim=GF_POLY, generator=2,
                                          c_exp=8))
    return _codecs[code]


def syndromes(codes, count):
    codes = np.asarray(codes, dtype=np.uint8)
    out = np.zeros(codes.shape[:-1] + (count,), dtype=np.uint8)
    for power in range(count):
        for index in range(RS_N):
            out[..., power] ^= GF_MUL[codes[..., index], GF_EXP[(power * (RS_N - 1 - index)) % 255]]
    return out


def _bounded(candidate, received, code):
    if candidate is None or len(candidate) != RS_N:
        return None
    candidate = np.asarray(candidate, dtype=np.uint8)
    if np.count_nonzero(candidate != received) > PARITY_BYTES[code] // 2:
        return None
    if syndromes(candidate, PARITY_BYTES[code]).any():
        return None
    return candidate


def correct_codeword(codeword, code):
    """Returns (codeword, status, disagreement), status 1 corrected and -1 uncorrectable."""
    field, decoder, fallback = codecs(code)
    received = np.asarray(codeword, dtype=np.uint8)
    fixed, errors = decoder.decode(field(received), output="codeword", errors=True)
    by_galois = None if errors < 0 else _bounded(np.asarray(fixed), received, code)
    try:
        by_reedsolo = _bounded(list(fallback.decode(bytes(received))[1]), received, code)
    except reedsolo.ReedSolomonError:
        by_reedsolo = None
    if by_galois is None and by_reedsolo is None:
        return received, -1, False
    if by_galois is None or by_reedsolo is None or not np.array_equal(by_galois, by_reedsolo):
        return received, -1, True
    return by_galois, 1, False


class FrameDecoder:
    def __init__(self, frames):
        self.frames = np.asarray(frames, dtype=np.uint8).reshape(-1, FRAME_BYTES)
        words = np.stack([self.frames[:, 2::2], self.frames[:, 3::2]], axis=1)
        self.words = words
        clean = ~syndromes(words, PARITY_BYTES[FEC8]).any(axis=2)
        standard = ~syndromes(words, PARITY_BYTES[STANDARD]).any(axis=2)
        self.clean = {STANDARD: standard, FEC8: clean}
        self.cache = {}

    def decode(self, frame, code):
        key = (frame, code)
        if key not in self.cache:
            results = []
            for word in range(2):
                if self.clean[code][frame, word]:
                    results.append((self.words[frame, word], 0, False))
                else:
                    results.append(correct_codeword(self.words[frame, word], code))
            data = np.zeros(2 * DATA_BYTES[code], dtype=np.uint8)
            data[0::2] = results[0][0][:DATA_BYTES[code]]
            data[1::2] = results[1][0][:DATA_BYTES[code]]
            header = tuple(int(value) for value in self.frames[frame, :2])
            self.cache[key] = (bytes(data), [status for _, status, _ in results],
                               sum(disagree for _, _, disagree in results), header)
        return self.cache[key]


class RecordWalker:
    """Finds code announcements in the record stream as payloads arrive."""

    def __init__(self):
        self.position = 0
        self.synced = True

    def snapshot(self):
        return self.position, self.synced

    def restore(self, state):
        self.position, self.synced = state

    def walk(self, stream, bad):
        from fel_decode import _header

        found = []
        total = len(stream)
        while True:
            if not self.synced:
                while self.position + 4 <= total:
                    head = _header(stream, bad, self.position)
                    if head is not None:
                        following = self.position + head[5] + head[3]
                        if following + 4 > total:
                            return found
                        if _header(stream, bad, following) is not None:
                            self.synced = True
                            break
                    self.position += 1
                if not self.synced:
                    return found
            if self.position + 4 > total:
                return found
            head = _header(stream, bad, self.position)
            if head is None:
                self.synced = False
                self.position += 1
                continue
            kind, _, _, length, _, size = head
            start = self.position + size
            end = start + length
            if end > total:
                return found
            if (kind == KIND_PRIORITY and length == ANNOUNCE_BYTES and stream[start] == MSG_ANNOUNCE
                    and not any(bad[start:end])):
                found.append((self.position, bytes(stream[start:end])))
            self.position = end


def decode_uplink(frames):
    from fel_decode import parse_records

    decoder = FrameDecoder(frames)
    count = len(decoder.frames)
    descrambler = up_descrambler()
    walker = RecordWalker()
    stream = bytearray()
    bad = []
    starts = []
    results = []
    in_force = STANDARD
    announced = None
    changes = []
    announcements = []
    snapshots = []
    run_code, run_length = None, 0

    # A fallback overrides every announced switch up to the frame that set it off,
    # or decoding again would take that switch once more and never end.
    settled = -1

    frame = 0
    while frame < count:
        snapshots.append((frame, descrambler.state, walker.snapshot(), len(stream), len(bad),
                          len(starts), in_force, announced, len(changes), len(announcements)))

        # announced switch reached
        if announced is not None and announced[0] + 1 <= settled:
            announced = None
        if announced is not None and frame >= announced[0] + 1:
            if announced[1] != in_force:
                changes.append((frame, announced[1], "announcement"))
            in_force = announced[1]
            announced = None
        code = in_force

        data, status, disagree, header = decoder.decode(frame, code)
        value = descrambler.run(int.from_bytes(data, "big"), 8 * len(data))
        results[frame:] = [(code, status, disagree, header)]
        if frame:
            starts.append(len(stream))
            stream += value.to_bytes(len(data), "big")
            if min(status) < 0:
                bad += [True] * len(data)
            elif min(results[frame - 1][1]) < 0:
                bad += [True] * SPOILED_BYTES + [False] * (len(data) - SPOILED_BYTES)
            else:
                bad += [False] * len(data)

            # announcements change the schedule from their own payload on
            for position, message in walker.walk(stream, bad):
                begins = bisect_right(starts, position) - 1
                switch = (message[2] << 8) | message[3]
                send = (message[4] << 8) | message[5]
                announced = (begins + (switch - send) % FRAME_NUMBERS, message[1] & 1)
                announcements.append((begins + 1, message[1], switch, send))

        # header fallback, from the frame after the last exact header of the scheduled code
        other = 1 - code
        if header == HEADERS[code]:
            snapshots.clear()
        if header == HEADERS[other]:
            run_length = run_length + 1 if run_code == other else 1
            run_code = other
        else:
            run_code, run_length = None, 0
        if run_length == FALLBACK_FRAMES:
            settled = frame
            (frame, descrambler.state, walker_state, stream_length, bad_length, starts_length,
             _, announced, changes_length, announcements_length) = snapshots[0]
            walker.restore(walker_state)
            del stream[stream_length:], bad[bad_length:], starts[starts_length:]
            del changes[changes_length:], announcements[announcements_length:]
            del results[frame:]
            in_force = other
            changes.append((frame, other, "fallback"))
            run_code, run_length = None, 0
            snapshots.clear()
            continue
        frame += 1

    per_code = {}
    for code, name in CODE_NAMES.items():
        rows = [result for result in results if result[0] == code]
        per_code[name] = {
            "frames": len(rows),
            "header_errors": sum(1 for row in rows if row[3] != HEADERS[code]),
            "corrected": sum(row[1].count(1) for row in rows),
            "uncorrectable": sum(row[1].count(-1) for row in rows),
        }
    report = {
        "frames": count,
        "header_errors": sum(entry["header_errors"] for entry in per_code.values()),
        "corrected": sum(entry["corrected"] for entry in per_code.values()),
        "uncorrectable": sum(entry["uncorrectable"] for entry in per_code.values()),
        "decoder_disagreements": sum(result[2] for result in results),
        "codes": per_code,
        "code_changes": [{"frame": frame, "code": CODE_NAMES[code], "source": source}
                         for frame, code, source in changes],
        "announcements": [{"frame": frame, "code": code, "switch": switch, "send": send}
                          for frame, code, switch, send in announcements],
        "frame_codes": [result[0] for result in results],
    }
    report.update(parse_records(bytes(stream), bad))
    return report
