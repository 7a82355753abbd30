import pytest

from fel_bcast import (ADDR_BUNCH, ADDR_CONTROL, ADDR_DATA_BASE, ADDR_LAUNCH, ADDR_MASK_HIGH, ADDR_MASK_LOW,
                       ADDR_REFUSED, ADDR_SENT, ADDR_START, ADDR_STATUS, CYCLE_PS, REPLY_BUSY, REPLY_OK,
                       REPLY_RANGE, Broadcast, FrontEnd, Lines, byte_bits, bunch_prediction, control_value,
                       data_words, decode, launch_cycle, message_bits, message_bytes, message_frames, messages_of,
                       predict_receiver, receiver_samples)

ORBIT = 3564


def unit(channels=24, bc0=(), orbit=ORBIT, resets=None):
    return Broadcast(channels, orbit, bunch_prediction(list(bc0), orbit), resets)


def load(bcast, cycle, data, mask, repeats=0, mode=0, launch=0, bunch=None):
    for k, word in enumerate(data_words(data)[:(len(data) + 1) // 2]):
        assert bcast.write(ADDR_DATA_BASE + k, word, cycle) == REPLY_OK
    bcast.write(ADDR_CONTROL, control_value(len(data), repeats, mode), cycle)
    bcast.write(ADDR_MASK_LOW, mask & 0xFFFF, cycle)
    bcast.write(ADDR_MASK_HIGH, mask >> 16, cycle)
    bcast.write(ADDR_LAUNCH, launch, cycle)
    if bunch is not None:
        bcast.write(ADDR_BUNCH, bunch, cycle)


def line_at(bcast, cycle, line=0):
    value = None
    for at, levels in bcast.lines.waveform(cycle + 1):
        value = levels
    return value >> line & 1


def test_message_bytes_and_crc_of_the_examples():
    assert bytes(message_bytes([0xA5])).hex() == "01a5b0"
    assert bytes(message_bytes([0x12, 0x34])).hex() == "0212340c"
    assert message_frames(32) == 340
    with pytest.raises(ValueError):
        message_bytes([])
    with pytest.raises(ValueError):
        message_bytes([0] * 33)


def test_bytes_are_framed_msb_first():
    assert byte_bits(0xA5) == [0, 1, 0, 1, 0, 0, 1, 0, 1, 1]
    assert len(message_bits([1, 2, 3])) == 50


def test_lines_hold_each_bit_nine_cycles_on_the_masked_lines_only():
    lines = Lines(4)
    lines.send(20, 0b0101, [0, 1, 1, 0])
    wave = dict(lines.waveform(100))
    assert wave[0] == 0xF and wave[20] == 0b1010 and wave[29] == 0xF and wave[47] == 0b1010 and wave[56] == 0xF
    assert 38 not in wave


def test_first_start_after_reset_and_busy_window():
    bcast = unit()
    load(bcast, 10, [0xA5], 1, launch=5)
    assert bcast.write(ADDR_START, 1, 40) == REPLY_OK
    job = bcast.jobs[0]
    assert job.earliest == 90 and job.first == 95
    assert not bcast.busy(40) and bcast.busy(41) and bcast.busy(job.end) and not bcast.busy(job.end + 1)
    assert job.end == 95 + 270 - 1
    assert bcast.read(ADDR_STATUS, 41) == 3 and bcast.read(ADDR_STATUS, 95) == 1
    assert line_at(bcast, 94) == 1 and line_at(bcast, 95) == 0 and line_at(bcast, 103) == 0
    assert line_at(bcast, 158) == 0 and line_at(bcast, 167) == 1 and line_at(bcast, 176) == 1


def test_start_waits_for_ten_idle_frames_and_repeats_are_spaced_by_one_byte():
    bcast = unit()
    load(bcast, 10, [0x00, 0xFF], 0xFFFFFF, repeats=2, launch=0)
    bcast.write(ADDR_START, 1, 200)
    job = bcast.jobs[0]
    m = 4
    assert job.first == 207
    assert [begin for begin, _ in job.sends] == [207 + 90 * k * (m + 1) for k in range(3)]
    assert job.end + 1 == 207 + 90 * (m * 3 + 2)
    assert bcast.read(ADDR_SENT, job.sends[0][1]) == 0 and bcast.read(ADDR_SENT, job.sends[0][1] + 1) == 1
    later = job.end + 5
    bcast.write(ADDR_START, 1, later)
    assert bcast.jobs[1].earliest == job.end + 1 + 90
    assert bcast.read(ADDR_SENT, bcast.jobs[1].accepted + 1) == 3


def test_writes_while_busy_are_refused_and_counted():
    bcast = unit(channels=24)
    load(bcast, 10, [1, 2, 3], 0xF)
    bcast.write(ADDR_START, 1, 100)
    for offset, address in enumerate((ADDR_CONTROL, ADDR_BUNCH, ADDR_LAUNCH, ADDR_MASK_LOW, ADDR_MASK_HIGH,
                                      ADDR_START, ADDR_DATA_BASE + 3)):
        assert bcast.write(address, 0x0105, 150 + offset) == REPLY_BUSY
    assert bcast.read(ADDR_REFUSED, 157) == 7 and bcast.read(ADDR_CONTROL, 157) == 3
    assert bcast.write(ADDR_SENT, 0, 158) == REPLY_OK and bcast.write(ADDR_REFUSED, 0, 159) == REPLY_OK
    assert bcast.read(ADDR_REFUSED, 160) == 0
    end = bcast.jobs[0].end
    assert bcast.write(ADDR_CONTROL, 1, end) == REPLY_BUSY and bcast.write(ADDR_CONTROL, 1, end + 1) == REPLY_OK


def test_bunch_count_range_and_register_fields():
    bcast = unit(channels=8)
    assert bcast.write(ADDR_BUNCH, ORBIT, 5) == REPLY_RANGE and bcast.read(ADDR_REFUSED, 6) == 1
    assert bcast.write(ADDR_BUNCH, ORBIT - 1, 7) == REPLY_OK and bcast.read(ADDR_BUNCH, 8) == ORBIT - 1
    bcast.write(ADDR_CONTROL, 0x0040, 9)
    assert bcast.read(ADDR_CONTROL, 10) == 1
    bcast.write(ADDR_CONTROL, 0xFF21, 11)
    assert bcast.read(ADDR_CONTROL, 12) == 0x1F20
    bcast.write(ADDR_LAUNCH, 0xF, 13)
    assert bcast.read(ADDR_LAUNCH, 14) == 8
    bcast.write(ADDR_MASK_LOW, 0xFFFF, 15)
    bcast.write(ADDR_MASK_HIGH, 0xFFFF, 16)
    assert bcast.read(ADDR_MASK_LOW, 17) == 0xFF and bcast.read(ADDR_MASK_HIGH, 17) == 0


def test_counter_clear_and_count_in_one_cycle_leave_zero():
    bcast = unit()
    load(bcast, 10, [7], 1)
    bcast.write(ADDR_START, 1, 100)
    end = bcast.jobs[0].end
    bcast.write(ADDR_SENT, 0, end)
    assert bcast.read(ADDR_SENT, end + 1) == 0


def test_core_reset_holds_the_bit_to_its_end_and_idles_from_the_next_launch_cycle():
    resets = []
    bcast = unit(resets=resets)
    load(bcast, 10, [0x00] * 4, 1, launch=3)
    bcast.write(ADDR_START, 1, 100)
    job = bcast.jobs[0]
    assert job.first == 102 + (3 - 102) % 9 + 0 or job.first % 9 == 3
    resets.append(20)
    bcast.write(ADDR_SENT, 0, 190)
    assert job.cut == 180 and job.high == 183
    assert line_at(bcast, 182) == 0 and line_at(bcast, 183) == 1 and line_at(bcast, 400) == 1
    assert bcast.read(ADDR_STATUS, 180) == 1 and bcast.read(ADDR_STATUS, 181) == 4
    bcast.write(ADDR_START, 1, 181)
    assert bcast.jobs[1].earliest == 183 + 90 and bcast.jobs[1].first == 273 + (3 - 273) % 9
    assert bcast.read(ADDR_STATUS, 182) == 3


def test_start_in_the_cycle_after_a_core_reset():
    for launch, expected in ((0, 99), (4, 94)):
        resets = []
        bcast = unit(resets=resets)
        load(bcast, 10, [0x55] * 8, 1, launch=launch)
        bcast.write(ADDR_START, 1, 100)
        resets.append(30)
        bcast.write(ADDR_START, 1, 271)
        assert bcast.jobs[1].first == 270 + expected


def test_core_reset_at_the_last_cycle_of_a_send():
    resets = []
    bcast = unit(resets=resets)
    load(bcast, 10, [0x55], 1, repeats=1, launch=1)
    bcast.write(ADDR_START, 1, 100)
    job = bcast.jobs[0]
    end = job.sends[0][1]
    resets.append(end // 9)
    assert end % 9 == 0 and bcast.read(ADDR_SENT, end + 1) == 1 and bcast.read(ADDR_STATUS, end + 1) == 4
    assert job.cut == end and job.high == end + 1 and line_at(bcast, job.sends[1][0]) == 1
    resets = []
    other = unit(resets=resets)
    load(other, 10, [0x55], 1, launch=1)
    other.write(ADDR_START, 1, 100)
    resets.append(other.jobs[0].end // 9)
    assert other.read(ADDR_STATUS, other.jobs[0].end + 1) == 0 and other.jobs[0].cut is None
    assert other.read(ADDR_SENT, other.jobs[0].end + 1) == 1


def test_abort_ends_the_work_and_is_never_refused():
    bcast = unit()
    load(bcast, 10, [0x55] * 8, 1, launch=2)
    bcast.write(ADDR_START, 1, 100)
    assert bcast.write(ADDR_START, 0x3, 300) == REPLY_OK
    job = bcast.jobs[0]
    assert job.cut == 301 and job.high == 308 and len(bcast.jobs) == 1
    assert bcast.read(ADDR_REFUSED, 302) == 0 and bcast.read(ADDR_STATUS, 302) == 4
    assert bcast.write(ADDR_START, 0x3, 400) == REPLY_OK and len(bcast.jobs) == 2
    assert bcast.read(ADDR_STATUS, 401) == 3


def test_start_at_a_bunch_count_and_a_count_just_passed():
    bc0 = [40 * 9 + 13]
    bcast = unit(bc0=bc0)
    predict = bunch_prediction(bc0, ORBIT)
    w = 2000
    load(bcast, 10, [1], 1, mode=1, launch=5, bunch=predict(w + 300))
    bcast.write(ADDR_START, 1, w)
    job = bcast.jobs[0]
    assert job.first % 9 == 5 and predict(job.first) == predict(w + 300) and job.first - w < 320
    passed = unit(bc0=bc0)
    load(passed, 10, [1], 1, mode=1, launch=(w + 2) % 9, bunch=predict(w + 2))
    passed.write(ADDR_START, 1, w)
    assert passed.jobs[0].first == w + 2 + 9 * ORBIT
    exact = unit(bc0=bc0)
    load(exact, 10, [1], 1, mode=1, launch=(w + 3) % 9, bunch=predict(w + 3))
    exact.write(ADDR_START, 1, w)
    assert exact.jobs[0].first == w + 3


def test_prediction_counts_on_from_two_cycles_before():
    predict = bunch_prediction([100], ORBIT)
    assert predict(102) == 0 and predict(105) == 1 and predict(101) == 11
    assert bunch_prediction([], 10)(90 * 2) == 0


def test_launch_cycle_rule():
    assert launch_cycle([0, 0, 0, 32, 0, 0, 0, 0, 0]) == 8
    assert launch_cycle([0, 0, 0, 20, 12, 0, 0, 0, 0]) == 8
    assert launch_cycle([21, 0, 0, 0, 0, 0, 0, 0, 12]) == 4
    with pytest.raises(ValueError):
        launch_cycle([5, 0, 9, 0, 0, 0, 0, 0, 0])


def test_receiver_reads_a_clean_line_and_flags_a_change_in_its_window():
    lines = Lines(2)
    lines.send(90 + 7, 0b11, message_bits([0x12, 0x34]))
    wave = lines.waveform(2000)
    rises = [(9 * k + 2) * CYCLE_PS + 1000 for k in range(200)]
    clean = predict_receiver(rises, wave, FrontEnd(0), 0, 5, 1800)
    assert clean["violations"] == 0
    assert [data for _, data, good in messages_of([tuple(e) for e in clean["events"]]) if good] == [[0x12, 0x34]]
    # a sample 50 ps before the line changes at cycle 9k + 7
    late = [(9 * k + 7) * CYCLE_PS - 50 for k in range(200)]
    samples = receiver_samples(late, wave, FrontEnd(1, 0, 150, 100), 1, 5, 1800)
    flagged = [cycle for _, cycle, _, violated in samples if violated]
    assert flagged and all(cycle % 9 == 6 for cycle in flagged)
    assert len(flagged) == sum(1 for a, b in zip(message_bits([0x12, 0x34]), [1] + message_bits([0x12, 0x34]))
                               if a != b)


def test_decoder_waits_for_a_high_sample_after_a_framing_error():
    samples = [(0, c, bit, False) for c, bit in enumerate([1, 0] + [1] * 8 + [0, 0, 0, 1, 0] + [0] * 8 + [1])]
    assert decode(samples) == [("F", 1, 0xFF), ("B", 14, 0x00)]


def test_messages_are_found_after_a_false_length_byte():
    good = message_bytes([0x12, 0x34])
    events = [("B", 0, 0x03), ("B", 90, 0x77)] + [("B", 180 + 90 * k, value) for k, value in enumerate(good)]
    assert messages_of(events)[-1] == (180, [0x12, 0x34], True)
    assert [data for _, data, ok in messages_of(events) if ok] == [[0x12, 0x34]]
