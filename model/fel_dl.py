from dataclasses import dataclass, field

import numpy as np

from fel_codes import DL_RS, DL_CORRECTED, DL_UNCORRECTABLE, dl_decode, dl_scrambler

HEADER = 0xE4
FRAME_BITS = 72
FC_LATENCY = 10
VERDICT_LATENCY = 4
# DL_CORRECTED and DL_UNCORRECTABLE count in cycle t_last + 6, with the decoded fields
FIELDS_LATENCY = 6

FC_L1A = 0x01
FC_BC0 = 0x02
FC_ECR = 0x04
FC_OCR = 0x08
FC_CALIB = 0x10

POPCOUNT = np.array([bin(value).count("1") for value in range(256)], dtype=np.uint8)


@dataclass
class DownlinkConfig:
    lock_count: int = 8
    unlock_threshold: int = 8
    unlock_window: int = 64
    orbit_length: int = 3564


class Transmitter:
    def __init__(self, scrambler_state=0):
        self.scrambler = dl_scrambler(scrambler_state)

    def frame(self, user, sc, fc):
        data = ((user & 0xFFFFFF) << 24) | ((sc & 0xFFFF) << 8) | (fc & 0xFF)
        scrambled = self.scrambler.run(data, 48).to_bytes(6, "big")
        parity = DL_RS.parity(np.frombuffer(scrambled, dtype=np.uint8))
        return bytes([HEADER]) + scrambled + bytes(parity.tolist())

    def frames(self, user, sc, fc):
        out = np.zeros((len(user), 9), dtype=np.uint8)
        out[:, 0] = HEADER
        data = np.zeros((len(user), 6), dtype=np.uint8)
        for index in range(len(user)):
            value = (int(user[index]) << 24) | (int(sc[index]) << 8) | int(fc[index])
            data[index] = list(self.scrambler.run(value, 48).to_bytes(6, "big"))
        out[:, 1:7] = data
        out[:, 7:9] = DL_RS.parity(data)
        return out


# serial channel between transmitter and aligner

@dataclass
class Impairments:
    drop: int = 0
    slips: list = field(default_factory=list)
    bursts: list = field(default_factory=list)
    ber: float = 0.0


def serial_channel(tx_bytes, impairments, total_bits, rng):
    # slips and bursts are placed by received bit index
    tx_bits = np.unpackbits(np.asarray(tx_bytes, dtype=np.uint8).reshape(-1))
    pieces = []
    received = 0
    cursor = impairments.drop
    for position, amount in sorted(impairments.slips):
        take = position - received
        pieces.append(tx_bits[cursor:cursor + take])
        cursor += take
        received += take
        if amount > 0:
            cursor += amount
        else:
            pieces.append(rng.integers(0, 2, -amount, dtype=np.uint8))
            received += -amount
    pieces.append(tx_bits[cursor:])
    bits = np.concatenate(pieces)
    if len(bits) < total_bits:
        raise ValueError("transmitter stream too short")
    bits = bits[:total_bits].copy()
    for position, length in impairments.bursts:
        end = min(position + length, total_bits)
        bits[position:end] = rng.integers(0, 2, end - position, dtype=np.uint8)
    if impairments.ber > 0:
        count = rng.binomial(total_bits, impairments.ber)
        flips = np.unique(rng.integers(0, total_bits, count))
        bits[flips] ^= 1
    return bits


# aligner, decoder, fast commands

@dataclass
class LockPeriod:
    offset: int
    first: int
    frames: int
    unlocked: bool
    check_cycle: int


class Receiver:
    def __init__(self, config):
        self.config = config

    def run(self, bits):
        config = self.config
        total = len(bits)
        windows = np.zeros(max(total - 7, 0), dtype=np.uint8)
        for index in range(8):
            windows |= (bits[index:total - 7 + index] << (7 - index)).astype(np.uint8)
        self.bits = bits
        self.header_errors = POPCOUNT[windows ^ HEADER]
        exact = windows == HEADER

        rows = (len(exact) + FRAME_BITS - 1) // FRAME_BITS
        grid = np.zeros(rows * FRAME_BITS, dtype=np.int64)
        grid[:len(exact)] = exact
        grid = grid.reshape(rows, FRAME_BITS)
        running = np.cumsum(grid, axis=0)
        reset = np.maximum.accumulate(np.where(grid == 0, running, 0), axis=0)
        streak = (running - reset).reshape(-1)[:len(exact)]

        candidates = np.nonzero(streak >= config.lock_count)[0]
        check_cycles = (candidates + 7) // 8
        order = np.lexsort((candidates % FRAME_BITS, check_cycles))
        candidates = candidates[order]
        check_cycles = check_cycles[order]

        periods = []
        restart = {}
        free_after = -1
        while True:
            start = np.searchsorted(check_cycles, free_after)
            first = None
            for index in range(start, len(candidates)):
                position = int(candidates[index])
                offset = position % FRAME_BITS
                if offset in restart:
                    lowest = 8 * restart[offset] + 1
                    lowest += (offset - lowest) % FRAME_BITS
                    if position < lowest or (position - lowest) // FRAME_BITS + 1 < config.lock_count:
                        continue
                first = position
                break
            if first is None or first + FRAME_BITS > total:
                break
            count, unlocked = self._lock_period(first)
            period = LockPeriod(first % FRAME_BITS, first, count, unlocked, (first + 7) // 8)
            periods.append(period)
            if not unlocked:
                break
            last = first + (count - 1) * FRAME_BITS
            free_after = (last + 71) // 8 + VERDICT_LATENCY
            restart[period.offset] = free_after
        self.periods = periods
        return self._deliver(periods)

    def _frame_codes(self, starts):
        index = starts[:, None] + 8 + np.arange(64)[None, :]
        return np.packbits(self.bits[index], axis=1)

    def _lock_period(self, first):
        config = self.config
        total = len(self.bits)
        available = (total - first - FRAME_BITS) // FRAME_BITS + 1
        bad_history = np.zeros(0, dtype=np.int64)
        done = 0
        chunk = 256
        while done < available:
            size = min(chunk, available - done)
            starts = first + FRAME_BITS * (done + np.arange(size))
            _, status = dl_decode(self._frame_codes(starts))
            bad = (self.header_errors[starts] > 1) | (status == DL_UNCORRECTABLE)
            bad_history = np.concatenate([bad_history, bad.astype(np.int64)])
            total_bad = np.cumsum(bad_history)
            window = total_bad.copy()
            width = config.unlock_window
            window[width:] -= total_bad[:-width]
            hit = np.nonzero(window[done:] >= config.unlock_threshold)[0]
            if len(hit):
                return done + int(hit[0]) + 1, True
            done += size
            chunk *= 2
        return available, False

    def _deliver(self, periods):
        delivered = []
        for period_index, period in enumerate(periods):
            starts = period.first + FRAME_BITS * np.arange(period.frames)
            raw = self._frame_codes(starts)
            corrected, status = dl_decode(raw)
            header_ok = self.header_errors[starts] <= 1
            good = header_ok & (status != DL_UNCORRECTABLE)
            data_bits = np.unpackbits(corrected[:, :6], axis=1).astype(np.uint8)
            history = np.zeros((period.frames, 23), dtype=np.uint8)
            history[1:] = data_bits[:-1, 25:48]
            extended = np.concatenate([history, data_bits], axis=1)
            plain = extended[:, 23:] ^ extended[:, 5:53] ^ extended[:, 0:48]
            weights = 1 << np.arange(23, -1, -1, dtype=np.int64)
            user = plain[:, 0:24].astype(np.int64) @ weights
            sc = plain[:, 24:40].astype(np.int64) @ weights[8:]
            fc = plain[:, 40:48].astype(np.int64) @ weights[16:]
            previous_good = np.zeros(period.frames, dtype=bool)
            previous_good[1:] = good[:-1]
            user_valid = good & previous_good
            for index in range(period.frames):
                start = int(starts[index])
                delivered.append(DeliveredFrame(
                    period=period_index,
                    start=start,
                    t_last=(start + 71) // 8,
                    header_ok=bool(header_ok[index]),
                    status=int(status[index]),
                    good=bool(good[index]),
                    user_valid=bool(user_valid[index]),
                    user=int(user[index]),
                    sc=int(sc[index]),
                    fc=int(fc[index]),
                    first=index == 0,
                    unlocks=period.unlocked and index == period.frames - 1,
                ))
        return delivered


@dataclass
class DeliveredFrame:
    period: int
    start: int
    t_last: int
    header_ok: bool
    status: int
    good: bool
    user_valid: bool
    user: int
    sc: int
    fc: int
    first: bool
    unlocks: bool


class DownlinkTimeline:

    def __init__(self, frames, cycles, orbit_length):
        self.frames = frames
        self.cycles = cycles
        self.orbit_length = orbit_length
        self.fc_events = []
        self.lock_changes = []
        self.corrected_cycles = []
        self.uncorrectable_cycles = []
        locked = False
        for frame in frames:
            issue = frame.t_last + FC_LATENCY
            if frame.good and (frame.fc or frame.user_valid) and issue < cycles:
                user = frame.user if frame.user_valid else 0
                self.fc_events.append((issue, frame.user_valid, frame.fc, user))
            if frame.first and not locked:
                locked = True
                if issue < cycles:
                    self.lock_changes.append((issue, 1))
            if frame.unlocks:
                locked = False
                if issue < cycles:
                    self.lock_changes.append((issue, 0))
            counted = frame.t_last + FIELDS_LATENCY
            if frame.status == DL_CORRECTED:
                self.corrected_cycles.append(counted)
            if not frame.good:
                self.uncorrectable_cycles.append(counted)
        self._lock_cycles = [cycle for cycle, _ in self.lock_changes]
        self._lock_values = [value for _, value in self.lock_changes]
        self.bc0_cycles = [cycle for cycle, _, fc, _ in self.fc_events if fc & FC_BC0]

    def locked(self, cycle):
        index = np.searchsorted(self._lock_cycles, cycle, side="right")
        return bool(self._lock_values[index - 1]) if index else False

    def bcnt(self, cycle):
        index = np.searchsorted(self.bc0_cycles, cycle, side="right")
        if index:
            return ((cycle - self.bc0_cycles[index - 1]) // 9) % self.orbit_length
        return (cycle // 9) % self.orbit_length

    def locked_internal(self, cycle, periods):
        # aligner state, which locks at the header check and unlocks at the verdict
        for period in periods:
            start = period.check_cycle
            end = None
            if period.unlocked:
                last = period.first + (period.frames - 1) * FRAME_BITS
                end = (last + 71) // 8 + VERDICT_LATENCY
            if cycle > start and (end is None or cycle <= end):
                return True, period.offset
        return False, None
