from collections import Counter

import numpy as np

from fel_codes import crc8
from fel_up import (KIND_DATA, KIND_IDLE, KIND_MARKER, KIND_PRIORITY, MARK_CHANNEL_RESET, MARK_CLEARED,
                    MARK_CORE_RESET, MARK_DED, MARK_RING, MAX_BURST)

MAX_CHANNELS = 32
MAX_MESSAGE = 16


def read_hex(path, width_bytes):
    rows = []
    with open(path) as handle:
        for line in handle:
            line = line.split("//")[0].strip()
            if line:
                rows.append(bytes.fromhex(line.rjust(2 * width_bytes, "0")))
    return np.frombuffer(b"".join(rows), dtype=np.uint8).reshape(-1, width_bytes)


class PacketParser:
    def __init__(self):
        self.synced = False
        self.expect = 0
        self.current = None
        self.packets = []
        self.discarded = 0
        self.skipped = 0
        self.offset_errors = 0

    def lose(self):
        if self.current is not None:
            self.discarded += 1
        self.synced = False
        self.current = None

    # the channel's next data begins at a packet start
    def restart(self):
        self.lose()
        self.synced = True
        self.expect = 0

    def feed(self, payload, flag, offset):
        done = []
        errors = 0
        if flag:
            if self.synced and self.expect != offset:
                errors += 1
                self.lose()
            if not self.synced:
                self.synced = True
                self.expect = offset
                self.current = None
        if not self.synced:
            self.skipped += len(payload)
            return done, errors
        position = 0
        while position < len(payload):
            if self.expect:
                take = min(self.expect, len(payload) - position)
                if self.current is not None:
                    self.current += payload[position:position + take]
                position += take
                self.expect -= take
                if self.expect == 0 and self.current is not None:
                    done.append(bytes(self.current))
                    self.current = None
            else:
                length = payload[position]
                position += 1
                if length == 0:
                    errors += 1
                    self.lose()
                    break
                self.current = bytearray()
                self.expect = length
        return done, errors


def _header(stream, bad, position):
    if position + 3 > len(stream):
        return None
    tag = stream[position]
    kind = tag >> 6
    flag = (tag >> 5) & 1
    channel = tag & 0x1F
    length = stream[position + 1]
    size = 4 if flag else 3
    if position + size > len(stream) or any(bad[position:position + size]):
        return None
    if crc8(stream[position:position + size - 1]) != stream[position + size - 1]:
        return None
    offset = stream[position + 2] if flag else None
    if flag and kind != KIND_DATA:
        return None
    if kind == KIND_IDLE and (channel or length):
        return None
    if kind == KIND_DATA and not 1 <= length <= MAX_BURST:
        return None
    if kind == KIND_DATA and flag and offset >= length:
        return None
    if kind == KIND_MARKER and length != 3:
        return None
    if kind == KIND_PRIORITY and (channel or not 1 <= length <= MAX_MESSAGE):
        return None
    return kind, flag, channel, length, offset, size


def decode_frames(frames):
    from fel_fec import decode_uplink

    return decode_uplink(frames)


def _settle(parsers, pending, whole):
    if pending is None:
        return
    channel, packets, errors = pending
    if whole:
        parsers[channel].packets += packets
        parsers[channel].offset_errors += errors
    else:
        parsers[channel].discarded += len(packets)


def parse_records(stream, bad):
    parsers = [PacketParser() for _ in range(MAX_CHANNELS)]
    kinds = Counter()
    data_bytes = Counter()
    markers = []
    messages = []
    stream_errors = 0
    resyncs = 0
    synced = True
    position = 0
    total = len(stream)

    # packets that end in a data record are held until the next data record, bank marker or
    # idle record shows that record whole
    pending = None

    # a marker cleared by a core reset is followed by that reset's own markers, with at most
    # a code announcement between
    cleared = None
    while position < total:
        if not synced:
            found = None
            for candidate in range(position, total - 2):
                head = _header(stream, bad, candidate)
                if head is None:
                    continue
                following = candidate + head[5] + head[3]
                if following >= total:
                    break
                if _header(stream, bad, following) is not None:
                    found = candidate
                    break
            if found is None:
                break
            position = found
            synced = True
            resyncs += 1
            cleared = None
        head = _header(stream, bad, position)
        if head is None:
            if position + 4 > total:
                break
            if not any(bad[position:position + 4]):
                stream_errors += 1
            synced = False
            _settle(parsers, pending, False)
            pending = None
            for parser in parsers:
                parser.lose()
            position += 1
            continue
        kind, flag, channel, length, offset, size = head
        start = position + size
        end = start + length
        if end > total:
            break
        kinds[kind] += 1
        payload = stream[start:end]
        spoiled = any(bad[start:end])
        position = end
        reason = payload[0] if kind == KIND_MARKER and not spoiled else None

        # an idle record is sent only when no marker is due, and a spoiled marker may have
        # been the ring marker
        lost = (kind == KIND_MARKER and spoiled) or reason in (MARK_RING, MARK_CORE_RESET)
        if pending is not None and lost:
            _settle(parsers, pending, False)
            pending = None
        elif pending is not None and (kind in (KIND_DATA, KIND_IDLE) or reason == MARK_DED):
            _settle(parsers, pending, True)
            pending = None

        if cleared is not None and not spoiled and reason != MARK_CORE_RESET and kind != KIND_PRIORITY:
            stream_errors += 1
        if reason == MARK_CORE_RESET or spoiled:
            cleared = None

        if kind == KIND_DATA:
            if spoiled:
                parsers[channel].lose()
            else:
                data_bytes[channel] += length
                pending = (channel,) + parsers[channel].feed(payload, flag, offset)
        elif kind == KIND_MARKER and reason == MARK_CORE_RESET:
            for parser in parsers:
                parser.restart()
            markers.append((channel, reason, (payload[1] << 8) | payload[2]))
        elif kind == KIND_MARKER and reason in (MARK_DED, MARK_CHANNEL_RESET):
            parsers[channel].restart()
            markers.append((channel, reason, (payload[1] << 8) | payload[2]))
        elif kind == KIND_MARKER and reason == MARK_CLEARED:
            # packets not yet whole wait for the core-reset markers behind it
            parsers[channel].lose()
            markers.append((channel, reason, (payload[1] << 8) | payload[2]))
            cleared = channel
        elif kind == KIND_MARKER:
            # a ring marker, or a spoiled marker that may have been one
            parsers[channel].lose()
            if not spoiled:
                markers.append((channel, payload[0], (payload[1] << 8) | payload[2]))
        elif kind == KIND_PRIORITY and not spoiled:
            messages.append(bytes(payload))
    held = {}
    if pending is not None:
        held[pending[0]] = len(pending[1])
    offset_errors = sum(parser.offset_errors for parser in parsers)
    return {
        "records": {name: kinds[code] for code, name in
                    ((KIND_IDLE, "idle"), (KIND_DATA, "data"), (KIND_MARKER, "marker"),
                     (KIND_PRIORITY, "priority"))},
        "stream_errors": stream_errors + offset_errors,
        "resyncs": resyncs,
        "markers": markers,
        "messages": messages,
        "packets": {channel: parser.packets for channel, parser in enumerate(parsers) if parser.packets},
        "discarded": {channel: parser.discarded for channel, parser in enumerate(parsers)
                      if parser.discarded},
        "skipped": {channel: parser.skipped for channel, parser in enumerate(parsers) if parser.skipped},
        "held": held,
        "data_bytes": dict(data_bytes),
    }
