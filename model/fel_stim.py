from dataclasses import dataclass

import numpy as np

from fel_codes import crc16

FRAME_CYCLES = 9
PEAK_BYTES = 4
THIN_BYTES = 2


@dataclass
class Profile:
    rate: float = 0.0
    short: tuple = (1, 32)
    long: tuple = (33, 255)
    long_share: float = 0.3
    bad: float = 0.0
    gap: tuple = (1, 4)
    pattern: bool = False


PROFILES = {
    "quiet": Profile(rate=0.0),
    "light": Profile(rate=1.2, long=(33, 120), long_share=0.2, gap=(1, 6)),
    "random": Profile(rate=2.5, bad=0.03, gap=(0, 4)),
    "backlogged": Profile(rate=4.0, short=(16, 64), long=(65, 255), long_share=0.5, gap=(0, 0)),
    "long": Profile(rate=4.0, short=(200, 255), long=(200, 255), gap=(0, 0)),
    "dirty": Profile(rate=4.0, bad=0.05, gap=(0, 2)),
    "light_bad": Profile(rate=1.2, long=(33, 120), long_share=0.2, bad=0.15, gap=(1, 6)),
    "tiny": Profile(rate=1.2, short=(1, 4), long_share=0.0, gap=(1, 6)),
    "pattern": Profile(rate=4.0, pattern=True),
}


@dataclass
class Segment:
    start: int
    profile: str
    thin_from: int = None


def packet(rng, profile):
    if profile.pattern:
        payload = np.array([0x00, 0x10] * 8, dtype=np.int64)
        length = 16
    else:
        span = profile.long if rng.random() < profile.long_share else profile.short
        length = int(rng.integers(span[0], span[1] + 1))
        payload = rng.integers(0, 256, length, dtype=np.int64)
    body = bytes([length]) + bytes(payload.astype(np.uint8))
    crc = crc16(body)
    bad = rng.random() < profile.bad
    if bad:
        crc ^= int(rng.integers(1, 1 << 16))
    gap = 1 if profile.pattern else int(rng.integers(profile.gap[0], profile.gap[1] + 1))
    if bad:
        gap = max(gap, 1)
    return body + bytes([crc >> 8, crc & 0xFF]) + bytes(gap)


def byte_stream(rng, count, profile):
    out = bytearray(1)
    while len(out) < count:
        out += packet(rng, profile)
    return bytes(out[:count])


def _valid_cycles(rng, profile, phase, start, end, total):
    # draw for the whole run so that a segment's cycles do not depend on where it ends
    if profile.rate <= 0 or end <= start:
        return np.zeros(0, dtype=np.int64)
    base = phase - FRAME_CYCLES
    first = (start - base) // FRAME_CYCLES
    last = (total - 1 - base) // FRAME_CYCLES
    frames = last - first + 1
    if profile.rate >= PEAK_BYTES:
        counts = np.full(frames, PEAK_BYTES)
    else:
        counts = rng.binomial(PEAK_BYTES, profile.rate / PEAK_BYTES, frames)
    order = np.argsort(rng.random((frames, FRAME_CYCLES)), axis=1)[:, :PEAK_BYTES]
    order.sort(axis=1)
    keep = np.arange(PEAK_BYTES)[None, :] < counts[:, None]
    cycles = (base + FRAME_CYCLES * (first + np.arange(frames)))[:, None] + order
    cycles = cycles[keep]
    return cycles[(cycles >= start) & (cycles < end)]


def _limit(cycles, phase, limit, since):
    if since is None or len(cycles) == 0:
        return cycles
    frame = (cycles - phase) // FRAME_CYCLES
    keep = np.ones(len(cycles), dtype=bool)
    counts = {}
    for index in np.nonzero(cycles >= since)[0]:
        key = int(frame[index])
        counts[key] = counts.get(key, 0) + 1
        if counts[key] > limit:
            keep[index] = False
    return cycles[keep]


def channel_stimulus(seed, channel, cycles, phase, segments):
    all_cycles = []
    all_bytes = []
    used = np.zeros(0, dtype=np.int64)
    for index, segment in enumerate(segments):
        end = segments[index + 1].start if index + 1 < len(segments) else cycles
        rng = np.random.default_rng([seed, channel, index, 7])
        profile = PROFILES[segment.profile]
        valid = _valid_cycles(rng, profile, phase, segment.start, end, cycles)
        valid = _limit(valid, phase, THIN_BYTES, segment.thin_from)
        if index and profile.rate > 0:
            opening = (segment.start - phase) // FRAME_CYCLES
            earlier = int(np.sum((used - phase) // FRAME_CYCLES == opening))
            same = (valid - phase) // FRAME_CYCLES == opening
            budget = max(PEAK_BYTES - earlier, 0)
            if budget == 0:
                raise ValueError(f"channel {channel}: no room for a byte in cycle {segment.start}")
            first = valid[same & (valid != segment.start)][:budget - 1]
            valid = np.concatenate([[segment.start], first, valid[~same]]).astype(np.int64)
            valid.sort()
        elif index == 0 and profile.rate > 0 and segment.start == 0:
            same = (valid - phase) // FRAME_CYCLES == (0 - phase) // FRAME_CYCLES
            first = valid[same & (valid != 0)][:PEAK_BYTES - 1]
            valid = np.concatenate([[0], first, valid[~same]]).astype(np.int64)
            valid.sort()
        data = byte_stream(np.random.default_rng([seed, channel, index, 8]), len(valid), profile)
        all_cycles.append(valid)
        all_bytes.append(np.frombuffer(data, dtype=np.uint8))
        used = np.concatenate([used, valid])
    cycles_out = np.concatenate(all_cycles) if all_cycles else np.zeros(0, dtype=np.int64)
    bytes_out = np.concatenate(all_bytes) if all_bytes else np.zeros(0, dtype=np.uint8)
    return cycles_out, bytes_out


def check_peak(cycles, phase):
    frames = (np.asarray(cycles) - phase) // FRAME_CYCLES
    if len(frames) == 0:
        return True
    _, counts = np.unique(frames, return_counts=True)
    return bool(counts.max() <= PEAK_BYTES) and bool(np.all(np.diff(cycles) > 0))


def fe_lines(stimulus, channels, cycles):
    # valid bits of channels 31..0, then their bytes
    rows = np.zeros((cycles, 36), dtype=np.uint8)
    for channel in range(channels):
        valid, data = stimulus[channel]
        valid = np.asarray(valid, dtype=np.int64)
        keep = valid < cycles
        valid = valid[keep]
        data = np.asarray(data, dtype=np.uint8)[keep]
        rows[valid, 3 - channel // 8] |= np.uint8(1 << (channel % 8))
        rows[valid, 35 - channel] = data
    return rows
