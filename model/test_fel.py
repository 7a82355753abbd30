from collections import deque

import galois
import numpy as np
import pytest
import reedsolo

import fel
import fel_sc
import fel_scen
import fel_up
import hashlib
import json
from fel_codes import rs_generator
from fel_fec import ENCODERS as FEC_ENCODERS
from fel_fec import FEC8, PAYLOAD_SIZES, STANDARD, CodeSchedule, ScheduleError, decode_uplink, encode_frames
from fel_sc import QUEUE_DEPTH, AmbiguousRead, PriorityQueue
from fel_sc import (ADDR_CHECK_CONTROL, ADDR_CHECK_COUNTER_BASE, ADDR_CHECK_STATUS, LOOP_DROP, LOOP_ERROR,
                    LOOP_OFF, LOOP_ON, CheckTap, LoopSource)
from fel_codes import (DL_RS, UP_RS, crc8, crc16, dl_decode, dl_descrambler, dl_scrambler,
                       rs_syndromes, up_descrambler, up_scrambler)
from fel_decode import decode_frames
from fel_decode import parse_records
from fel_dl import (HEADER, DownlinkConfig, DownlinkTimeline, Impairments, Receiver, Transmitter,
                    serial_channel)
from fel_sc import (ADDR_SCHED_STATUS, CMD_READ, CMD_WRITE, Agent, RegisterFile,
                    UnmodelledRegister, request_frames, request_words, status_message)
from fel_scen import SCENARIOS, Build, Run
from fel_seu import PLAN_HEADER, STAGE_SYNC_FIRST, STAGE_SYNC_SECOND, UpsetMonitor, Upset, read_plan
from fel_prbs import DownlinkPrbsCheck, Prbs31, prbs23_words
from fel_poison import (ACT_OPEN, ACT_PRIO, ACT_ROLLBACK, COLUMNS, DamageQueue, ModelError, apply_word_flips,
                        counted, damaged_message, syndrome, word_flip_disagreements)
from fel_stim import Segment, channel_stimulus
from fel_up import (FRAME_CYCLES, HUNT, IDLE_RECORD, KIND_DATA, KIND_IDLE, KIND_MARKER, KIND_PRIORITY, QUEUE_ENTRIES,
                    RING_WORDS, Burst, Record, Uplink, burst_words, encode_uplink, record_header,
                    skip_step)
from fel_up import ACT_RING, ModelError, RingFlips
from fel_loss import compare_losses, expected_losses, measured_losses


def crc8_bitwise(data):
    crc = 0xFF
    for byte in data:
        for bit in range(7, -1, -1):
            top = (crc >> 7) ^ ((byte >> bit) & 1)
            crc = ((crc << 1) & 0xFF) ^ (0x07 if top else 0)
    return crc


def scramble_bitwise(bits, short, long, history):
    past = list(history)
    out = []
    for bit in bits:
        value = bit ^ past[-short] ^ past[-long]
        past.append(value)
        out.append(value)
    return out


def to_bits(value, width):
    return [(value >> (width - 1 - index)) & 1 for index in range(width)]


def from_bits(bits):
    value = 0
    for bit in bits:
        value = (value << 1) | bit
    return value


class LockedTimeline:
    def locked(self, cycle):
        return True


def quiet_uplink(channels=4, region=1024, stimulus=None):
    stimulus = stimulus or {}
    streams = [stimulus.get(channel, ([], [])) for channel in range(channels)]
    return Uplink(channels, region, streams, [], LockedTimeline())


# check values

def test_crc16_check_value():
    assert crc16(b"123456789") == 0x29B1


def test_crc8_check_value():
    assert crc8(b"123456789") == 0xFB
    assert crc8_bitwise(b"123456789") == 0xFB


def test_idle_record_bytes():
    assert IDLE_RECORD == bytes([0x00, 0x00, 0xD7])
    assert record_header(KIND_IDLE, 0, 0) == IDLE_RECORD


# reed-solomon

def test_uplink_parity_matches_reedsolo_and_galois():
    rng = np.random.default_rng(1)
    data = rng.integers(0, 256, (50, 13), dtype=np.uint8)
    parity = UP_RS.parity(data)
    codec = reedsolo.RSCodec(nsym=4, nsize=255, fcr=0, prim=0x11D, generator=2, c_exp=8)
    field = galois.GF(2 ** 8, irreducible_poly=0x11D, primitive_element=2, verify=False)
    code = galois.ReedSolomon(255, 251, field=field, alpha=field(2), c=0)
    for row in range(len(data)):
        assert list(codec.encode(bytes(data[row])))[13:] == list(parity[row])
    assert np.array_equal(np.asarray(code.encode(field(data)))[:, 13:], parity)


def test_downlink_parity_matches_reedsolo_and_galois():
    rng = np.random.default_rng(2)
    data = rng.integers(0, 256, (50, 6), dtype=np.uint8)
    parity = DL_RS.parity(data)
    codec = reedsolo.RSCodec(nsym=2, nsize=255, fcr=0, prim=0x11D, generator=2, c_exp=8)
    field = galois.GF(2 ** 8, irreducible_poly=0x11D, primitive_element=2, verify=False)
    code = galois.ReedSolomon(255, 253, field=field, alpha=field(2), c=0)
    for row in range(len(data)):
        assert list(codec.encode(bytes(data[row])))[6:] == list(parity[row])
    assert np.array_equal(np.asarray(code.encode(field(data)))[:, 6:], parity)


def test_codewords_have_zero_syndromes():
    rng = np.random.default_rng(3)
    for _ in range(20):
        up = UP_RS.encode(rng.integers(0, 256, 13).tolist())
        down = DL_RS.encode(rng.integers(0, 256, 6).tolist())
        assert rs_syndromes(up, 4) == [0, 0, 0, 0]
        assert rs_syndromes(down, 2) == [0, 0]
    payloads = [bytes(rng.integers(0, 256, 26, dtype=np.uint8)) for _ in range(10)]
    frames = encode_uplink(payloads, 11)
    for frame in frames:
        assert rs_syndromes(list(frame[2::2]), 4) == [0, 0, 0, 0]
        assert rs_syndromes(list(frame[3::2]), 4) == [0, 0, 0, 0]


def test_downlink_decoder_against_brute_force():
    rng = np.random.default_rng(4)
    base = DL_RS.encode(rng.integers(0, 256, 6).tolist())
    words = [list(base)]
    for _ in range(30):
        word = list(base)
        for position in rng.choice(8, int(rng.integers(1, 3)), replace=False):
            word[position] ^= int(rng.integers(1, 256))
        words.append(word)
    corrected, status = dl_decode(words)
    for word, fixed, state in zip(words, corrected, status):
        fixes = []
        for position in range(8):
            for value in range(1, 256):
                trial = list(word)
                trial[position] ^= value
                if rs_syndromes(trial, 2) == [0, 0]:
                    fixes.append((position, value))
        if rs_syndromes(word, 2) == [0, 0]:
            assert state == 0
        elif fixes:
            assert state == 1 and len(fixes) == 1
            assert list(fixed) == [value ^ (fixes[0][1] if index == fixes[0][0] else 0)
                                   for index, value in enumerate(word)]
        else:
            assert state == 2


# scramblers

def test_uplink_scrambler_matches_bit_serial_reference():
    rng = np.random.default_rng(5)
    scrambler = up_scrambler()
    history = [1] * 58
    for _ in range(4):
        value = int.from_bytes(bytes(rng.integers(0, 256, 26, dtype=np.uint8)), "big")
        expected = scramble_bitwise(to_bits(value, 208), 39, 58, history)
        history = (history + expected)[-58:]
        assert scrambler.run(value, 208) == from_bits(expected)


def test_downlink_scrambler_matches_bit_serial_reference():
    rng = np.random.default_rng(6)
    state = int(rng.integers(0, 1 << 23))
    scrambler = dl_scrambler(state)
    history = to_bits(state, 23)
    for _ in range(4):
        value = int(rng.integers(0, 1 << 48))
        expected = scramble_bitwise(to_bits(value, 48), 18, 23, history)
        history = (history + expected)[-23:]
        assert scrambler.run(value, 48) == from_bits(expected)


def test_scrambler_round_trip_and_self_synchronization():
    rng = np.random.default_rng(7)
    values = [int(rng.integers(0, 1 << 62)) << 146 | int(rng.integers(0, 1 << 62)) for _ in range(5)]
    scrambler = up_scrambler()
    matched = up_descrambler()
    stranger = up_descrambler()
    stranger.state = 0x123456789ABCDE
    for index, value in enumerate(values):
        sent = scrambler.run(value, 208)
        assert matched.run(sent, 208) == value
        received = stranger.run(sent, 208)
        mask = (1 << 150) - 1 if index == 0 else (1 << 208) - 1
        assert received & mask == value & mask

    scrambler = dl_scrambler(0x5A5A5)
    stranger = dl_descrambler(0x0F0F0)
    for index in range(3):
        value = int(rng.integers(0, 1 << 48))
        received = stranger.run(scrambler.run(value, 48), 48)
        mask = (1 << 25) - 1 if index == 0 else (1 << 48) - 1
        assert received & mask == value & mask


# downlink header

def test_header_differs_from_shifted_windows():
    header = to_bits(HEADER, 8)
    for shift in range(1, 7):
        overlap = sum(header[index] != header[index + shift] for index in range(8 - shift))
        assert overlap >= 2
        for data in range(1 << shift):
            window = header[shift:] + to_bits(data, shift)
            assert sum(a != b for a, b in zip(window, header)) >= 2
            window = to_bits(data, shift) + header[:8 - shift]
            assert sum(a != b for a, b in zip(window, header)) >= 2


def test_zero_codeword_frame_has_no_second_header():
    frame = to_bits(HEADER, 8) + [0] * 64
    stream = frame * 3
    for start in range(72, 144):
        if start == 72:
            continue
        window = stream[start:start + 8]
        assert sum(a != b for a, b in zip(window, to_bits(HEADER, 8))) >= 3


# aligner

def reference_aligner(bits, config):
    total = len(bits)
    counts = [0] * 72
    locked = None
    history = deque()
    verdicts = {}
    delivered = []
    frames = {}
    for cycle in range(total // 8):
        was_locked = locked is not None
        lockable = []
        for start in range(max(0, 8 * cycle - 7), 8 * cycle + 1):
            if start + 8 > total:
                continue
            offset = start % 72
            if from_bits(bits[start:start + 8]) == HEADER:
                counts[offset] = min(counts[offset] + 1, config.lock_count)
                if counts[offset] == config.lock_count:
                    lockable.append((offset, start))
            else:
                counts[offset] = 0
        if not was_locked and lockable:
            locked = min(lockable)
            history.clear()
        if locked is not None:
            offset, first = locked
            for start in range(8 * cycle - 71, 8 * cycle - 63):
                if start >= first and start % 72 == offset and start + 72 <= total:
                    header_errors = sum(a != b for a, b in zip(bits[start:start + 8], to_bits(HEADER, 8)))
                    code = [from_bits(bits[start + 8 * index:start + 8 * index + 8]) for index in range(1, 9)]
                    status = dl_decode([code])[1][0]
                    delivered.append(start)
                    frames[start] = (header_errors, status)
                    verdicts[cycle + 4] = header_errors > 1 or status == 2
        if cycle in verdicts and locked is not None:
            history.append(verdicts.pop(cycle))
            if len(history) > config.unlock_window:
                history.popleft()
            if sum(history) >= config.unlock_threshold:
                counts[locked[0]] = 0
                locked = None
                history.clear()
    return delivered


@pytest.mark.parametrize("config", [DownlinkConfig(), DownlinkConfig(4, 4, 16, 3564)])
def test_receiver_matches_bit_serial_aligner(config):
    rng = np.random.default_rng(8)
    frames = 500
    user = rng.integers(0, 1 << 24, frames + 10)
    zeros = np.zeros(frames + 10, dtype=np.int64)
    tx = Transmitter(77).frames(user, zeros, zeros)
    impairments = Impairments(drop=29, slips=[(8000, 13), (16000, -40), (25000, 72 * 3 + 5)],
                              bursts=[(11000, 900)], ber=3e-3)
    bits = serial_channel(tx, impairments, 72 * frames, np.random.default_rng(9))
    receiver = Receiver(config)
    delivered = receiver.run(bits)
    assert len(receiver.periods) >= 4
    assert [frame.start for frame in delivered] == reference_aligner(list(bits), config)


def test_lock_and_relock_targets():
    for drop in range(0, 72, 7):
        user = np.zeros(300, dtype=np.int64)
        tx = Transmitter(drop * 1000).frames(user, user, user)
        bits = serial_channel(tx, Impairments(drop=drop, slips=[(72 * 150 + drop, 1 + drop % 71)]),
                              72 * 290, np.random.default_rng(drop))
        receiver = Receiver(DownlinkConfig())
        receiver.run(bits)
        first, second = receiver.periods[0], receiver.periods[1]
        assert (first.first + 8) / 72 <= 10
        assert (second.first + 8 - (72 * 150 + drop)) / 72 <= 20


def test_fast_command_latency_is_ten_cycles():
    rng = np.random.default_rng(10)
    count = 200
    fc = rng.integers(0, 256, count)
    user = rng.integers(0, 1 << 24, count)
    tx = Transmitter(5).frames(user, np.zeros(count, dtype=np.int64), fc)
    for drop in (0, 3, 35, 71):
        bits = serial_channel(tx, Impairments(drop=drop), 72 * 180, rng)
        frames = Receiver(DownlinkConfig()).run(bits)
        timeline = DownlinkTimeline(frames, 9 * 180, 3564)
        for cycle, valid, command, bits_out in timeline.fc_events:
            frame = next(frame for frame in frames if frame.t_last + 10 == cycle)
            index = (frame.start + drop) // 72
            assert command == fc[index]
            if valid:
                assert bits_out == user[index]
        assert timeline.lock_changes[0][0] == frames[0].t_last + 10


# front-end ingest

def packet_bytes(payload, good=True):
    body = bytes([len(payload)]) + bytes(payload)
    crc = crc16(body) ^ (0 if good else 0x0101)
    return body + bytes([crc >> 8, crc & 0xFF])


def test_skip_register_sequence():
    sequence = [0xA5]
    for _ in range(6):
        sequence.append(skip_step(sequence[-1]))
    assert sequence == [0xA5, 0x4A, 0x95, 0x2A, 0x54, 0xA9, 0x53]


def test_ingest_hunt_skips_after_repeated_failure():
    data = b"\x00" + packet_bytes([1, 2, 3], good=False) + b"\x00\x00"
    cycles = list(range(len(data)))
    uplink = quiet_uplink(stimulus={0: (cycles, list(data))})
    channel = uplink.channel_states[0]
    uplink._ingest(channel, len(data) - 3)
    assert channel.state == HUNT and channel.skip == 0x4A & 7
    uplink._ingest(channel, len(data))
    assert channel.state == HUNT and channel.skip == 0
    assert len(channel.bad_events) == 1


def test_commit_visibility_four_cycles():
    for end, enable in ((14, 2), (15, 3)):
        data = b"\x00" + packet_bytes([7] * (end - 3))
        cycles = list(range(end - len(data) + 1, end + 1))
        assert len(cycles) == len(data)
        uplink = quiet_uplink(stimulus={0: (cycles, list(data))})
        uplink.run(8)
        assert uplink.channel_states[0].commit_cycles == [end]
        assert uplink.grants[0][:2] == (enable, 0)


def test_fit_test_sees_read_pointer_two_cycles_old():
    first = b"\x00" + packet_bytes(list(range(1, 64)))
    for cycle, accepted in ((118, False), (119, True)):
        cycles = list(range(len(first))) + [cycle, cycle + 1, cycle + 2, cycle + 3]
        data = list(first) + list(packet_bytes([9]))
        uplink = quiet_uplink(region=64, stimulus={0: (cycles, data)})
        uplink.run(16)
        assert uplink.grants[0][:4] == (8, 0, 0, 64)
        assert len(uplink.channel_states[0].drop_events) == (0 if accepted else 1)
        assert uplink.channel_states[0].committed_packets == (2 if accepted else 1)


# uplink records by hand

def test_two_packets_by_hand():
    cycles = [0, 1, 2, 3, 10, 11, 12, 13, 19, 20, 21, 22]
    first = packet_bytes([0x11, 0x22, 0x33])
    second = packet_bytes([0x44, 0x55])
    data = [0x00] + list(first) + list(second)
    uplink = quiet_uplink(stimulus={0: (cycles, data)})
    payloads = uplink.run(14)

    assert [grant[:4] for grant in uplink.grants] == [(2, 0, 0, 4), (7, 0, 4, 3)]
    header_a = bytes([0x60, 0x04, 0x00, crc8_bitwise([0x60, 0x04, 0x00])])
    header_b = bytes([0x40, 0x03, crc8_bitwise([0x40, 0x03])])
    record_a = header_a + bytes([0x03, 0x11, 0x22, 0x33])
    assert payloads[7] == bytes([0xD7]) + record_a + IDLE_RECORD * 5 + b"\x00\x00"
    assert payloads[12] == b"\x00\xd7" + header_b + bytes([0x02, 0x44, 0x55]) + IDLE_RECORD * 6
    assert payloads[0] == IDLE_RECORD * 8 + b"\x00\x00"

    frames = encode_uplink(payloads, 14)
    assert frames[0][0] == 0xF6 and frames[0][1] == 0x28
    descrambler = up_descrambler()
    plain = [descrambler.run(int.from_bytes(bytes(frame[2:28]), "big"), 208) for frame in frames]
    assert plain[0] == 0
    assert plain[8].to_bytes(26, "big") == payloads[7]


# grant rule

def eligible_uplink(channels=4, data=None):
    uplink = quiet_uplink(channels)
    for channel, amount in (data or {}).items():
        state = uplink.channel_states[channel]
        state.write = state.commit = state.visible = amount
    return uplink


def staging(uplink, channel, grant):
    burst = Burst(channel, grant, 0, 8, 8, bytes(8))
    uplink.held.append(burst)
    uplink.channel_states[channel].staging = burst
    return burst


def test_fill_burst_while_active_channel_stages():
    uplink = eligible_uplink(data={0: 300, 1: 200})
    uplink.active = 0
    uplink.channel_states[0].bursts_left = 2
    staging(uplink, 0, 8)
    uplink.round_robin = 1
    assert uplink._grant(10) == 1
    assert uplink.fill_bursts == 1
    assert uplink.active == 0 and uplink.channel_states[0].bursts_left == 2
    assert uplink.round_robin == 2


def test_transfer_ends_on_its_last_burst():
    uplink = eligible_uplink(data={0: 300, 2: 10})
    uplink.active = 0
    uplink.channel_states[0].bursts_left = 1
    assert uplink._grant(10) == 0
    assert uplink.active is None and uplink.round_robin == 1


def test_transfer_ends_when_active_channel_runs_dry():
    uplink = eligible_uplink(data={2: 100})
    uplink.active = 0
    uplink.channel_states[0].bursts_left = 3
    uplink.channel_states[2].count_shadow = 3
    assert uplink._grant(10) == 2
    assert uplink.active == 2 and uplink.channel_states[2].bursts_left == 2
    assert uplink.round_robin == 3


def held_burst(uplink, channel, grant, words, ready=True):
    burst = Burst(channel, grant, 0, 8 * words, 8 * words, bytes(8 * words))
    burst.ready = ready
    uplink.held.append(burst)
    return burst


def fill_ring(uplink, used):
    grant = 0
    while used:
        held_burst(uplink, 1 + grant % 3, grant, min(used, 16))
        used -= min(used, 16)
        grant += 1


@pytest.mark.parametrize("case, granted", [
    ("entries 7", 0), ("entries 8", None), ("free 17", 0), ("free 16", None),
    ("backlog 16", 0), ("backlog 17", None)])
def test_room_at_a_grant(case, granted):
    uplink = eligible_uplink(data={0: 10})
    kind, value = case.split()
    if kind == "entries":
        for index in range(int(value)):
            held_burst(uplink, 1 + index % 3, index, 1)
    elif kind == "free":
        fill_ring(uplink, RING_WORDS - int(value))
        assert uplink.free_words() == int(value)
    else:
        uplink.backlog = int(value)
    assert uplink._grant(9) == granted


def test_room_does_not_depend_on_the_burst():
    uplink = eligible_uplink(data={0: 3})
    fill_ring(uplink, RING_WORDS - 16)
    assert uplink._grant(9) is None
    held = uplink.held.pop()
    assert held.words == 16 and uplink.free_words() == 32
    assert uplink._grant(10) == 0 and uplink.held[-1].words == 1
    assert burst_words(7, 128) == 17 and burst_words(0, 128) == 16 and burst_words(5, 3) == 1
    assert burst_words(6, 3) == 2


def watch_grants(uplink):
    seen = []
    grant = uplink._grant

    def spy(n):
        state = {"n": n, "held": [(burst.channel, burst.ready) for burst in uplink.held],
                 "free": uplink.free_words(), "backlog": uplink.backlog, "room": uplink.room()}
        state["granted"] = grant(n)
        seen.append(state)
        return state["granted"]

    uplink._grant = spy
    return seen


def test_ring_admission_at_128_byte_bursts():
    uplink = eligible_uplink(data={0: 1007, 1: 1007, 2: 1007, 3: 1007})
    for channel in uplink.channel_states:
        channel.read = channel.read_before = 7
    seen = watch_grants(uplink)
    for n in range(40):
        uplink._enable(n)
    assert [state["backlog"] for state in seen[:5]] == [0, 8, 16, 24, 15]
    assert [state["granted"] for state in seen[:5]] == [0, 1, 2, None, None]
    assert seen[4]["free"] == RING_WORDS - 3 * 17
    assert all(words == 17 for *_, words in uplink.allocations)
    for state in seen:
        assert (state["granted"] is not None) == state["room"]
        assert len(state["held"]) <= 3 and state["free"] >= 0
    released = [state["n"] for state in seen if state["n"] > 4 and state["room"]]
    assert released and seen[released[0] - 1]["free"] == 13


def backlogged_uplink(channels, burst, frames, seed=3):
    stimulus = []
    for channel in range(channels):
        cycles, data = channel_stimulus(seed, channel, FRAME_CYCLES * frames, channel % FRAME_CYCLES,
                                        [Segment(0, "backlogged")])
        stimulus.append((cycles.tolist(), data.tolist()))
    uplink = quiet_uplink(channels, stimulus=dict(enumerate(stimulus)))
    for channel in uplink.channel_states:
        channel.burst_shadow = channel.burst_active = burst
    return uplink


def test_queue_entries_and_ring_words_wrap():
    uplink = backlogged_uplink(10, 32, 400)
    seen = watch_grants(uplink)
    uplink.run(400)
    allocations = uplink.allocations
    assert len(allocations) > 200
    wraps = 0
    for before, after in zip(allocations, allocations[1:]):
        assert after[2] == (before[2] + 1) % QUEUE_ENTRIES
        assert after[3] == (before[3] + before[4]) % RING_WORDS
        wraps += after[3] < before[3]
    assert wraps > 10
    assert max(len(state["held"]) for state in seen) == QUEUE_ENTRIES
    for state in seen:
        assert state["free"] >= RING_WORDS - 5 * len(state["held"])
    sent = [channel for _, kind, channel, _ in uplink.records if kind == KIND_DATA]
    assert sent == [channel for _, channel, *_ in allocations][:len(sent)]
    late = uplink.frame_bytes[100:]
    assert sum(row[KIND_IDLE] for row in late) == 0


def test_cut_in_the_middle_of_the_ring():
    uplink = eligible_uplink(data={0: 1000, 1: 1000, 2: 1000})
    uplink.next_word = 40
    uplink.corrupted = {uplink.region_words + 5: [0, {3, 40}]}
    uplink.queue.push(95, b"\x01\x07\x02\x00\x00\x12\x34\x00")
    seen = watch_grants(uplink)
    for n in range(24):
        uplink._enable(n)
    assert uplink.allocations[:3] == [(0, 0, 0, 40, 16), (1, 1, 1, 56, 16), (2, 2, 2, 8, 16)]
    assert uplink.ded_cuts == [(6, 1, 40, 960)]
    order = [(kind, channel, length) for _, kind, channel, length in uplink.records if kind != KIND_IDLE]
    assert order[:5] == [(KIND_DATA, 0, 132), (KIND_DATA, 1, 44), (KIND_PRIORITY, 0, 11),
                         (KIND_MARKER, 1, 6), (KIND_DATA, 2, 132)]
    marker = next(n for n, kind, _, _ in uplink.records if kind == KIND_MARKER)
    for state in seen:
        if 6 <= state["n"] <= marker:
            assert (1, True) in state["held"] and state["free"] <= RING_WORDS - 32
    assert all(channel != 1 for channel, _ in seen[marker + 1]["held"])


# staging ring words

def ring_run(word_flips=(), bank_flips=(), frames=150, monitor=None):
    uplink = backlogged_uplink(3, 128, frames)
    uplink.flips = sorted(bank_flips)
    uplink.ring = RingFlips(word_flips)
    uplink.monitor = monitor
    uplink.run(frames)
    return uplink


def split_records(stream):
    records = []
    position = 0
    while position + 3 <= len(stream):
        tag, length = stream[position], stream[position + 1]
        size = 4 if tag & 0x20 else 3
        end = position + size + length
        if end > len(stream):
            break
        records.append((tag >> 6, tag & 0x1F, stream[position + size:end]))
        position = end
    return records


def ring_burst(uplink, after=40):
    for grant, allocation in zip(uplink.grants, uplink.allocations):
        if grant[0] >= after and allocation[4] >= 16:
            return grant, allocation
    raise AssertionError("no 128-byte burst")


def sent_records(uplink):
    return [record for record in split_records(b"".join(uplink.payloads)) if record[0] != KIND_IDLE]


def test_double_flip_in_a_ring_word_damages_its_record():
    clean = ring_run()
    grant, allocation = ring_burst(clean)
    n, channel, start, length, _, _ = grant
    first_word = allocation[3]
    window = clean.ring.windows[(n, channel, 5)]
    cycle = (FRAME_CYCLES * (n + 5) + window[0]) // 2
    index = (first_word + 5) % RING_WORDS
    monitor = UpsetMonitor()
    damaged = ring_run([(cycle, ACT_RING, index, 34), (cycle, ACT_RING, index, 8)], monitor=monitor)

    # bytes 3 and 6 of word 5 go out flipped, and a marker with reason 0x04 follows
    before, after = sent_records(clean), sent_records(damaged)
    position = clean.grants.index(grant)
    assert before[position][:2] == (KIND_DATA, channel) and len(before[position][2]) == length
    expected = bytearray(before[position][2])
    expected[40 + 3 - start % 8] ^= 1 << 2
    expected[40 + 6 - start % 8] ^= 1 << 0
    assert after[position] == (KIND_DATA, channel, bytes(expected))
    assert after[position + 1] == (KIND_MARKER, channel, bytes([0x04, 0, 0]))
    assert after[:position] == before[:position]
    assert after[position + 2:position + 20] == before[position + 1:position + 19]
    assert [entry[:2] for entry in damaged.ring.damaged] == [(n, channel)]
    assert monitor.windows == [(3, window[0] + 1, window[1] + 1)]


def test_single_flip_in_a_ring_word_is_corrected_and_counted():
    clean = ring_run()
    (n, channel, _, _, _, _), (_, _, _, first_word, _) = ring_burst(clean)
    window = clean.ring.windows[(n, channel, 3)]
    cycle = (FRAME_CYCLES * (n + 5) + window[0]) // 2
    monitor = UpsetMonitor()
    flipped = ring_run([(cycle, ACT_RING, (first_word + 3) % RING_WORDS, 60)], monitor=monitor)
    assert flipped.payloads == clean.payloads
    assert flipped.ring.damaged == [] and len(flipped.ring.errors) == 1
    assert monitor.windows == [(3, window[0] + 1, window[1] + 1)]
    with pytest.raises(UnmodelledRegister):
        monitor.alarm(window[0] + 4)
    assert monitor.alarm(window[1] + 3) and not monitor.alarm(window[0] + 2)
    assert monitor.count(3, -1, window[1] + 3) == 1 and monitor.count(3, window[1] + 2, window[1] + 9) == 0
    with pytest.raises(UnmodelledRegister):
        monitor.count(3, window[0] + 3, window[1] + 9)


@pytest.mark.parametrize("place", ["read", "write"])
def test_ring_flip_of_unknown_order_is_refused(place):
    clean = ring_run()
    (n, channel, _, _, _, _), (_, _, _, first_word, _) = ring_burst(clean)
    window = clean.ring.windows[(n, channel, 4)]
    cycle = window[1] if place == "read" else FRAME_CYCLES * (n + 5) - 1
    index = (first_word + 4) % RING_WORDS
    with pytest.raises(ModelError):
        ring_run([(cycle, ACT_RING, index, 3), (cycle, ACT_RING, index, 9)])


def test_ring_flip_after_the_read_or_before_the_request_changes_nothing():
    clean = ring_run()
    (n, channel, _, _, _, _), (_, _, _, first_word, _) = ring_burst(clean)
    late = clean.ring.windows[(n, channel, 4)][1] + 1
    early = FRAME_CYCLES * n + 4
    index = (first_word + 4) % RING_WORDS
    flipped = ring_run([(cycle, ACT_RING, index, bit) for cycle in (early, late) for bit in (3, 9)])
    assert flipped.payloads == clean.payloads and flipped.ring.errors == []


def test_core_reset_drops_the_marker_of_a_damaged_record_in_flight():
    clean = ring_run()
    (n, channel, start, _, _, _), (_, _, _, first_word, _) = ring_burst(clean)
    window = clean.ring.windows[(n, channel, 4)]
    cycle = (FRAME_CYCLES * (n + 5) + window[0]) // 2
    index = (first_word + 4) % RING_WORDS
    flips = [(cycle, ACT_RING, index, bit) for bit in (3, 9)]
    uplink = backlogged_uplink(3, 128, 150)
    uplink.ring = RingFlips(flips)
    uplink.request_core_reset(window[1])
    uplink.run(150)
    assert uplink.core_resets == [window[1] // FRAME_CYCLES + 1]
    assert len(uplink.ring.errors) == 1 and uplink.ring.damaged == []
    reasons = [record[2][0] for record in sent_records(uplink) if record[0] == KIND_MARKER]
    assert reasons == [0x03, 0x03, 0x03]


def cut_burst(uplink, words_before):
    (n, channel, start, length, _, _), allocation = ring_burst(uplink)
    flat = channel * uplink.region_words + (start // 8 + words_before) % uplink.region_words
    return (n, channel, start), allocation, [(FRAME_CYCLES * n - 4, flat, 5), (FRAME_CYCLES * n - 4, flat, 50)]


def test_cut_and_damaged_record_is_followed_by_one_ring_marker():
    (n, channel, start), allocation, bank = cut_burst(ring_run(), 8)
    cut = ring_run(bank_flips=bank)
    window = cut.ring.windows[(n, channel, 3)]
    index = (allocation[3] + 3) % RING_WORDS
    cycle = (FRAME_CYCLES * (n + 5) + window[0]) // 2
    both = ring_run([(cycle, ACT_RING, index, 7), (cycle, ACT_RING, index, 15)], bank_flips=bank)
    (_, _, length, dropped), = [entry for entry in cut.ded_cuts if entry[:2] == (n + 5, channel)]
    assert length == 64 - start % 8
    markers = [record for record in sent_records(both) if record[0] == KIND_MARKER]
    assert markers == [(KIND_MARKER, channel, bytes([0x04, dropped >> 8, dropped & 0xFF]))]
    assert [record[0] for record in sent_records(cut) if record[0] == KIND_MARKER] == [KIND_MARKER]


def test_ring_word_past_the_record_damages_nothing():
    # the cut word itself is read by the take into the record's last word
    (n, channel, _), allocation, bank = cut_burst(ring_run(), 4)
    cut = ring_run(bank_flips=bank)
    window = cut.ring.windows[(n, channel, 4)]
    index = (allocation[3] + 4) % RING_WORDS
    flipped = ring_run([(window[0] - 1, ACT_RING, index, 20), (window[0] - 1, ACT_RING, index, 40)],
                       bank_flips=bank)
    assert flipped.payloads == cut.payloads
    assert flipped.ring.errors == [] and flipped.ring.damaged == []


def test_first_burst_after_a_core_reset_takes_ring_word_zero():
    stimulus = {}
    for channel in range(3):
        cycles, data = channel_stimulus(4, channel, FRAME_CYCLES * 200, channel, [Segment(0, "random")])
        stimulus[channel] = (cycles.tolist(), data.tolist())
    uplink = quiet_uplink(3, stimulus=stimulus)
    uplink.request_core_reset(FRAME_CYCLES * 60 + 3)
    uplink.run(200)
    assert uplink.core_resets == [61]
    before = [entry for entry in uplink.allocations if entry[0] < 61]
    after = [entry for entry in uplink.allocations if entry[0] >= 61]
    assert ((before[-1][2] + 1) % QUEUE_ENTRIES, (before[-1][3] + before[-1][4]) % RING_WORDS) != (0, 0)
    assert after[0][2:4] == (0, 0)
    assert after[1][2:4] == (1, after[0][4])


# back-end rules

def data_record(channel, payload, offset=None):
    return record_header(KIND_DATA, channel, len(payload), offset) + bytes(payload)


def marker(channel, reason, dropped=0):
    return record_header(KIND_MARKER, channel, 3) + bytes([reason, dropped >> 8, dropped & 0xFF])


def parse(*records):
    stream = b"".join(records)
    return parse_records(stream, [False] * len(stream))


def test_packets_wait_for_the_record_after_their_data_record():
    first = data_record(2, [3, 1, 2, 3, 2, 4], offset=0)
    report = parse(first)
    assert report["packets"] == {} and report["held"] == {2: 1}
    report = parse(first, IDLE_RECORD, data_record(5, [1, 9], offset=0))
    assert report["packets"] == {2: [bytes([1, 2, 3])]} and report["held"] == {5: 1}


def test_ring_marker_discards_the_damaged_packets_up_to_a_start_flag():
    report = parse(data_record(2, [2, 7, 7, 3, 1], offset=0), data_record(2, [2, 3, 2, 5, 5]),
                   marker(2, 0x04), data_record(2, [6, 6, 1, 8]), data_record(4, [1, 1], offset=0),
                   data_record(2, [9, 2, 4, 4], offset=1), data_record(4, [1, 2]))
    assert report["packets"] == {2: [bytes([7, 7]), bytes([4, 4])], 4: [bytes([1])]}
    assert report["discarded"] == {2: 2} and report["skipped"] == {2: 4}
    assert report["markers"] == [(2, 0x04, 0)]


def test_bank_marker_keeps_the_packets_of_its_cut_record():
    report = parse(data_record(1, [2, 7, 7, 3, 1], offset=0), marker(1, 0x01, 40),
                   data_record(1, [1, 5], offset=0), data_record(3, [1, 6], offset=0))
    assert report["packets"] == {1: [bytes([7, 7]), bytes([5])]}
    assert report["discarded"] == {1: 1}


def test_data_after_a_bank_or_reset_marker_begins_at_a_packet_start():
    for reason in (0x01, 0x02):
        report = parse(data_record(1, [2, 7, 7, 3, 1], offset=0), marker(1, reason, 40),
                       data_record(1, [1, 5]), data_record(3, [1, 6], offset=0))
        assert report["packets"] == {1: [bytes([7, 7]), bytes([5])]} and report["skipped"] == {}


def test_priority_and_reset_records_leave_the_packets_held():
    message = record_header(KIND_PRIORITY, 0, 5) + bytes([2, 0, 0, 9, 1])
    report = parse(data_record(2, [2, 7, 7], offset=0), message, marker(3, 0x02, 9))
    assert report["packets"] == {} and report["held"] == {2: 1}
    report = parse(data_record(2, [2, 7, 7], offset=0), message, marker(2, 0x04))
    assert report["packets"] == {} and report["discarded"] == {2: 1}


def test_core_reset_marker_discards_the_held_packets():
    report = parse(data_record(1, [2, 7, 7, 1], offset=0), data_record(4, [2, 8], offset=0),
                   marker(0, 0x03), marker(1, 0x03), data_record(1, [1, 5], offset=0),
                   data_record(3, [1, 6], offset=0))
    assert report["packets"] == {1: [bytes([7, 7]), bytes([5])]}
    assert report["discarded"] == {1: 1, 4: 1}


def test_cleared_marker_is_a_loss_ahead_of_the_core_reset_markers():
    report = parse(data_record(1, [2, 7, 7, 3, 1], offset=0), data_record(4, [2, 8], offset=0),
                   marker(1, 0x00), marker(0, 0x03), marker(1, 0x03), data_record(1, [1, 5], offset=0))
    assert report["markers"] == [(1, 0x00, 0), (0, 0x03, 0), (1, 0x03, 0)]
    assert report["packets"] == {1: [bytes([7, 7])]} and report["discarded"] == {1: 1, 4: 1}
    assert report["held"] == {1: 1}
    assert report["stream_errors"] == 0
    message = record_header(KIND_PRIORITY, 0, 5) + bytes([2, 0, 0, 9, 1])
    assert parse(marker(2, 0x00), message, marker(0, 0x03))["stream_errors"] == 0
    for record in (IDLE_RECORD, data_record(2, [1, 5], offset=0), marker(2, 0x02), marker(3, 0x00)):
        assert parse(marker(2, 0x00), record, marker(0, 0x03))["stream_errors"] == 1


@pytest.mark.parametrize("name, reasons", [
    ("ded_ring", [0x04, 0x04, 0x04, 0x01]), ("ded_ring_core_reset", [0x04] + [0x03] * 24)])
def test_ring_runs_pass_no_damaged_packet(name, reasons):
    scenario = SCENARIOS[name]()
    run = Run(Build(), scenario, scenario.frames, 1, 0.0, 0).execute()
    report = decode_frames(run.uplink_frames())
    assert report["stream_errors"] == 0 and report["uncorrectable"] == 0
    assert [reason for _, reason, _ in report["markers"]] == reasons
    damaged = {channel for _, channel, _ in run.uplink.ring.damaged}
    assert damaged <= set(report["discarded"])
    for channel, packets in report["packets"].items():
        committed = [packet[1:] for packet in run.uplink.channel_states[channel].packets]
        position = 0
        for packet in packets:
            position = committed.index(packet, position) + 1


def test_channel_reset_waits_for_every_queued_burst():
    uplink = eligible_uplink(channels=3, data={0: 3000, 1: 3000})
    seen = watch_grants(uplink)
    n = 0
    while True:
        uplink._enable(n)
        n += 1
        queued = [burst for burst in uplink.held if burst.channel == 1 and burst.free_at is None]
        if n > 10 and len(queued) == 2 and queued[0].ready and not queued[1].ready:
            break
    uplink.request_channel_reset(1, FRAME_CYCLES * n - 5)
    written = n
    while True:
        holding = any(burst.channel == 1 for burst in uplink.held
                      if burst.free_at is None or burst.free_at > n)
        uplink._enable(n)
        assert seen[-1]["granted"] != 1
        if not holding:
            break
        assert not uplink.channel_resets and n < written + 40
        n += 1
    cleared = n
    assert cleared == max(burst.free_at for burst in queued)
    granted = [grant for grant in uplink.grants if grant[1] == 1]
    assert granted[-1][0] < written
    assert uplink.channel_resets == [(cleared, 1, 3000 - sum(grant[3] for grant in granted))]
    assert [grant[1] for grant in uplink.grants if written <= grant[0] < cleared].count(0) >= 1
    assert uplink.channel_states[1].read == 0 and uplink.channel_states[1].visible == 0


# t_w of 98 puts the clearing enable T' at 99, enable 11
RESET_WRITTEN = 98
RESET_ENABLE = 11


def spaced_stream(ends, packets, step=3):
    """An idle byte and a packet for each end cycle, one byte every step cycles up to its end."""
    cycles, data = [], []
    for end, packet in zip(ends, packets):
        body = b"\x00" + packet
        cycles += [end - step * (len(body) - 1 - index) for index in range(len(body))]
        data += list(body)
    return cycles, data


def reset_uplink(cycles, data, written=RESET_WRITTEN, keep=None):
    uplink = quiet_uplink(stimulus={0: (cycles, data)})
    if keep is not None:
        uplink.write_channel_register(0, 0, 0x0005, -1)
        uplink.write_suppress_keep(keep, -1)
    uplink.request_channel_reset(0, written)
    return uplink


@pytest.mark.parametrize("offset", range(-4, 2))
def test_channel_reset_counts_every_packet_committed_up_to_the_write(offset):
    # second CRC byte in T' + offset; from T' - 3 on the packet is committed but not yet visible
    end = FRAME_CYCLES * RESET_ENABLE + offset
    uplink = reset_uplink(*spaced_stream([end], [packet_bytes([0x5A])]))
    payloads = uplink.run(RESET_ENABLE + 4)
    committed = end <= RESET_WRITTEN
    dropped = 2 if committed else 0
    channel = uplink.channel_states[0]
    assert channel.commit_cycles == ([end] if committed else [])
    assert uplink.grants == []
    assert uplink.channel_resets == [(RESET_ENABLE, 0, dropped)]
    assert fel_up.marker_record(0, fel_up.MARK_CHANNEL_RESET, dropped) in payloads[RESET_ENABLE]
    assert channel.commit == 0 and channel.state == HUNT


def test_channel_reset_marker_still_pending_takes_the_new_commits():
    # the record stream pauses in PRBS mode, so the first marker is still pending at the second clear
    second_written = RESET_WRITTEN + 6 * FRAME_CYCLES
    cycles, data = spaced_stream([RESET_WRITTEN - 1, second_written],
                                 [packet_bytes([0x5A]), packet_bytes([0x11, 0x22, 0x33])])
    uplink = reset_uplink(cycles, data)
    uplink.write_up_mode(fel_up.MODE_PRBS, 40)
    uplink.run(RESET_ENABLE + 2)
    assert uplink.channel_resets == [(RESET_ENABLE, 0, 2)] and uplink.channel_markers == {0: 2}
    uplink.request_channel_reset(0, second_written)
    uplink.write_up_mode(fel_up.MODE_RECORDS, second_written + 3 * FRAME_CYCLES)
    uplink.run(RESET_ENABLE + 12)
    assert uplink.channel_resets[1] == (RESET_ENABLE + 6, 0, 4)
    stream = b"".join(payload for payload, mode in zip(uplink.payloads, uplink.payload_modes)
                      if mode == fel_up.MODE_RECORDS)
    assert stream.count(fel_up.marker_record(0, fel_up.MARK_CHANNEL_RESET, 6)) == 1
    assert all(fel_up.marker_record(0, fel_up.MARK_CHANNEL_RESET, count) not in stream for count in (2, 4))


@pytest.mark.parametrize("keep, payload, suppressed, dropped", [
    (2, [0x11, 0x22, 0, 0, 0], True, 2 + 3),
    (0, [0, 0, 0], True, 2),
    (0, [0, 0, 1], False, 2 + 4),
])
def test_channel_reset_counts_a_suppressed_packet_as_committed(keep, payload, suppressed, dropped):
    # a whole packet visible at T' and a second one ending in t_w, one byte a cycle
    cycles, data = spaced_stream([RESET_WRITTEN - 6, RESET_WRITTEN], [packet_bytes([0x5A]), packet_bytes(payload)],
                                 step=1)
    uplink = reset_uplink(cycles, data, keep=keep)
    uplink.run(RESET_ENABLE + 2)
    channel = uplink.channel_states[0]
    assert len(channel.suppress_events) == int(suppressed)
    assert uplink.channel_resets == [(RESET_ENABLE, 0, dropped)]


def account_report(*records):
    report = parse(*records)
    report.update({"uncorrectable": 0, "header_errors": 0, "stream_errors": 0})
    return report


def test_accounts_find_a_committed_byte_in_no_record_or_marker():
    from fel_loss import compare_accounts

    expected = {"committed": {"0": 6, "1": 0}, "markers": [[0, 0x02, 2]],
                "errors": {"uncorrectable": 0, "header_errors": 0, "stream_errors": 0}}
    sent = data_record(0, [3, 1, 2, 3], offset=0)
    ok, lines = compare_accounts(expected, account_report(sent, marker(0, 0x02, 2)))
    assert ok and lines[-1].startswith("FIGURE committed_bytes 6: 4 in data records, 2 in markers, 0 unaccounted")
    ok, lines = compare_accounts(expected, account_report(sent, marker(0, 0x02, 0)))
    assert not ok
    assert "FAIL channel 0 channel-reset marker 1: 0x0000 bytes dropped, expected 0x0002" in lines
    assert "FAIL channel 0: 6 bytes committed, 4 in data records, 0 in markers, 2 unaccounted" in lines
    ok, lines = compare_accounts(expected, account_report(sent, marker(0, 0x02, 2), marker(1, 0x02, 0)))
    assert not ok and "FAIL channel 1 channel-reset marker 1: 0x0000 bytes dropped, expected none" in lines


@pytest.mark.parametrize("channels", (24, 32))
def test_channel_reset_commit_scenario_follows_the_rule(channels):
    from fel_loss import compare_accounts, expected_accounts

    run = Run(Build(channels=channels, region=1024 * channels // 24), SCENARIOS["channel_reset_commit"](),
              SCENARIOS["channel_reset_commit"].frames, 1, 0.0, 0).execute()
    dropped = [count for _, _, count in run.uplink.channel_resets]
    assert dropped == [2, 2, 2, 2, 0, 0, 0, 2, 3, 2, 4]
    frames = run.uplink_frames()
    expected = expected_accounts(run.uplink, frames)
    assert [marker[2] for marker in expected["markers"]] == [2, 2, 2, 2, 0, 0, 0, 2, 3, 6]
    ok, lines = compare_accounts(expected, decode_uplink(frames))
    assert ok, lines


def test_priority_reset_waits_for_staging_then_restarts_at_channel_zero():
    uplink = eligible_uplink(data={0: 500, 2: 500, 3: 500})
    uplink.round_robin = 2
    staging(uplink, 3, 0)
    uplink.request_priority_reset(9)
    for n in range(2, 5):
        uplink._enable(n)
        assert uplink.priority_pending
    assert all(grant[0] < 2 for grant in uplink.grants)
    uplink._enable(5)
    assert not uplink.priority_pending and uplink.priority_resets == [5]
    assert uplink.grants[-1][:2] == (5, 0)


def in_transfer(uplink, channel, burst, count, left):
    state = uplink.channel_states[channel]
    state.burst_active = state.burst_shadow = burst
    state.count_active = state.count_shadow = count
    state.bursts_left = left
    uplink.active = channel
    uplink.round_robin = channel + 1
    return state


def test_priority_reset_ending_a_transfer_loads_the_shadow_before_the_grant():
    uplink = eligible_uplink(data={0: 500})
    state = in_transfer(uplink, 0, 16, 12, 10)
    staging(uplink, 0, 0)
    state.burst_shadow, state.count_shadow = 40, 3
    uplink.request_priority_reset(9)
    for n in range(2, 5):
        uplink._enable(n)
        assert uplink.priority_pending and (state.burst_active, state.count_active) == (16, 12)
    uplink._enable(5)
    assert uplink.priority_resets == [5]
    assert uplink.grants[-1][:5] == (5, 0, 8, 40, False)
    assert uplink.active == 0 and state.bursts_left == 2
    assert uplink.channel_register(0, fel_sc.CH_BURST_ACTIVE, 60) == 40
    assert uplink.channel_register(0, fel_sc.CH_COUNT_ACTIVE, 60) == 3


def test_priority_reset_restarts_at_channel_zero_with_its_new_configuration():
    uplink = eligible_uplink(channels=32, data={0: 500, 31: 500})
    state = in_transfer(uplink, 0, 16, 12, 8)
    staging(uplink, 0, 0)
    state.burst_shadow, state.count_shadow = 32, 2
    uplink.request_priority_reset(1)
    for n in range(1, 6):
        uplink._enable(n)
    assert uplink.priority_resets == [5]
    assert uplink.grants[-1][:5] == (5, 0, 8, 32, False)
    assert uplink.round_robin == 1 and state.bursts_left == 1
    uplink._enable(6)
    assert uplink.grants[-1][:2] == (6, 31) and uplink.grants[-1][4]


def test_transfer_ended_at_step_one_loads_the_shadow_at_that_enable():
    uplink = eligible_uplink(data={2: 100})
    state = in_transfer(uplink, 0, 16, 12, 5)
    state.burst_shadow, state.count_shadow = 40, 3
    uplink._enable(3)
    assert uplink.active is None and uplink.grants[-1][:2] == (3, 2)
    assert (state.burst_active, state.count_active) == (40, 3)
    assert uplink.channel_register(0, fel_sc.CH_BURST_ACTIVE, 33) == 40


@pytest.mark.parametrize("seed", range(1, 6))
@pytest.mark.parametrize("channels,region", [(24, 1024), (32, 4096)])
def test_prio_reset_shadow_places_both_resets(channels, region, seed):
    scenario = SCENARIOS["prio_reset_shadow"]()
    run = Run(Build(channels, region), scenario, scenario.frames, seed, 0.0, 0).execute()
    first, second = scenario.phases
    assert run.uplink.priority_resets == [first["done"], second["done"]]
    grants = {n: grant for n, *grant in run.uplink.grants}
    assert grants[first["done"]][0] == 0 and grants[first["done"]][2] == 40
    assert grants[second["done"]][0] == 0 and grants[second["done"]][2] == 32
    assert grants[second["done"] + 1][0] == channels - 1
    values = fel_scen.read_values(run)
    assert [values[f"{name} after reset {number}"] for number in (1, 2)
            for name in ("BURST_ACTIVE", "COUNT_ACTIVE")] == [40, 3, 32, 2]


# slow control

def test_request_words_and_check():
    words = request_words(CMD_WRITE, 12, 0x0104, 0x0003)
    assert words[:3] == [0xA10C, 0x0104, 0x0003]
    assert words[3] == crc8_bitwise([0xA1, 0x0C, 0x01, 0x04, 0x00, 0x03])
    assert request_words(CMD_READ, 0xFF, 0xABCD, 0)[0] == 0xA2FF


def test_sc_command_frames_carry_the_request(capsys):
    assert fel.main(["sc", "write", "0x0104", "0x0003", "--seq", "12"]) == 0
    lines = [line for line in capsys.readouterr().out.split() if not line.startswith("//") and line]
    frames = [bytes.fromhex(line) for line in lines if len(line) == 18]
    assert len(frames) == 5 and all(frame[0] == HEADER for frame in frames)
    descrambler = dl_descrambler(0)
    words = [(descrambler.run(int.from_bytes(frame[1:7], "big"), 48) >> 8) & 0xFFFF for frame in frames]
    assert words == [0x0000] + request_words(CMD_WRITE, 12, 0x0104, 0x0003)


def test_agent_duplicates_and_errors():
    agent = Agent()
    request = request_words(CMD_WRITE, 3, 0x0105, 0x0020)
    other = request_words(CMD_WRITE, 3, 0x0105, 0x0021)
    bad = list(request)
    bad[3] ^= 0x40
    stream = [0, *request, 0, *request, 0, *other, 0, *bad, 0, 0xA3 << 8, 0, request[0], request[1]]
    for index, word in enumerate(stream):
        agent.frame(True, word, 9 * index)
    agent.frame(False, 0, 9 * len(stream))
    assert [access.duplicate for access in agent.accesses] == [False, True, False]
    assert agent.accesses[0].cycle == 9 * 4 + 16
    # the duplicate counts in the cycle after its access
    assert agent.events["SC_CRC"] == [9 * 19 + 7]
    assert agent.events["SC_ABORT"] == [9 * 21 + 7, 9 * 25 + 7]
    assert agent.events["SC_DUPLICATE"] == [9 * 9 + 17]


def test_request_through_the_downlink():
    frames, _ = request_frames(request_words(CMD_READ, 7, 0x0000, 0), idle_words=30)
    frames += [Transmitter().frame(0, 0, 0)] * 5
    bits = np.unpackbits(np.frombuffer(b"".join(frames), dtype=np.uint8))[5:]
    bits = bits[:len(bits) - len(bits) % 8]
    delivered = Receiver(DownlinkConfig()).run(bits)
    agent = Agent()
    for frame in delivered:
        agent.frame(frame.good, frame.sc, frame.t_last)
    check_frame = next(frame for frame in delivered if frame.start + 5 == 72 * 33)
    accesses = [(access.sequence, access.command, access.address) for access in agent.accesses]
    assert accesses == [(7, CMD_READ, 0)]
    assert agent.accesses[0].cycle == check_frame.t_last + 16


def test_status_message_bytes_and_interval():
    assert status_message(3, 0x1234, True) == bytes([0x02, 0x03, 0x12, 0x34, 0x01, 0x00, 0x00])
    assert status_message(3, 0x1234, False, True, 1, (0, 0xFFF0)) == bytes(
        [0x02, 0x03, 0x12, 0x34, 0x0E, 0xFF, 0xF0])
    uplink = quiet_uplink()
    payloads = uplink.run(1030)
    record = record_header(KIND_PRIORITY, 0, 7) + status_message(0, 1023, True)
    assert record[:3] == bytes([0xC0, 0x07, crc8_bitwise([0xC0, 0x07])])
    assert payloads[1024][1:11] == record
    assert all(record not in payload for payload in payloads[:1024])


def test_status_interval_counts_from_the_enable_after_its_load():
    uplink = quiet_uplink()
    uplink.write_status_interval(64, 9 * 100 - 3)
    payloads = uplink.run(110)
    record = record_header(KIND_PRIORITY, 0, 7) + status_message(0, 101, True)
    assert record in payloads[102] and all(record not in payload for payload in payloads[:102])


def test_unmodelled_register_read_raises():
    uplink = quiet_uplink()
    registers = RegisterFile(4, 1024, uplink, None, Agent(), [])
    with pytest.raises(UnmodelledRegister):
        registers.read(ADDR_SCHED_STATUS, 100)
    assert registers.read(0x0003, 100) is None
    assert registers.read(0x0000, 100) == 0x4B46
    assert registers.read(0x0002, 100) == 4 | (10 << 8)


# decoding

def small_run(name="e2e_one_channel", frames=400):
    scenario = SCENARIOS[name]()
    return Run(Build(), scenario, frames, 3, 0.0, 0).execute()


def test_decode_recovers_the_committed_packets():
    run = small_run()
    report = decode_frames(run.uplink_frames())
    assert report["uncorrectable"] == 0 and report["stream_errors"] == 0
    committed = [packet[1:] for packet in run.uplink.channel_states[0].packets]
    recovered = report["packets"][0]
    assert len(recovered) >= len(committed) - 3
    assert recovered == committed[:len(recovered)]


def test_decode_corrects_and_resynchronizes():
    run = small_run("all_channels", 300)
    frames = run.uplink_frames().copy()
    frames[100, 2] ^= 0x5A
    frames[100, 3] ^= 0x01
    frames[150:157, 2:12:2] ^= 0xFF
    report = decode_frames(frames)
    assert report["corrected"] == 2
    assert report["uncorrectable"] == 7
    assert report["resyncs"] == 1 and report["stream_errors"] == 0
    for channel, packets in report["packets"].items():
        committed = [packet[1:] for packet in run.uplink.channel_states[channel].packets]
        position = 0
        for packet in packets:
            position = committed.index(packet, position) + 1


# cuts, markers and selection

def test_double_bit_error_cuts_the_record():
    uplink = quiet_uplink()
    channel = uplink.channel_states[0]
    channel.visible = 60
    payload = bytes([39] + list(range(1, 40)))
    uplink.corrupted = {2: [100, {3, 9}]}
    slot = Burst(0, 20, 4, 40, 60, payload)
    uplink._complete(slot, 25)
    data, marker = slot.records
    header = bytes([0x60, 12, 0, crc8_bitwise([0x60, 12, 0])])
    assert data[0] == header + payload[:12]
    assert marker[0] == bytes([0x80, 3, crc8_bitwise([0x80, 3]), 0x01, 0, 44])
    assert channel.read == 60 and channel.packet_left == 0 and channel.since_flag == 7

    uplink.corrupted = {0: [100, {1, 70}]}
    slot = Burst(0, 40, 4, 40, 60, payload)
    uplink._complete(slot, 45)
    assert [record[1] for record in slot.records] == [2]
    assert slot.records[0][0][3:] == bytes([0x01, 0, 56])


def test_start_flag_every_eighth_record_with_a_packet_start():
    uplink = quiet_uplink()
    channel = uplink.channel_states[0]
    flags = []
    for index in range(10):
        slot = Burst(0, index, 4 * index, 4, 1000, bytes([3, 1, 2, 3]))
        uplink._complete(slot, index + 5)
        flags.append(slot.records[0][0][0] >> 5 & 1)
    assert flags == [1, 0, 0, 0, 0, 0, 0, 0, 1, 0]
    assert channel.packet_left == 0


def complete_and_take(uplink, payloads, due_before=()):
    channel = uplink.channel_states[0]
    headers = []
    for index, payload in enumerate(payloads):
        slot = Burst(0, index, 4 * index, len(payload), 1000, bytes(payload))
        uplink._complete(slot, index + 5)
        if index in due_before:
            channel.flag_due = True
        record = uplink._select(index + 5, False)
        headers.append(record.data[:record.header])
    return headers


def test_flag_due_forces_the_start_flag_of_the_next_record_with_a_packet_start():
    # a start at 0, one at 0 with since_flag 0, none, one at offset 2
    payloads = [[3, 1, 2, 3], [9, 1, 2, 3], [1, 2, 3, 4], [5, 6, 2, 9], [1, 1, 1, 1]]
    clean = quiet_uplink()
    plain = complete_and_take(clean, payloads)
    assert [header[0] >> 5 & 1 for header in plain] == [1, 0, 0, 0, 0]

    uplink = quiet_uplink()
    channel = uplink.channel_states[0]
    forced = complete_and_take(uplink, payloads, due_before=(1,))
    assert forced[1] == record_header(KIND_DATA, 0, 4, 0)
    assert forced[:1] + forced[2:] == plain[:1] + plain[2:]
    assert not channel.flag_due and uplink.forced_flags == [(6, 0, 1, 0)]
    assert (channel.since_flag, channel.packet_left) == (clean.channel_states[0].since_flag,
                                                         clean.channel_states[0].packet_left)

    # a record without a packet start leaves the channel flag-due
    uplink = quiet_uplink()
    forced = complete_and_take(uplink, payloads, due_before=(2,))
    assert forced[2] == plain[2] and forced[4] == plain[4]
    assert forced[3] == record_header(KIND_DATA, 0, 4, 2)
    assert uplink.forced_flags == [(8, 0, 3, 2)]


def test_record_already_flagged_clears_the_flag_due_state():
    uplink = quiet_uplink()
    forced = complete_and_take(uplink, [[3, 1, 2, 3], [1, 1, 1, 1]], due_before=(0,))
    assert forced == [record_header(KIND_DATA, 0, 4, 0), record_header(KIND_DATA, 0, 4)]
    assert uplink.forced_flags == [] and not uplink.channel_states[0].flag_due


@pytest.mark.parametrize("packet_left, flagged", [(11, True), (12, False)])
def test_forced_flag_of_a_cut_record_is_judged_on_its_cut_length(packet_left, flagged):
    uplink = quiet_uplink()
    channel = uplink.channel_states[0]
    channel.visible = 60
    channel.packet_left = packet_left
    channel.since_flag = 3
    channel.flag_due = True
    uplink.corrupted = {2: [100, {3, 9}]}
    slot = Burst(0, 20, 4, 40, 60, bytes(range(1, 41)))
    uplink._complete(slot, 25)
    record = uplink._select(25, False)
    offset = packet_left if flagged else None
    assert record.data == record_header(KIND_DATA, 0, 12, offset) + bytes(range(1, 13))
    assert channel.flag_due != flagged
    assert (channel.since_flag, channel.packet_left) == (7, 0)


def test_resets_clear_the_flag_due_state():
    uplink = quiet_uplink()
    assert not any(channel.flag_due for channel in uplink.channel_states)
    for channel in uplink.channel_states:
        channel.flag_due = True
    uplink._clear_channel(uplink.channel_states[1], 10)
    assert [channel.flag_due for channel in uplink.channel_states] == [True, False, True, True]
    uplink._core_reset(11)
    assert not any(channel.flag_due for channel in uplink.channel_states)


def damaged_ring_run(bits):
    clean = ring_run()
    (n, channel, _, _, _, _), (_, _, _, first_word, _) = ring_burst(clean)
    window = clean.ring.windows[(n, channel, 5)]
    cycle = (FRAME_CYCLES * (n + 5) + window[0]) // 2
    return n, channel, ring_run([(cycle, ACT_RING, (first_word + 5) % RING_WORDS, bit) for bit in bits])


def test_damage_forces_the_flag_of_the_channel_next_record_with_a_packet_start():
    n, channel, uplink = damaged_ring_run((34, 8))
    assert [entry[:2] for entry in uplink.ring.damaged] == [(n, channel)]
    (enable, index, grant, offset), = uplink.forced_flags
    assert index == channel and grant > n
    later = [record for record in uplink.data_records if record[1] == channel and record[2] > n]
    starts = [record for record in later if record[2] <= grant]
    assert starts[-1][2] == grant and starts[-1][5]
    burst = {entry[:2]: entry for entry in uplink.grants}[(grant, channel)]
    assert offset < burst[3]

    # the back end loses the packets with a byte in the damaged record and no other
    frames = len(uplink.payloads)
    expected = expected_losses(uplink, frames - 1)
    stream = b"".join(uplink.payloads)
    report = parse_records(stream, [False] * len(stream))
    lost = measured_losses(expected, report)
    assert lost == {key: entry["lost"] for key, entry in expected["channels"].items()}
    assert len(expected["channels"][str(channel)]["lost"]) >= 1
    assert all(not entry["lost"] for key, entry in expected["channels"].items() if key != str(channel))


def test_damage_found_at_the_load_of_a_forced_record_keeps_the_channel_flag_due():
    clean = ring_run()
    (n, channel, _, _, _, _), (_, _, _, first_word, _) = ring_burst(clean)
    window = clean.ring.windows[(n, channel, 5)]
    cycle = (FRAME_CYCLES * (n + 5) + window[0]) // 2
    flips = [(cycle, ACT_RING, (first_word + 5) % RING_WORDS, bit) for bit in (34, 8)]
    once = ring_run(flips)
    (_, _, grant, _), = once.forced_flags

    # words 0 and 1 of the forced record are read at its load, after the burst ahead is released
    allocation = next(entry for entry in once.allocations if entry[:2] == (grant, channel))
    load = once.ring.windows[(grant, channel, 1)]
    assert load[0] > FRAME_CYCLES * (grant + 5) + 1
    flips += [(load[0] - 1, ACT_RING, (allocation[3] + 1) % RING_WORDS, bit) for bit in (20, 41)]
    twice = ring_run(flips)
    assert [entry[:2] for entry in twice.ring.damaged] == [(n, channel), (grant, channel)]
    forced = [entry[2] for entry in twice.forced_flags if entry[1] == channel]
    assert len(forced) == 2 and forced[0] == grant < forced[1]


def test_single_flip_forces_no_flag():
    _, _, uplink = damaged_ring_run((34,))
    assert uplink.ring.damaged == [] and uplink.forced_flags == []


@pytest.mark.parametrize("name", ["ded_ring", "ded_ring_burst32"])
def test_ring_scenarios_lose_exactly_the_damaged_packets(name, monkeypatch):
    scenario = SCENARIOS[name]()
    run = Run(Build(8, 512), scenario, scenario.frames, 1, 0.0, 0).execute()
    frames = run.uplink_frames()
    expected = expected_losses(run.uplink, len(frames) - 2)
    ok, lines = compare_losses(expected, decode_frames(frames))
    assert ok, lines
    assert sum(1 for event in expected["events"] if event["kind"] == "damaged") >= 2

    # the same stimulus without the forced flag loses more than the damaged packets
    monkeypatch.setattr(Uplink, "_forced_flag", lambda self, burst, data, header, n: (data, header))
    run = Run(Build(8, 512), SCENARIOS[name](), scenario.frames, 1, 0.0, 0).execute()
    frames = run.uplink_frames()
    ok, lines = compare_losses(expected_losses(run.uplink, len(frames) - 2), decode_frames(frames))
    assert not ok and any(line.startswith("FAIL channel") for line in lines)


def test_record_selection_order():
    uplink = quiet_uplink()
    uplink.queue.push(80, b"\x02\x00\x00\x09\x01")
    uplink.channel_markers = {2: 17, 1: 5}
    slot = Burst(3, 0, 0, 2, 2, b"\x01\x07")
    slot.records = [(b"\x43\x02\x00\x01\x07", 1, 3)]
    uplink.ready.append(slot)
    uplink.core_markers = deque([0, 1])
    order = []
    while True:
        record = uplink._select(10, False)
        if record is None:
            break
        order.append((record.kind, record.channel, record.data[3:]))
    assert order == [(2, 0, b"\x03\x00\x00"), (2, 1, b"\x03\x00\x00"), (3, 0, b"\x02\x00\x00\x09\x01"),
                     (2, 1, b"\x02\x00\x05"), (2, 2, b"\x02\x00\x11"), (1, 3, b"\x01\x07")]
    assert uplink.preemptions == 1


def test_priority_message_waits_for_the_next_enable():
    uplink = quiet_uplink()
    uplink.queue.push(90, b"\x01\x00\x01\x00\x00\x00\x00\x00")
    assert uplink._select(10, False) is None
    assert uplink._select(11, False).kind == KIND_PRIORITY


def test_core_reset_zeroes_the_record_in_flight():
    uplink = quiet_uplink(channels=2)
    data = bytes([0x41, 0x10, crc8_bitwise([0x41, 0x10])]) + bytes(range(1, 17))
    uplink.current = Record(data, KIND_DATA, 3, 1)
    uplink.current.position = 7
    uplink.request_core_reset(40)
    uplink._enable(5)
    payload = uplink.payloads[-1]
    marker = [bytes([0x80 | channel, 3, crc8_bitwise([0x80 | channel, 3]), 3, 0, 0]) for channel in (0, 1)]
    assert payload == bytes(12) + marker[0] + marker[1] + b"\x00\x00"


def test_second_core_reset_restarts_the_pending_markers():
    uplink = quiet_uplink(channels=8)
    for cycle in range(7):
        uplink.queue.push(cycle, bytes([cycle]) * 8)
    assert uplink.queue.lost == [(6, bytes([6]) * 8)] and uplink.queue.lost_cycles == [6]
    uplink.request_core_reset(40)
    uplink._enable(5)
    marker = [bytes([0x80 | channel, 3, crc8_bitwise([0x80 | channel, 3]), 3, 0, 0]) for channel in range(8)]
    assert uplink.payloads[-1] == b"".join(marker[:4]) + marker[4][:2]
    uplink.request_core_reset(50)
    uplink._enable(6)
    assert uplink.payloads[-1] == marker[4][2:3] + bytes(3) + b"".join(marker[:3]) + marker[3][:4]
    assert uplink.core_reset_found == [(5, 0, None, 6), (6, 3, KIND_MARKER, 6)]
    assert uplink.cleared_markers == [(6, 4)]
    for n in range(7, 9):
        uplink._enable(n)
    stream = b"".join(uplink.payloads)
    assert [stream.count(record) for record in marker] == [2, 2, 2, 2, 1, 1, 1, 1]
    report = parse_records(stream, [False] * len(stream))
    assert [reason for _, reason, _ in report["markers"]][3:6] == [0x03, 0x00, 0x03]
    assert report["stream_errors"] == 0
    queued = b"".join(bytes([0xC0, 8, crc8_bitwise([0xC0, 8])]) + bytes([cycle]) * 8 for cycle in range(6))
    assert stream.endswith(marker[7] + queued[:26])


def test_watchdog_fires_at_the_sixteenth_enable_without_a_boundary():
    uplink = quiet_uplink()
    uplink.holds = [(FRAME_CYCLES * 40, FRAME_CYCLES * 15 + 1)]
    uplink.run(80)
    assert uplink.watchdog_events == [55]
    assert uplink.watchdog_cycles == [FRAME_CYCLES * 55 + 1]
    assert uplink.core_resets == [56]

    short = quiet_uplink()
    short.holds = [(FRAME_CYCLES * 40, FRAME_CYCLES * 14 + 1)]
    short.run(80)
    assert short.watchdog_events == [] and short.core_resets == []


def test_watchdog_takes_the_boundaries_of_a_payload_at_the_next_enable():
    # the boundaries of payload n count in cycle 9n + 9 and in no other cycle
    wanted = {(FRAME_CYCLES * 40 + 1, FRAME_CYCLES * 16): [56],
              (FRAME_CYCLES * 40 + 1, FRAME_CYCLES * 16 - 1): [],
              (FRAME_CYCLES * 40, FRAME_CYCLES * 16): [55],
              (FRAME_CYCLES * 40 - 1, FRAME_CYCLES * 16 + 1): [55]}
    for hold, events in wanted.items():
        uplink = quiet_uplink()
        uplink.holds = [hold]
        uplink.run(80)
        assert uplink.watchdog_events == events, hold
        assert all(uplink.record_starts[n] for n in range(38, 58))


@pytest.mark.parametrize("seed", range(1, 11))
def test_watchdog_scenarios_place_their_holds_at_every_seed(seed):
    boundary = SCENARIOS["watchdog_boundary"]()
    run = Run(Build(), boundary, boundary.frames, seed, 0.0, 0).execute()
    last = boundary.last_seen
    assert run.uplink.watchdog_events == [last + 17]
    assert any(start < 13 for start in run.uplink.record_starts[last])

    window = SCENARIOS["suppress_watchdog_window"]()
    run = Run(Build(), window, window.frames, seed, 0.0, 0).execute()
    assert run.uplink.watchdog_events == window.events and len(window.events) == 4
    assert all(run.uplink.record_starts[event - 17] for event in window.events)


# bcast_resets moves its hold at seed 16 and bcast_start_at_reset at seed 9
@pytest.mark.parametrize("seed", [*range(1, 11), 16])
@pytest.mark.parametrize("name", ["bcast_resets", "bcast_start_at_reset"])
def test_broadcast_reset_scenarios_place_their_holds_at_every_seed(name, seed):
    scenario = SCENARIOS[name]()
    run = Run(Build(), scenario, scenario.frames, seed, 0.0, 0).execute()
    events = [(first + length - 1) // FRAME_CYCLES for first, length in run.holds]
    assert events and run.uplink.watchdog_events == events
    assert all(event + 1 in run.uplink.core_resets for event in events)
    assert all(any(start < 13 for start in run.uplink.record_starts[event - 17]) for event in events)


def test_watchdog_count_stays_at_zero_outside_record_mode():
    uplink = quiet_uplink()
    uplink.write_up_mode(1, 80)
    uplink.write_up_mode(0, FRAME_CYCLES * 45 - 5)
    uplink.holds = [(FRAME_CYCLES * 30, FRAME_CYCLES * 40 + 1)]
    uplink.run(90)
    assert uplink.payload_modes[44:46] == [1, 0]
    assert uplink.watchdog_events == [61]


def test_channel_reset_reports_the_bytes_held():
    uplink = quiet_uplink()
    channel = uplink.channel_states[2]
    channel.visible, channel.read, channel.commit, channel.write = 700, 400, 700, 705
    staging(uplink, 2, 3)
    uplink.request_channel_reset(2, 30)
    uplink._enable(4)
    assert uplink.channel_resets == [] and channel.reset_pending
    assert uplink.grants == []
    for n in range(5, 9):
        uplink._enable(n)
        assert uplink.channel_resets == []
    uplink._enable(9)
    assert uplink.channel_resets == [(9, 2, 300 - 8)]
    assert channel.read == 0 and channel.visible == 0 and channel.state == HUNT


def test_second_channel_reset_adds_to_a_pending_marker():
    uplink = quiet_uplink()
    channel = uplink.channel_states[2]
    uplink.queue.push(0, bytes(8))
    uplink.queue.push(1, bytes(8))
    uplink.queue.push(2, bytes(8))
    channel.visible, channel.read, channel.commit, channel.write = 40, 10, 40, 40
    uplink.request_channel_reset(2, 4)
    uplink._enable(1)
    assert uplink.channel_resets == [(1, 2, 30)] and uplink.channel_markers == {2: 30}
    channel.visible = channel.commit = channel.write = 12
    uplink.request_channel_reset(2, 10)
    uplink._enable(2)
    assert uplink.channel_resets[-1] == (2, 2, 12) and not uplink.channel_markers
    marker = bytes([0x82, 3, crc8_bitwise([0x82, 3]), 2, 0, 42])
    assert marker in uplink.payloads[-1]
    channel.visible = channel.commit = channel.write = 5
    uplink.request_channel_reset(2, 19)
    uplink._enable(3)
    assert uplink.channel_resets[-1] == (3, 2, 5)
    assert bytes([0x82, 3, crc8_bitwise([0x82, 3]), 2, 0, 5]) in uplink.payloads[-1]


def test_overflow_on_second_request_while_pending():
    uplink = quiet_uplink()
    channel = uplink.channel_states[1]
    staging(uplink, 1, 2)
    channel.commits = deque([(20, 10), (30, 20)])
    uplink._enable(3)
    assert channel.pending and not channel.overflow
    uplink._enable(4)
    assert channel.overflow and channel.overflow_events == [36]


# command line

def test_vectors_files_follow_the_contract(tmp_path):
    out = tmp_path / "vec"
    assert fel.main(["vectors", "--scenario", "e2e_one_channel", "--frames", "200", "--seed", "4",
                     "--out", str(out)]) == 0
    meta = [int(line, 16) for line in (out / "meta.hex").read_text().split()]
    assert meta[:3] == [1800, 24, 1024] and meta[7:] == [8, 8, 64, 3564, 4]
    names = ("dl", "fe", "up", "fc", "lock", "act")
    lines = {name: (out / f"{name}.hex").read_text().split() for name in names}
    assert len(lines["dl"]) == meta[0] and all(len(line) == 2 for line in lines["dl"])
    assert len(lines["fe"]) == meta[0] and all(len(line) == 72 for line in lines["fe"])
    assert len(lines["up"]) == meta[3] == 199 and all(line.startswith("f628") for line in lines["up"])
    assert len(lines["fc"]) == meta[4] and len(lines["lock"]) == meta[5] and len(lines["act"]) == meta[6]
    assert int(lines["fe"][0][:8], 16) & 1 and lines["fe"][0][-2:] == "00"
    assert lines["lock"][0][-2:] == "01"
    cycles = [int(line[:8], 16) for line in lines["fc"]]
    assert cycles == sorted(cycles) and cycles[-1] < meta[0]


def test_decode_exit_status(tmp_path):
    run = small_run(frames=120)
    frames = run.uplink_frames().copy()
    path = tmp_path / "up.hex"
    fel.write_rows(path, frames)
    assert fel.main(["decode", str(path)]) == 0
    frames[50, 2:10:2] ^= 0x33
    fel.write_rows(path, frames)
    assert fel.main(["decode", str(path)]) == 1
    assert fel.main(["decode", str(path), "--allow-errors"]) == 0


# fec8 code

FEC8_GENERATOR = [0x01, 0xFF, 0x0B, 0x51, 0x36, 0xEF, 0xAD, 0xC8, 0x18]


def test_fec8_generator_and_codewords_match_galois_and_reedsolo():
    assert rs_generator(4) == [0x01, 0x0F, 0x36, 0x78, 0x40]
    assert rs_generator(8) == FEC8_GENERATOR
    rng = np.random.default_rng(8)
    data = rng.integers(0, 256, (20, 9), dtype=np.uint8)
    data[0] = np.arange(1, 10)
    parity = FEC_ENCODERS[FEC8].parity(data)
    codec = reedsolo.RSCodec(nsym=8, nsize=255, fcr=0, prim=0x11D, generator=2, c_exp=8)
    field = galois.GF(2 ** 8, irreducible_poly=0x11D, primitive_element=2, verify=False)
    code = galois.ReedSolomon(255, 247, field=field, alpha=field(2), c=0)
    for row in range(len(data)):
        assert list(codec.encode(bytes(data[row])))[9:] == list(parity[row])
    assert np.array_equal(np.asarray(code.encode(field(data)))[:, 9:], parity)
    known = list(range(1, 10)) + list(parity[0])
    assert rs_syndromes(known, 8) == [0] * 8
    assert list(codec.decode(bytes(known))[1]) == known
    assert np.array_equal(np.asarray(code.decode(field(known), output="codeword")), known)

    # every fec8 codeword is a codeword of the standard code
    for row in range(len(data)):
        assert rs_syndromes(list(data[row]) + list(parity[row]), 4) == [0] * 4


def test_uplink_header_table():
    def distances(window, header):
        out = []
        for shift in range(1, 16):
            late = sum(a != b for a, b in zip(window[shift:], header[:16 - shift]))
            early = sum(a != b for a, b in zip(window[:16 - shift], header[shift:]))
            out.append(min(late, early))
        return out

    standard, fec8 = to_bits(0xF628, 16), to_bits(0xF990, 16)
    assert sum(a != b for a, b in zip(standard, fec8)) == 8
    assert distances(standard, standard) == [7, 6, 7, 5, 5, 5, 4, 6, 4, 3, 3, 3, 3, 2, 1]
    assert distances(fec8, fec8) == [5, 8, 5, 4, 6, 6, 4, 4, 4, 4, 4, 4, 3, 2, 1]
    assert distances(standard, fec8) == distances(fec8, standard) == [3, 4, 5, 6, 4, 3, 5, 4, 3, 3, 3, 3, 3, 2, 1]


def test_frames_follow_their_code_and_the_scrambler_runs_on():
    rng = np.random.default_rng(9)
    codes = [STANDARD, STANDARD, FEC8, FEC8, STANDARD, FEC8]
    payloads = [bytes(rng.integers(0, 256, PAYLOAD_SIZES[code], dtype=np.uint8)) for code in codes]
    frames = encode_frames(payloads, codes, 7)
    bits = [0] * 208
    for payload in payloads:
        bits += [bit for byte in payload for bit in to_bits(byte, 8)]
    scrambled = scramble_bitwise(bits, 39, 58, [1] * 58)
    position = 0
    for frame, code in enumerate([STANDARD] + codes):
        header = 0xF628 if code == STANDARD else 0xF990
        size = PAYLOAD_SIZES[code]
        assert (int(frames[frame, 0]) << 8 | int(frames[frame, 1])) == header
        data = bytes(from_bits(scrambled[position + 8 * index:position + 8 * index + 8]) for index in range(size))
        position += 8 * size
        for word, column in ((0, 2), (1, 3)):
            codeword = list(frames[frame, column::2])
            assert codeword[:size // 2] == list(data[word::2])
            assert rs_syndromes(codeword, 17 - size // 2) == [0] * (17 - size // 2)


# code schedule

def run_schedule(schedule, enables, modes=None, send=True):
    """Enables the schedule, sending each announcement at the first enable it is available."""
    for n in enables:
        schedule.enable(n, (lambda allowed, n=n: modes(n, allowed)) if modes else None)
        if send and schedule.choosable(n):
            schedule.choose(n)


def test_code_write_is_acted_on_at_the_next_enable_and_switches_sixteen_later():
    schedule = CodeSchedule()
    schedule.write(1, 9 * 10)
    run_schedule(schedule, range(40))
    assert schedule.loads == [(11, FEC8, 27)] and schedule.switches == [(27, FEC8)]
    assert schedule.sent == [(12, bytes([3, 1, 0, 27, 0, 12]))]
    assert schedule.payload_codes == [STANDARD] * 27 + [FEC8] * 13
    assert schedule.register(9 * 20) == 0x0600 and schedule.switch_register(9 * 20) == 27

    # a read in the cycle of an enable sees the state after the enable before
    assert schedule.register(9 * 11) == 0 and schedule.register(9 * 11 + 1) == 0x0600
    assert schedule.register(9 * 27) == 0x0600 and schedule.switch_register(9 * 27) == 27
    assert schedule.register(9 * 27 + 1) == 0x0100 and schedule.switch_register(9 * 27 + 1) == 0


def test_announcement_is_available_from_the_enable_after_its_load():
    schedule = CodeSchedule()
    schedule.write(1, 9 * 10)
    run_schedule(schedule, range(12), send=False)
    assert schedule.loads == [(11, FEC8, 27)] and not schedule.choosable(11) and schedule.choosable(12)


def test_pending_change_is_never_replaced():
    schedule = CodeSchedule()
    schedule.write(1, 9 * 10)
    schedule.write(0, 9 * 14)
    run_schedule(schedule, range(60))
    assert schedule.loads == [(11, FEC8, 27), (27, STANDARD, 43)]
    assert schedule.switches == [(27, FEC8), (43, STANDARD)]
    assert [n for n, _ in schedule.sent] == [12, 28]
    assert schedule.payload_codes == [STANDARD] * 27 + [FEC8] * 16 + [STANDARD] * 17


@pytest.mark.parametrize("offset", range(1, 17))
def test_write_back_at_any_offset_is_a_second_announced_change(offset):
    schedule = CodeSchedule()
    schedule.write(1, 9 * 10)
    schedule.write(0, 9 * (10 + offset))
    run_schedule(schedule, range(60))
    assert schedule.loads == [(11, FEC8, 27), (27, STANDARD, 43)]
    assert schedule.switches == [(27, FEC8), (43, STANDARD)] and len(schedule.sent) == 2


def test_write_of_the_pending_code_or_back_and_forth_changes_nothing_more():
    schedule = CodeSchedule()
    schedule.write(1, 9 * 10)
    schedule.write(1, 9 * 14)
    schedule.write(0, 9 * 15)
    schedule.write(1, 9 * 20)
    run_schedule(schedule, range(60))
    assert schedule.loads == [(11, FEC8, 27)] and schedule.switches == [(27, FEC8)]


def test_mode_is_held_while_a_change_is_pending():
    schedule = CodeSchedule()
    schedule.write(1, 9 * 10)
    shadow = {"mode": 0, "active": 0}
    seen = []

    def modes(n, allowed):
        if n == 15:
            shadow["mode"] = 1
        if allowed:
            shadow["active"] = shadow["mode"]
        seen.append(shadow["active"])
        return shadow["active"] == 0

    schedule.write(0, 9 * 16)
    run_schedule(schedule, range(60), modes)
    assert seen[:27] == [0] * 27 and seen[27:] == [1] * 33
    assert schedule.held_modes == list(range(12, 27))

    # the write back waits for record mode
    assert schedule.loads == [(11, FEC8, 27)] and schedule.switches == [(27, FEC8)]
    run_schedule(schedule, range(60, 90), lambda n, allowed: True)
    assert schedule.loads[1:] == [(60, STANDARD, 76)] and schedule.switches[1:] == [(76, STANDARD)]


def test_no_change_outside_record_mode():
    schedule = CodeSchedule()
    schedule.write(1, 9 * 10)
    run_schedule(schedule, range(40), lambda n, allowed: n >= 30)
    assert schedule.loads == [(30, FEC8, 46)] and schedule.held_modes == list(range(31, 40))


def test_change_across_the_frame_number_wrap():
    schedule = CodeSchedule()
    schedule.write(1, 9 * 65530)
    run_schedule(schedule, range(65531, 65560))
    assert schedule.loads == [(65531, FEC8, 11)] and schedule.sent == [(65532, bytes([3, 1, 0, 11, 0xFF, 0xFC]))]
    assert schedule.switches == [(65547, FEC8)]


def test_unsent_or_late_announcement_is_a_model_error():
    schedule = CodeSchedule()
    schedule.write(1, 0)
    with pytest.raises(ScheduleError):
        run_schedule(schedule, range(20), send=False)
    schedule = CodeSchedule()
    schedule.write(1, 0)
    run_schedule(schedule, range(10), send=False)
    schedule.choose(10)
    with pytest.raises(ScheduleError):
        run_schedule(schedule, range(10, 20))


def test_announcement_record_leads_the_stream_and_the_status_flags():
    uplink = quiet_uplink()
    uplink.write_status_interval(64, 0)
    uplink.write_up_code(1, 9 * 55 - 3)
    uplink.queue.push(9 * 56 - 3, b"\x01\x00\x01\x00\x0b\x00\x01\x00")
    uplink.request_core_reset(9 * 56 - 3)
    payloads = uplink.run(140)
    announcement = record_header(KIND_PRIORITY, 0, 6) + bytes([3, 1, 0, 71, 0, 56])
    assert announcement in payloads[56] and announcement not in b"".join(payloads[:56])
    stream = b"".join(payloads[56:59])
    first = stream.index(announcement)
    assert first < stream.index(bytes([0x80, 3])) < stream.index(b"\x01\x00\x01\x00\x0b")
    assert [len(payload) for payload in payloads[69:73]] == [26, 26, 18, 18]
    statuses = dict(uplink.statuses)
    assert statuses[63][4:] == bytes([0x19, 0, 71]) and statuses[127][4:] == bytes([0x05, 0, 0])
    assert uplink.core_resets == [56] and uplink.codes.switches == [(71, FEC8)]


def test_priority_and_channel_resets_leave_a_pending_change():
    uplink = quiet_uplink()
    uplink.write_up_code(1, 9 * 20 - 3)
    uplink.request_priority_reset(9 * 25 - 3)
    uplink.request_channel_reset(1, 9 * 25 - 3)
    payloads = uplink.run(50)
    assert uplink.priority_resets == [25] and [reset[1] for reset in uplink.channel_resets] == [1]
    assert uplink.codes.switches == [(36, FEC8)] and len(uplink.codes.sent) == 1
    assert [len(payload) for payload in payloads[35:37]] == [26, 18]


def test_prbs_runs_on_across_a_code_change_and_the_mode_waits_for_the_switch():
    uplink = quiet_uplink()
    uplink.write_up_code(1, 9 * 10 - 2)
    uplink.write_up_mode(1, 9 * 12 - 2)
    uplink.write_up_mode(3, 9 * 40 - 2)
    uplink.write_up_code(0, 9 * 41 - 2)
    uplink.write_up_mode(1, 9 * 50 - 2)
    payloads = uplink.run(80)

    # prbs from the switch at 26, the write back waits for record mode at 40
    assert uplink.codes.switches == [(26, FEC8), (57, STANDARD)]
    assert uplink.payload_modes[:26] == [0] * 26 and uplink.payload_modes[26:40] == [1] * 14
    assert uplink.payload_modes[40:57] == [0] * 17 and uplink.payload_modes[57:] == [1] * 23
    generator = Prbs31()
    assert payloads[26:40] == [generator.take(18) for n in range(26, 40)]
    generator = Prbs31()
    assert payloads[57:80] == [generator.take(26) for n in range(57, 80)]
    assert uplink.queue.lost_cycles == []


def test_loopback_and_queue_depth_in_fec8():
    scenario = SCENARIOS["up_mode"]()
    run = Run(Build(), scenario, 700, 3, 0.0, 0, fec=8).execute()
    payloads = run.uplink.payloads
    switch = run.uplink.codes.switches[0][0]
    assert all(len(payload) == 18 for payload in payloads[switch:])
    loops = [n for n, mode in enumerate(run.uplink.payload_modes) if mode == 2 and n >= switch]
    assert loops and all(payloads[n][6:] == bytes(12) and payloads[n][:6] != bytes(6) for n in loops)
    queue = PriorityQueue()
    assert [queue.push(n, bytes([n])) for n in range(7)] == [True] * 6 + [False]
    assert queue.lost_cycles == [6]


def test_code_registers_read_back():
    uplink = quiet_uplink()
    registers = RegisterFile(4, 1024, uplink, LockedTimeline(), Agent(), [])
    uplink.registers = registers
    assert registers.write(0x000B, 0x0701, 9 * 5)
    assert registers.read(0x000B, 9 * 5 + 1) == 0x0001
    assert registers.read(0x0001, 0) == 0x0105
    for n in range(12):
        uplink.codes.enable(n)
    assert registers.read(0x000B, 9 * 6) == 0x0001 and registers.read(0x000C, 9 * 6) == 0
    assert registers.read(0x000B, 9 * 6 + 1) == 0x0601 and registers.read(0x000C, 9 * 6 + 1) == 22
    assert registers.read(0x000B, 9 * 11 + 8) == 0x0601


# fec8 runs and the decoder

def fec8_run():
    return Run(Build(), SCENARIOS["fec8_switch"](), 560, 3, 0.0, 0).execute()


@pytest.fixture(scope="module")
def switching():
    run = fec8_run()
    return run, run.uplink_frames(), decode_uplink(run.uplink_frames())


def test_decode_follows_the_announced_schedule(switching):
    run, frames, report = switching
    switches = [n + 1 for n, _ in run.uplink.codes.switches]
    assert len(switches) >= 2
    assert [change["frame"] for change in report["code_changes"]] == switches
    assert all(change["source"] == "announcement" for change in report["code_changes"])
    assert report["frame_codes"] == [STANDARD] + run.uplink.codes.payload_codes[:len(frames) - 1]
    assert report["header_errors"] == report["uncorrectable"] == report["stream_errors"] == 0
    # resets drop packets, so the recovered ones are an ordered subset
    for channel, packets in report["packets"].items():
        committed = [packet[1:] for packet in run.uplink.channel_states[channel].packets]
        position = 0
        for packet in packets:
            position = committed.index(packet, position) + 1
    assert sum(map(len, report["packets"].values())) > 100


@pytest.mark.parametrize("length", [5, 9, 16])
def test_header_bursts_corrupt_no_record(switching, length):
    run, frames, clean = switching
    frames = frames.copy()
    rng = np.random.default_rng(length)
    hit = []
    for switch in [n + 1 for n, _ in run.uplink.codes.switches]:
        for frame in range(switch - 2, switch + 3):
            start = int(rng.integers(0, 17 - length))
            value = int.from_bytes(frames[frame, :2].tobytes(), "big") ^ (((1 << length) - 1) << start)
            frames[frame, :2] = [value >> 8, value & 0xFF]
            hit.append(frame)
    report = decode_uplink(frames)
    assert report["header_errors"] == len(hit)
    assert report["code_changes"] == clean["code_changes"] and report["frame_codes"] == clean["frame_codes"]
    assert report["packets"] == clean["packets"] and report["messages"] == clean["messages"]
    assert report["uncorrectable"] == report["stream_errors"] == 0


def burst(frames, frame, first_bit, length):
    bits = np.unpackbits(frames[frame, 2:])
    bits[first_bit:first_bit + length] ^= 1
    frames[frame, 2:] = np.packbits(bits)


def test_bursts_up_to_57_bits_decode_clean(switching):
    run, frames, clean = switching
    fec8 = [frame for frame, code in enumerate(clean["frame_codes"]) if code == FEC8]
    frames = frames.copy()
    rng = np.random.default_rng(57)
    chosen = fec8[10:200:10]
    for frame in chosen:
        burst(frames, frame, int(rng.integers(0, 272 - 57)), int(rng.integers(26, 58)))
    report = decode_uplink(frames)
    assert report["codes"]["fec8"]["corrected"] >= len(chosen)
    assert report["uncorrectable"] == report["decoder_disagreements"] == 0
    assert report["packets"] == clean["packets"] and report["messages"] == clean["messages"]


def test_bursts_past_each_code_are_uncorrectable(switching):
    run, frames, clean = switching
    frames = frames.copy()
    fec8 = next(frame for frame, code in enumerate(clean["frame_codes"]) if code == FEC8 and frame > 100)
    standard = next(frame for frame, code in enumerate(clean["frame_codes"]) if code == STANDARD and frame > 10)

    # 65 bits from a byte boundary reach five symbols of codeword A, 33 bits three
    burst(frames, fec8, 8 * 4, 65)
    burst(frames, standard, 8 * 6, 33)
    report = decode_uplink(frames)
    assert report["codes"]["fec8"]["uncorrectable"] == 1 and report["codes"]["fec8"]["corrected"] == 1
    assert report["codes"]["standard"]["uncorrectable"] == 1 and report["codes"]["standard"]["corrected"] == 1
    assert report["decoder_disagreements"] == 0


def test_missed_announcement_is_recovered_from_the_headers(switching):
    run, frames, clean = switching
    frames = frames.copy()
    first_switch = run.uplink.codes.switches[0][0]
    sent = [n for n, message in run.uplink.codes.sent if n < first_switch][-1]
    frames[sent + 1, 2:36:2] ^= 0xA5
    frames[sent + 2, 2:36:2] ^= 0xA5
    report = decode_uplink(frames)
    assert report["code_changes"][0] == {"frame": first_switch + 1, "code": "fec8", "source": "fallback"}
    assert report["frame_codes"] == clean["frame_codes"]
    assert report["header_errors"] == 0 and report["uncorrectable"] == 2

    # a burst on the switch frame's header cannot hide the switch from the fallback
    value = int(frames[first_switch + 1, 0]) << 8 | int(frames[first_switch + 1, 1])
    value ^= 0x1F << 3
    frames[first_switch + 1, :2] = [value >> 8, value & 0xFF]
    report = decode_uplink(frames)
    assert report["code_changes"][0] == {"frame": first_switch + 1, "code": "fec8", "source": "fallback"}
    assert report["frame_codes"] == clean["frame_codes"]
    assert report["header_errors"] == 1 and report["codes"]["fec8"]["header_errors"] == 1

    # an announced switch that the frames do not follow is overridden once
    frames = switching[1].copy()
    fec8 = np.array(clean["frame_codes"]) == FEC8
    frames[fec8, 0], frames[fec8, 1] = 0xF6, 0x28
    report = decode_uplink(frames)
    assert report["code_changes"][0] == {"frame": first_switch + 1, "code": "standard", "source": "fallback"}
    assert report["frame_codes"][first_switch + 1:first_switch + 5] == [STANDARD] * 4

    # one damaged header changes nothing
    frames = switching[1].copy()
    frames[50, :2] = [0xF9, 0x90]
    frames[52:55, :2] = [0xF9, 0x90]
    report = decode_uplink(frames)
    assert report["frame_codes"] == clean["frame_codes"] and report["header_errors"] == 4


def test_fec8_vectors_and_decode_from_the_command_line(tmp_path, capsys):
    out = tmp_path / "vec"
    assert fel.main(["vectors", "--scenario", "all_channels", "--frames", "300", "--seed", "2",
                     "--fec", "8", "--out", str(out)]) == 0
    summary = json.loads((out / "summary.json").read_text())
    switch = summary["codes"]["switches"][0][0]
    lines = (out / "up.hex").read_text().split()
    assert all(line.startswith("f628") for line in lines[:switch + 1])
    assert all(line.startswith("f990") for line in lines[switch + 1:])
    capsys.readouterr()
    assert fel.main(["decode", str(out / "up.hex")]) == 0
    text = capsys.readouterr().out
    assert f"code fec8 from frame {switch + 1} by announcement" in text


# digests of the vectors of release 1.0, whose status message is five bytes long
STANDARD_DIGESTS = {
    ("e2e_one_channel", 1000): ("eab9b87e4572a4415923b8ffa05401b9c9a5d685ff3a58b79feb56a10ffa0fd2",
                                "20666bb604392c0e12da39e63809cc22352ce5d1c2ef369ff4786227eda3f812"),
    ("core_reset", 1000): ("2aab976a018c1cdaad3490658b9d6e2044ae3199c828fc452357309093b73350",
                           "73b4881804c19c2d6edcc09a2275e357e128aa01002e3f275a82a2e1eff41f90"),
    ("sc_roundtrip", 1000): ("5ee1cd1bd0a414c31c3bea5428ee083bf340d649b14c61acd830e88f9ff4cc85",
                             "3c5fe77e5d0407ae1db9a8d1ba610c25484a8708697236c0e86b16064ff13325"),
    ("prio_reset", 1000): ("0f0cefee0a932ba58b0b29ce032dd03ea3ca18165ea0c6dbe91a51a4831a47ad",
                           "5229a8019fdca94162bc55082d079327fd22ac0d734e0ca56272fe93a78a0582"),
    ("up_mode", 560): ("de3569d06ffe7a8f67f9fb024b2ee1eb82c52a79e6731516872d7be5bfcb36ea",
                       "b49c4b720d8f8165da505f851004d4e7eabe7a275e4b30a90f31778b56b7cde5"),
    ("channel_reset", 1000): ("982a0a5e497171509f301005566439910d98f5a3854d3514f6a6ca0b568d4c1d",
                              "23d3ddd3e6b8043d417df9a8b335e59100c17593b9556b2332b23845eb838fdc"),
}


@pytest.mark.parametrize("name,frames", sorted(STANDARD_DIGESTS))
def test_standard_code_vectors_are_unchanged(tmp_path, monkeypatch, name, frames):
    # sc_roundtrip sets the shortest status interval, so its messages are cut to
    # the old length to compare the rest of the stream
    if name == "sc_roundtrip":
        longer = fel_up.status_message
        monkeypatch.setattr(fel_up, "status_message", lambda *args: longer(*args)[:5])
    run = Run(Build(), SCENARIOS[name](), frames, 5, 0.0, 0).execute()
    fel.write_vectors(run, tmp_path)
    digests = tuple(hashlib.sha256((tmp_path / f"{kind}.hex").read_bytes()).hexdigest()
                    for kind in ("up", "dl"))
    assert digests == STANDARD_DIGESTS[(name, frames)]


def upset(cycle, stage=0, unit=4):
    return Upset(0, cycle, unit, 20, 0, 0 if stage == 0 else 3, 7 if stage == 0 else -1, False, stage)


def test_alarm_follows_each_kind_of_upset():
    copy = UpsetMonitor([upset(100)])
    assert [copy.alarm(cycle) for cycle in (100, 101, 102)] == [False, False, True]
    second = UpsetMonitor([upset(100, STAGE_SYNC_SECOND)])
    assert second.events == [100, 101] and not second.alarm(101) and second.alarm(102)
    first = UpsetMonitor([upset(100, STAGE_SYNC_FIRST)])
    assert first.events == [101, 102] and not first.alarm(102) and first.alarm(103)


def test_alarm_clear_and_disagreement_in_one_cycle():
    monitor = UpsetMonitor([upset(100), upset(150)])
    monitor.clear(150)
    assert monitor.alarm(152) and monitor.changes(300) == [(102, 1)]
    monitor = UpsetMonitor([upset(100), upset(151)])
    monitor.clear(150)
    assert monitor.alarm(151) and not monitor.alarm(152) and monitor.alarm(153)
    assert monitor.changes(300) == [(102, 1), (152, 0), (153, 1)]


def test_upset_plan_round_trip(tmp_path):
    path = tmp_path / "upsets.txt"
    path.write_text(PLAN_HEADER + "\n0 64 11 0 0 3 -1 0 1\n1 80 4 300 5 2 90 1 0\n1 80 9 700 1 0 210 1 0\n")
    plan = read_plan(str(path))
    assert [item.cycle for item in plan] == [64, 80, 80] and plan[1].pair and not plan[0].pair
    assert UpsetMonitor(plan).events == [65, 66, 80]
    path.write_text("cycle site\n64 0\n")
    with pytest.raises(ValueError):
        read_plan(str(path))


def test_status_message_carries_the_alarm():
    uplink = quiet_uplink()
    uplink.monitor = UpsetMonitor([upset(9 * 1023 - 2)])
    uplink.run(1024)
    assert uplink.statuses[0] == (1023, status_message(0, 1023, True, True))
    uplink = quiet_uplink()
    uplink.monitor = UpsetMonitor([upset(9 * 1023 - 1)])
    uplink.run(1024)
    assert uplink.statuses[0] == (1023, status_message(0, 1023, True, False))


def test_disagreement_counters():
    monitor = UpsetMonitor([upset(100), upset(100, unit=4), upset(100, unit=9), upset(200, STAGE_SYNC_SECOND),
                            upset(201, unit=4), upset(300)])
    assert [monitor.count(4, -1, cycle) for cycle in (101, 102, 302)] == [0, 1, 2]
    assert monitor.count(9, -1, 102) == 1
    assert [monitor.count(11, -1, cycle) for cycle in (201, 202, 203)] == [0, 1, 2]
    assert monitor.count(4, 300, 302) == 1 and monitor.count(4, 301, 302) == 0


# payload modes, PRBS check and bank counters

def test_prbs31_follows_its_recurrence_from_a_history_of_ones():
    bits = to_bits(int.from_bytes(Prbs31().take(26), "big"), 208)
    history = [1] * 31 + bits
    assert all(history[31 + i] == history[i + 3] ^ history[i] for i in range(208))
    assert bits[:28] == [0] * 28 and bits[28] == 1


def test_payload_mode_applies_from_the_enable_that_loads_it():
    uplink = quiet_uplink()
    uplink.write_up_mode(1, 9 * 10 - 2)
    uplink.write_up_mode(3, 9 * 12 + 4)
    payloads = uplink.run(15)
    assert uplink.payload_modes == [0] * 10 + [1] * 3 + [0] * 2
    assert payloads[10] == Prbs31().take(26) and payloads[9] != payloads[10]
    generator = Prbs31()
    assert [payloads[n] for n in (10, 11, 12)] == [generator.take(26) for _ in range(3)]


class FrameStub:
    def __init__(self, t_last, user, good=True, user_valid=True):
        self.t_last, self.user, self.good, self.user_valid = t_last, user, good, user_valid


def test_prbs_check_counts_errors_and_restarts_after_a_gap():
    words = prbs23_words(40, 0x1234)
    words[10] ^= 1 << 23
    frames = [FrameStub(9 * index, word) for index, word in enumerate(words)]
    frames[20].good = False
    frames[21].user_valid = False
    check = DownlinkPrbsCheck(frames)
    events = check.events([(0, 1)], 9 * 40)
    assert events == [9 * 10 + 6]
    assert check.events([(0, 1), (9 * 4, 0)], 9 * 40) == []
    frames[22].user ^= 1
    assert check.events([(0, 1)], 9 * 40) == [9 * 10 + 6, 9 * 22 + 6, 9 * 23 + 6]
    frames[22].user ^= 1 | (1 << 22)
    assert check.events([(0, 1)], 9 * 40) == [9 * 10 + 6, 9 * 23 + 6]


def test_check_enable_is_taken_three_cycles_after_the_last_bit():
    words = prbs23_words(8, 0x2468)
    words[3] ^= 1
    frames = [FrameStub(9 * index + 5, word) for index, word in enumerate(words)]
    check = DownlinkPrbsCheck(frames)
    assert check.events([(9 * 3 + 7, 1)], 100) == [9 * 3 + 11, 9 * 4 + 11]
    assert check.events([(9 * 3 + 8, 1)], 100) == []


def test_sched_status_shows_active_and_saved_channel():
    uplink = quiet_uplink()
    uplink.active = 3
    assert uplink.sched_status(100) == 3 | 0x20
    uplink.saved = (1, 17)
    uplink.priority_pending = True
    assert uplink.sched_status(100) == 3 | 0x20 | (17 << 8) | 0x2000 | 0x4000
    uplink.saved = (2, 17)
    with pytest.raises(UnmodelledRegister):
        uplink.sched_status(100)


# poisoned ingest words and priority-queue entries

def timed_bytes(*pieces):
    cycles, data = [], []
    for start, chunk in pieces:
        cycles += range(start, start + len(chunk))
        data += list(chunk)
    return cycles, data


def poison_uplink(flips, *pieces):
    uplink = quiet_uplink(stimulus={0: timed_bytes(*pieces)})
    monitor = UpsetMonitor([])
    uplink.monitor = monitor
    apply_word_flips(uplink, monitor, flips)
    return uplink, monitor


def data_records(uplink):
    return [(kind, length) for _, kind, channel, length in uplink.records if kind in (KIND_DATA, KIND_MARKER)]


def test_action_kinds_match_the_vector_writer():
    assert (fel.ACT_OPEN, fel.ACT_ROLLBACK, fel.ACT_PRIO) == (ACT_OPEN, ACT_ROLLBACK, ACT_PRIO)


def test_hsiao_columns_and_the_poison_syndrome():
    assert len(set(COLUMNS)) == 72 and all(column for column in COLUMNS)
    assert all(sum((column >> row) & 1 for column in COLUMNS[:64]) == 26 for row in range(8))
    assert all(bin(column).count("1") in (3, 5) for column in COLUMNS[:64])
    assert syndrome([64, 65]) == 0x03 and not counted([64, 65])
    pairs = [(a, b) for a in range(72) for b in range(a + 1, 72) if syndrome([a, b]) == 0x03]
    assert (2, 3) in pairs and all(not counted(pair) for pair in pairs)
    assert all(counted([bit]) for bit in range(72))


def test_open_word_double_flip_cuts_the_bursts_that_read_it():
    # the first packet leaves three bytes in word 1, the flip poisons it and the second fills it
    first = b"\x00" + packet_bytes(list(range(1, 11)))
    second = packet_bytes([0x21, 0x22, 0x23, 0x24, 0x25])
    third = packet_bytes([0x31, 0x32])
    uplink, monitor = poison_uplink([(100, ACT_OPEN, 0, 5), (100, ACT_OPEN, 0, 70)],
                                    (0, first), (200, second), (400, third))
    uplink.run(70)
    assert uplink.word_poison.log == [(100, 0, ACT_OPEN, "poisoned", 11)]
    assert [grant[:4] for grant in uplink.grants] == [(2, 0, 0, 11), (24, 0, 11, 6), (46, 0, 17, 3)]
    assert uplink.ded_cuts == [(29, 0, 0, 6)]
    assert data_records(uplink) == [(KIND_DATA, 15), (KIND_MARKER, 6), (KIND_DATA, 7)]
    assert monitor.count(0, -1, 102) == 0 and monitor.count(0, -1, 103) == 1
    assert not monitor.alarm(102) and monitor.alarm(103)


def test_poisoned_word_cuts_every_burst_until_it_is_passed():
    first = b"\x00" + packet_bytes(list(range(1, 11)))
    flips = [(100, ACT_OPEN, 0, 12), (100, ACT_OPEN, 0, 33)]
    pieces = [(0, first), (200, packet_bytes([1, 2])), (300, packet_bytes([3, 4, 5, 6])), (400, packet_bytes([7, 8]))]
    uplink, _ = poison_uplink(flips, *pieces)
    uplink.run(60)
    assert uplink.ded_cuts == [(29, 0, 0, 3), (40, 0, 0, 5)]
    assert data_records(uplink) == [(KIND_DATA, 15), (KIND_MARKER, 6), (KIND_MARKER, 6), (KIND_DATA, 7)]


def test_channel_reset_clears_a_poisoned_open_word():
    first = b"\x00" + packet_bytes(list(range(1, 11)))
    again = b"\x00" + packet_bytes(list(range(20, 32)))
    uplink, _ = poison_uplink([(100, ACT_OPEN, 0, 12), (100, ACT_OPEN, 0, 33)], (0, first), (200, again))
    uplink._access_index = uplink._flip_index = 0
    for n in range(50):
        cycle = FRAME_CYCLES * n
        uplink._ingest_all(cycle)
        uplink._enable(n)
        uplink._ingest_all(cycle + FRAME_CYCLES - 1)
        if n == 16:
            uplink.request_channel_reset(0, 150)
    assert uplink.channel_resets == [(17, 0, 0)]
    assert not uplink.ded_cuts and uplink.channel_states[0].read == 13

def test_first_byte_of_a_new_word_cleans_the_open_word():
    first = b"\x00" + packet_bytes(list(range(1, 8)))
    second = packet_bytes([0x21, 0x22, 0x23])
    uplink, _ = poison_uplink([(100, ACT_OPEN, 0, 5), (100, ACT_OPEN, 0, 6)], (0, first), (200, second))
    uplink.run(40)
    assert uplink.word_poison.log == [(100, 0, ACT_OPEN, "empty", 8)]
    assert not uplink.ded_cuts and uplink.channel_states[0].read == 12


def test_bad_packet_discards_a_poisoned_open_word():
    first = b"\x00" + packet_bytes(list(range(1, 11)))
    bad = packet_bytes(list(range(20, 40)), good=False)
    again = b"\x00" + packet_bytes([0x41, 0x42])
    uplink, _ = poison_uplink([(100, ACT_OPEN, 0, 1), (100, ACT_OPEN, 0, 2)],
                              (0, first), (110, bad), (150, again))
    uplink.run(50)
    assert uplink.word_poison.log == [(100, 0, ACT_OPEN, "poisoned", 11)]
    assert not uplink.ded_cuts and uplink.channel_states[0].read == 14


@pytest.mark.parametrize("second_good, cut", [(True, False), (False, True)])
def test_roll_back_word_poison_matters_only_at_a_roll_back(second_good, cut):
    first = b"\x00" + packet_bytes(list(range(1, 11)))
    second = packet_bytes([0x21, 0x22, 0x23], good=second_good)
    third = b"\x00" + packet_bytes([0x31, 0x32, 0x33, 0x34, 0x35])
    uplink, monitor = poison_uplink([(100, ACT_ROLLBACK, 0, 9), (100, ACT_ROLLBACK, 0, 40)],
                                    (0, first), (200, second), (300, third))
    uplink.run(60)
    log = uplink.word_poison.log
    assert log[0] == (100, 0, ACT_ROLLBACK, "poisoned", 11)
    assert (log[1:] == [(205, 0, ACT_ROLLBACK, "rolled back", 11)]) == cut
    assert bool(uplink.ded_cuts) == cut
    if cut:
        assert uplink.ded_cuts == [(uplink.ded_cuts[0][0], 0, 0, 6)]
    assert monitor.count(0, -1, 200) == 1


def test_double_flip_refused_where_timing_decides():
    first = b"\x00" + packet_bytes(list(range(1, 11)))
    uplink, _ = poison_uplink([(16, ACT_OPEN, 0, 1), (16, ACT_OPEN, 0, 2)], (0, first))
    with pytest.raises(ModelError):
        uplink.run(10)

    # poisoned while its burst stages: the read may come before or after the flip
    second = packet_bytes(list(range(1, 12)))
    uplink, _ = poison_uplink([(240, ACT_OPEN, 0, 1), (240, ACT_OPEN, 0, 2)], (0, first), (200, second))
    with pytest.raises(ModelError):
        uplink.run(40)

    uplink, _ = poison_uplink([(100, ACT_OPEN, 0, 1), (100, ACT_OPEN, 0, 2), (150, ACT_OPEN, 0, 7)],
                              (0, first))
    with pytest.raises(ModelError):
        uplink.run(20)


def test_single_flips_change_nothing_but_the_counter():
    first = b"\x00" + packet_bytes(list(range(1, 11)))
    second = packet_bytes([0x21, 0x22, 0x23])
    flips = [(15, ACT_OPEN, 0, 3), (15, ACT_ROLLBACK, 0, 66), (100, ACT_ROLLBACK, 0, 50), (130, ACT_PRIO, 2, 7)]
    uplink, monitor = poison_uplink(flips, (0, first), (200, second))
    plain = quiet_uplink(stimulus={0: timed_bytes((0, first), (200, second))})
    assert uplink.run(40) == plain.run(40)
    assert [entry[3] for entry in uplink.word_poison.log] == ["corrected"] * 3
    assert monitor.unit_cycles == {11: [], 0: [16, 101], 9: [130]}


def test_priority_entries_damage_every_queued_message():
    reply = bytes([0x01, 0x07, 0x02, 0x00, 0x05, 0x12, 0x34, 0x00])
    status = bytes([0x02, 0x01, 0x00, 0x10, 0x01])
    queue = DamageQueue([(500, ACT_PRIO, entry, bit) for entry in range(4) for bit in (3, 17)])
    queue.push(100, reply)
    queue.push(200, status)
    queue.push(600, reply)
    assert [queue.pop_available(900) for _ in range(4)] == [
        bytes([0x00, 0x07, 0x00, 0x00, 0x05, 0x12, 0x34, 0x00]),
        bytes([0x00, 0x01, 0x02, 0x10, 0x01, 0x00, 0x00, 0x00]), reply, None]
    assert queue.damaged == [(500, 2)] and not queue.lost_cycles
    assert damaged_message(status, [66, 60]) == bytes([0x00, 0x01, 0x00, 0x10, 0x01, 0x00, 0x00, 0x10])


@pytest.mark.parametrize("flips, moves", [
    ([(500, ACT_PRIO, entry, bit) for entry in range(3) for bit in (3, 17)], [(100, "push")]),
    ([(500, ACT_PRIO, entry, bit) for entry in range(4) for bit in (3, 17 + entry)], [(100, "push")]),
    ([(500, ACT_PRIO, entry, bit) for entry in range(4) for bit in (3, 17)], [(498, "push")]),
    ([(500, ACT_PRIO, entry, bit) for entry in range(4) for bit in (3, 17)], [(100, "push"), (495, "pop")]),
    ([(500, ACT_PRIO, entry, bit) for entry in range(4) for bit in (3, 17)] + [(700, ACT_PRIO, 1, 4)],
     [(100, "push")]),
])
def test_priority_flips_refused_where_the_entry_decides(flips, moves):
    queue = DamageQueue(flips)
    with pytest.raises(ModelError):
        for cycle, kind in moves + [(900, "push")]:
            if kind == "push":
                queue.push(cycle, b"\x02\x00\x00\x00\x00")
            else:
                assert queue.pop_available(cycle) is not None


def test_word_flip_disagreements_count_once_per_cycle():
    flips = [(50, ACT_OPEN, 1, 3), (50, ACT_ROLLBACK, 4, 8), (60, ACT_OPEN, 2, 64), (60, ACT_OPEN, 2, 65),
             (70, ACT_PRIO, 0, 1), (70, ACT_PRIO, 3, 1), (80, ACT_OPEN, 0, 9), (80, ACT_OPEN, 0, 9)]
    assert word_flip_disagreements(flips) == {0: [51], 9: [70]}
    monitor = UpsetMonitor([upset(70, unit=9)])
    for unit, cycles in word_flip_disagreements(flips).items():
        monitor.add_disagreements(unit, cycles)
    assert monitor.events == [51, 70] and monitor.count(9, -1, 80) == 1 and monitor.count(0, -1, 53) == 1


def test_poison_scenarios_write_their_flips(tmp_path):
    out = tmp_path / "vec"
    assert fel.main(["vectors", "--scenario", "ded_prio", "--seed", "2", "--out", str(out)]) == 0
    actions = [line for line in (out / "act.hex").read_text().split()]
    kinds = [int(line[8:10], 16) for line in actions]
    assert kinds == [ACT_PRIO] * 10
    assert len({line[:8] for line in actions}) == 3


# uplink check unit plumbing


class RecordingCheck:
    """Stands in for the check unit and records what it is fed, checking the order."""

    def __init__(self):
        self.up = []
        self.loop = []
        self.payloads = []
        self.accesses = []

    def up_word(self, cycle, word, frame_start):
        assert cycle == len(self.up)
        self.up.append((word, frame_start))

    def payload(self, n, data, code):
        assert len(self.up) == FRAME_CYCLES * n + FRAME_CYCLES
        self.payloads.append((n, bytes(data), code))

    def loop_word(self, cycle, word):
        assert cycle == len(self.loop) == len(self.up) - 1
        self.loop.append(word)

    def read(self, address, cycle):
        assert len(self.up) == len(self.loop) == cycle
        self.accesses.append(("read", address, cycle))
        return 0x1234

    def write(self, address, data, cycle):
        assert len(self.up) == len(self.loop) == cycle
        self.accesses.append(("write", address, data, cycle))
        return True


def test_loop_source_delays_drops_and_errs():
    words = list(range(100, 200))
    events = [(2, LOOP_ON, 3), (8, LOOP_ERROR, 0x80000001), (8, LOOP_ERROR, 0x1), (20, LOOP_DROP, 0),
              (30, LOOP_OFF, 0), (40, LOOP_ON, 0), (50, LOOP_ON, 5), (55, LOOP_DROP, 0), (56, LOOP_DROP, 0)]
    source = LoopSource(events)
    out = [source.word(cycle, words) for cycle in range(70)]
    assert out[:3] == [0, 0, 0] and out[3] == words[0]
    assert out[5] == words[2] and out[19] == words[16]
    assert out[8] == words[5] ^ 0x80000000
    assert out[20] == words[18] and out[29] == words[27]
    assert out[30:40] == [0] * 10
    assert out[40:50] == words[40:50]
    assert out[50:55] == words[45:50]
    assert out[55] == words[51] and out[56:60] == words[53:57]


def test_loop_source_refuses_words_not_yet_sent():
    source = LoopSource([(0, LOOP_ON, 0), (10, LOOP_DROP, 0)])
    for cycle in range(10):
        source.word(cycle, list(range(20)))
    with pytest.raises(ValueError):
        source.word(10, list(range(20)))
    with pytest.raises(ValueError):
        LoopSource([(0, LOOP_ON, 21)]).word(0, [0])


def test_check_tap_sends_the_model_frames():
    # a run with a code switch, so that both codes and their payload sizes are fed
    run = small_run("fec8_switch", 560)
    unit = RecordingCheck()
    tap = CheckTap(unit, run.uplink, LoopSource([(0, LOOP_ON, 4)]))
    tap.advance(run.cycles - 1)
    frames = run.uplink_frames()
    words = [word for word, _ in unit.up]
    assert words[:FRAME_CYCLES] == [0] * FRAME_CYCLES
    for frame in range(len(frames) - 1):
        start = FRAME_CYCLES * frame + FRAME_CYCLES
        assert int.from_bytes(frames[frame].tobytes(), "big") == int(
            "".join(f"{word:08x}" for word in words[start:start + FRAME_CYCLES]), 16)
    assert [cycle for cycle, (_, start) in enumerate(unit.up) if start] == list(
        range(FRAME_CYCLES, run.cycles, FRAME_CYCLES))
    assert [n for n, _, _ in unit.payloads] == list(range(len(unit.payloads)))
    assert all(data == run.uplink.payloads[n] and code == run.uplink.codes.payload_codes[n]
               for n, data, code in unit.payloads)
    assert {code for _, _, code in unit.payloads} == {STANDARD, FEC8}
    assert unit.loop == [0] * 4 + words[:-4]


def test_check_registers_are_routed_at_their_access_cycle():
    uplink = quiet_uplink()
    uplink.run(40)
    registers = RegisterFile(4, 1024, uplink, None, Agent(), [])
    with pytest.raises(UnmodelledRegister):
        registers.read(ADDR_CHECK_STATUS, 100)
    unit = RecordingCheck()
    registers.check_tap = CheckTap(unit, uplink, LoopSource())
    assert registers.write(ADDR_CHECK_CONTROL, 0x0101, 120)
    assert registers.read(ADDR_CHECK_COUNTER_BASE + 7, 200) == 0x1234
    assert registers.write(ADDR_CHECK_STATUS, 0xFFFF, 210)
    assert registers.read(0x0035, 220) is None and not registers.write(0x0037, 1, 220)
    assert registers.read(0x0079, 220) is None
    assert unit.accesses == [("write", ADDR_CHECK_CONTROL, 0x0101, 120), ("read", ADDR_CHECK_COUNTER_BASE + 7, 200)]
    assert unit.loop == [0] * 200


def test_seu_check_counter_follows_unit_12():
    upsets = [Upset(0, 100, 12, 0, 0, 0, 0, False, 0), Upset(1, 300, 12, 0, 0, 1, 0, False, 0),
              Upset(2, 300, 5, 1, 0, 1, 0, False, 0)]
    registers = RegisterFile(4, 1024, quiet_uplink(), None, Agent(), [])
    registers.monitor = UpsetMonitor(upsets)
    assert registers.read(0x002C, 101) == 0
    assert registers.read(0x002C, 102) == 1
    assert registers.read(0x002C, 400) == 2
    assert registers.write(0x002C, 0, 200)
    assert registers.read(0x002C, 400) == 1
    assert registers.read(0x002D, 400) == 0
    assert registers.read(0x002F, 400) is None


def test_check_scenario_writes_its_loopback_events(tmp_path):
    run = Run(Build(), SCENARIOS["check_loop"](), SCENARIOS["check_loop"].frames, 1, 0.0, 0).execute()
    fel.write_vectors(run, str(tmp_path))
    lines = (tmp_path / "loop.hex").read_text().split()
    assert int(lines[0], 16) == len(run.loop_events) == len(lines) - 1
    events = [(int(line[:8], 16), int(line[8:10], 16), int(line[10:], 16)) for line in lines[1:]]
    assert events == sorted(run.loop_events, key=lambda event: event[0])
    source = LoopSource(events)
    tap = run.registers.check_tap
    assert [source.word(cycle, tap.words) for cycle in range(run.cycles)] == tap.loop_words
    assert {kind for _, kind, _ in events} == {LOOP_ON, LOOP_OFF, LOOP_ERROR, LOOP_DROP}


# zero suppression

def suppression_uplink(packets, keep, enable=True, channels=1):
    """One channel receiving packets back to back after an idle byte, one byte a cycle."""
    data = b"\x00" + b"".join(packets)
    uplink = quiet_uplink(max(channels, 4), stimulus={0: (list(range(len(data))), list(data))})
    uplink.write_channel_register(0, 0, 0x0005 if enable else 0x0001, -1)
    uplink.write_suppress_keep(keep, -1)
    channel = uplink.channel_states[0]
    uplink._ingest(channel, len(data))
    return channel, len(data) - 1


def expect_suppressed(payload, keep):
    # the rule as stated: longer than KEEP, zero from payload byte KEEP on
    return len(payload) > keep and not any(payload[keep:])


@pytest.mark.parametrize("keep", range(4))
def test_suppression_at_every_keep_and_length(keep):
    for length in list(range(1, keep + 3)) + [255]:
        header = bytes(0x80 | index for index in range(min(keep, length)))
        payload = header + bytes(length - len(header))
        channel, last = suppression_uplink([packet_bytes(payload)], keep)
        assert channel.bad_events == [] and channel.state == fel_up.SYNC and not channel.hunted
        if length <= keep:
            assert channel.suppress_events == []
            assert channel.packets == [bytes([length]) + payload]
        elif keep == 0:
            assert channel.suppress_events == [last + 1]
            assert channel.packets == [] and channel.commit == channel.write == 0 and not channel.commits
        else:
            assert channel.suppress_events == [last + 1]
            assert channel.packets == [bytes([keep]) + header]
            assert channel.commit == channel.write == keep + 1 and list(channel.commits) == [(last, keep + 1)]


@pytest.mark.parametrize("keep", range(4))
def test_zero_test_at_each_payload_position(keep):
    for length in (keep + 1, keep + 2, 255):
        for position in range(length):
            payload = bytearray(length)
            payload[position] = 0x01
            channel, _ = suppression_uplink([packet_bytes(payload)], keep)
            suppressed = position < keep
            assert suppressed == expect_suppressed(payload, keep)
            assert len(channel.suppress_events) == int(suppressed)
            if not suppressed:
                assert channel.packets == [bytes([length]) + bytes(payload)]
            elif keep:
                assert channel.packets == [bytes([keep]) + bytes(payload[:keep])]


@pytest.mark.parametrize("keep", range(4))
def test_bad_crc_on_an_empty_payload_is_a_bad_packet(keep):
    channel, last = suppression_uplink([packet_bytes(bytes(8), good=False)], keep)
    assert channel.bad_events == [last + 1] and channel.suppress_events == []
    assert channel.packets == [] and channel.state == HUNT and channel.write == 0


def test_suppression_off_commits_every_packet():
    channel, _ = suppression_uplink([packet_bytes(bytes(8)), packet_bytes(bytes(1))], 0, enable=False)
    assert channel.suppress_events == [] and channel.packets == [bytes([8]) + bytes(8), bytes([1, 0])]


@pytest.mark.parametrize("keep", range(4))
def test_length_byte_after_a_suppressed_packet(keep):
    # the next packet follows the commit pointer left by the suppression, in the next cycle
    header = bytes([0x21, 0x22, 0x23])[:keep]
    channel, _ = suppression_uplink([packet_bytes(header + bytes(5)), packet_bytes([0x44, 0x55])], keep)
    short = [bytes([keep]) + header] if keep else []
    assert channel.packets == short + [bytes([2, 0x44, 0x55])]
    assert channel.commit == (keep + 1 if keep else 0) + 3
    start = keep + 1 if keep else 0
    assert bytes(channel.region[start:start + 3]) == bytes([2, 0x44, 0x55])


def test_suppression_clears_the_hunted_flag_and_keeps_the_skip():
    packets = [packet_bytes([1, 2], good=False), b"\x00\x00\x00", packet_bytes(bytes(4)),
               packet_bytes([3], good=False), b"\x00", packet_bytes([7])]
    channel, _ = suppression_uplink(packets, 0)
    assert len(channel.bad_events) == 2 and len(channel.suppress_events) == 1
    assert channel.skip_register == skip_step(0xA5)
    assert channel.packets == [bytes([1, 7])]


def sc_write(cycle, address, data, sequence):
    return fel_sc.Access(cycle, sequence, CMD_WRITE, address, data, False)


def test_pair_is_latched_at_the_length_byte():
    # channel 0 has its length byte one cycle before the write of KEEP, channel 1 in its cycle,
    # and channel 2 is in mid-packet when its suppression is switched off
    written = 40
    packet = packet_bytes([0x5A, 0, 0, 0])
    stimulus = {
        0: ([0] + list(range(written - 1, written + 6)), [0] + list(packet)),
        1: ([0] + list(range(written, written + 7)), [0] + list(packet)),
        2: ([0] + list(range(written - 3, written + 9)), [0] + list(packet_bytes(bytes(9)))),
    }
    accesses = [sc_write(written, 0x000D, 1, 1), sc_write(written, 0x0100 + 32, 0x0001, 2)]
    streams = [stimulus.get(channel, ([], [])) for channel in range(4)]
    uplink = Uplink(4, 1024, streams, accesses, LockedTimeline())
    uplink.registers = RegisterFile(4, 1024, uplink, LockedTimeline(), Agent(), [])
    for channel in range(3):
        uplink.write_channel_register(channel, 0, 0x0005, -1)
    uplink.run(12)
    states = uplink.channel_states
    assert states[0].packets == [packet[:-2]] and states[0].suppress_events == []
    assert states[1].packets == [bytes([1, 0x5A])] and states[1].suppress_events == [written + 7]
    assert states[2].packets == [] and states[2].suppress_events == [written + 9]
    assert uplink.registers.read(0x000D, 100) == 1
    assert uplink.registers.read(0x0100 + 32, 100) == 0x0001
    assert uplink.registers.read(0x0100 + 16, 100) == 0x0005


@pytest.mark.parametrize("end, enable", ((14, 2), (15, 3)))
def test_shortened_packet_is_visible_four_cycles_after_its_crc(end, enable):
    data = b"\x00" + packet_bytes([0x77] + [0] * (end - 4))
    cycles = list(range(end - len(data) + 1, end + 1))
    uplink = quiet_uplink(stimulus={0: (cycles, list(data))})
    uplink.write_channel_register(0, 0, 0x0005, -1)
    uplink.write_suppress_keep(1, -1)
    uplink.run(8)
    assert uplink.channel_states[0].suppress_events == [end + 1]
    assert uplink.grants[0][:4] == (enable, 0, 0, 2)


def test_removed_packet_is_no_request():
    data = b"\x00" + packet_bytes(bytes(6))
    uplink = quiet_uplink(stimulus={0: (list(range(len(data))), list(data))})
    uplink.write_channel_register(0, 0, 0x0005, -1)
    uplink.run(8)
    assert uplink.grants == [] and uplink.channel_states[0].commit == 0


def test_suppressed_counter_reads_clears_and_survives_a_channel_reset():
    # the second packet is cut by a channel reset written one cycle before its last CRC byte
    first = packet_bytes(bytes(6))
    second = packet_bytes(bytes(6))
    data = b"\x00" + first + b"\x00" + second
    cycles = list(range(len(data)))
    uplink = quiet_uplink(stimulus={0: (cycles, list(data))})
    uplink.write_channel_register(0, 0, 0x0005, -1)
    uplink.request_channel_reset(0, cycles[-2])
    uplink.run(20)
    channel = uplink.channel_states[0]
    assert channel.suppress_events == [cycles[len(first)] + 1] and channel.bad_events == []
    assert uplink.channel_resets and uplink.channel_register(0, 11, 150) == 1
    with pytest.raises(AmbiguousRead):
        uplink.channel_register(0, 11, cycles[len(first)] + 2)
    uplink.write_channel_register(0, 11, 0, 160)
    assert uplink.channel_register(0, 11, 170) == 0
    assert uplink.channel_register(0, 0, 170) == 0x0005


@pytest.mark.parametrize("data, burst, count", [
    (0x0000, 1, 1), (0x0028, 40, 40), (0x00FF, 128, 255), (0x0100, 1, 1), (0x0185, 128, 133)])
def test_shadow_writes_clamp_their_low_byte(data, burst, count):
    uplink = quiet_uplink(2)
    uplink.write_channel_register(1, fel_sc.CH_BURST_SHADOW, data, 10)
    uplink.write_channel_register(1, fel_sc.CH_COUNT_SHADOW, data, 11)
    state = uplink.channel_states[1]
    assert (state.burst_shadow, state.count_shadow) == (burst, count)


def test_priority_reset_written_in_the_cycle_before_an_enable_waits_for_the_next():
    uplink = eligible_uplink(data={0: 500})
    registers = RegisterFile(4, 1024, uplink, None, Agent(), [])
    registers.write(fel_sc.ADDR_CONTROL, 0x0002, FRAME_CYCLES * 3 - 1)
    uplink._enable(3)
    assert not uplink.priority_pending
    uplink._enable(4)
    assert uplink.priority_pending


@pytest.mark.parametrize("phase, lead", [(4, 5), (5, 4), (6, 3), (7, 2), (8, 10), (0, 9), (1, 8)])
def test_loopback_takes_the_last_frame_ending_by_enable_less_two(phase, lead):
    run = Run(Build(), SCENARIOS[f"loopback_phase{phase}"](), 700, 3, 0.0, 0).execute()
    frames = {frame.t_last: frame for frame in run.uplink.timeline.frames if frame.good}
    assert frames and all(t_last % 9 == phase for t_last in frames)
    loops = [n for n, mode in enumerate(run.uplink.payload_modes) if mode == 2]
    assert loops
    for n in loops:
        frame = frames[9 * n - lead]
        data = (frame.user << 24) | (frame.sc << 8) | frame.fc
        assert run.uplink.payloads[n][:6] == data.to_bytes(6, "big")
