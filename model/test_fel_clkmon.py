import numpy as np
import pytest

from fel_clkmon import (ADDR_BIN_BASE, ADDR_COMMAND, ADDR_CONTROL, ADDR_COUNTER_BASE, ADDR_EDGE_LIMIT,
                        ADDR_EDGE_PHASE, ADDR_EDGE_RANGE, ADDR_EDGE_REF, ADDR_HELD_WINDOW, ADDR_OFFSET,
                        ADDR_OFFSET_LIMIT, ADDR_OFFSET_RANGE, ADDR_OFFSET_REF, ADDR_STATUS, CYCLE_PS, DOUBLED,
                        EARLY, EDGE_CHANGES, FRAME_PS, MISSING, OFFSET_CHANGES, WINDOWS_LOST, ClockMonitor,
                        ClockWave, circular_distance, edge_difference, offset_difference, spacing_class)

EDGE_ON = 0x0001
OFFSET_ON = 0x0002


def counter(monitor, index, cycle):
    return monitor.read(ADDR_COUNTER_BASE + index, cycle)


def started(edges, control=EDGE_ON, locked=None, writes=()):
    """A monitor whose settings are written in cycle 0, so they apply from frame 2."""
    monitor = ClockMonitor(edges, locked)
    for address, value in writes:
        monitor.write(address, value, 0)
    monitor.write(ADDR_CONTROL, control, 0)
    return monitor


def steady(first_frame, frames, cycle):
    return [9 * k + cycle for k in range(first_frame, first_frame + frames)]


def test_differences_wrap():
    assert edge_difference(0, 8) == 1 and edge_difference(8, 8) == 0 and edge_difference(8, 0) == -1
    assert edge_difference(4, 0) == 4 and edge_difference(5, 0) == -4
    assert offset_difference(0, 71) == 1 and offset_difference(71, 0) == -1
    assert offset_difference(35, 0) == 35 and offset_difference(36, 0) == -36 and offset_difference(37, 0) == -35
    assert circular_distance(8, 0) == 1 and circular_distance(1, 8) == 2 and circular_distance(4, 0) == 4


def test_spacing_classes():
    assert [spacing_class(d) for d in range(2, 11)] == ["doubled"] * 3 + ["early"] * 3 + ["good"] * 3
    for d in (1, 11):
        with pytest.raises(ValueError):
            spacing_class(d)


def test_settings_apply_from_the_second_frame_after_the_write():
    monitor = ClockMonitor()
    monitor.write(ADDR_EDGE_REF, 0x000F, 26)
    assert monitor.read(ADDR_EDGE_REF, 27) == 8
    assert monitor.settings(3).edge_ref == 0 and monitor.settings(4).edge_ref == 8
    monitor.write(ADDR_EDGE_LIMIT, 0x0007, 27)
    assert monitor.settings(4).edge_limit == 4 and monitor.settings(5).edge_limit == 4
    monitor.write(ADDR_OFFSET_REF, 0x00FF, 40)
    monitor.write(ADDR_OFFSET_LIMIT, 0x003F, 41)
    monitor.write(ADDR_CONTROL, 0xFFFF, 42)
    assert [monitor.read(address, 43) for address in (ADDR_OFFSET_REF, ADDR_OFFSET_LIMIT, ADDR_CONTROL)] == [
        71, 36, 0x00F3]
    assert monitor.read(ADDR_COMMAND, 43) == 0


def test_dither_from_cycle_8_to_cycle_0_is_no_fault_and_no_change():
    rng = np.random.default_rng(3)
    edges = [9 * k + 8 + int(rng.integers(0, 2)) for k in range(2, 400)]
    monitor = started(edges, EDGE_ON | (4 << 4), writes=[(ADDR_EDGE_REF, 8), (ADDR_EDGE_LIMIT, 1)])
    end = 9 * 400
    assert [counter(monitor, index, end) for index in (MISSING, DOUBLED, EARLY, EDGE_CHANGES)] == [0, 0, 0, 0]
    assert monitor.read(ADDR_STATUS, end) & 0x7 == 0
    assert monitor.read(ADDR_EDGE_RANGE, end) == 0x0100
    held = [monitor.read(ADDR_BIN_BASE + p, end) for p in range(9)]
    assert held[1:8] == [0] * 7 and held[0] + held[8] == 16 and held[0] and held[8]
    assert min(d for d in np.diff(edges)) == 8 and max(np.diff(edges)) == 10


def test_change_rule_follows_the_settled_cycle():
    cycles = [2] * 4 + [3, 2, 3, 3, 4, 5, 4, 5, 6, 7, 8, 0, 1, 0, 1, 0]
    edges = [9 * 2 + cycles[0]]
    for before, after in zip(cycles, cycles[1:]):
        edges.append(edges[-1] + 9 + (after - before + 4) % 9 - 4)
    monitor = started(edges)
    end = edges[-1] + 4
    # the first edge only starts the spacing rule, the second sets S = 2; S moves to 4, 6, 8 and 1
    assert counter(monitor, EDGE_CHANGES, end) == 4
    assert monitor.read(ADDR_EDGE_PHASE, end) >> 8 == 1
    assert [p for _, p, _ in monitor.records] == [t % 9 for t in edges[1:]]


def test_events_are_counted_three_cycles_after_their_sample():
    edges = steady(2, 6, 4)
    del edges[3]
    monitor = started(edges)
    missing = edges[2] + 10
    assert counter(monitor, MISSING, missing + 3) == 0
    assert counter(monitor, MISSING, missing + 4) == 1
    assert monitor.read(ADDR_STATUS, missing + 4) & 0x4


def test_stopped_clock_counts_one_missing_edge_every_ten_samples():
    edges = steady(2, 4, 3)
    monitor = started(edges)
    last = edges[-1]
    assert counter(monitor, MISSING, last + 10 * 7 + 4) == 7


def test_extra_edges_and_jumps_are_judged_on_their_spacing():
    for extra, doubled, early in ((2, 1, 1), (3, 1, 1), (4, 1, 1), (5, 1, 1), (6, 1, 1), (7, 1, 1)):
        edges = sorted(steady(2, 8, 1) + [9 * 5 + 1 + extra])
        monitor = started(edges, writes=[(ADDR_EDGE_REF, 1), (ADDR_EDGE_LIMIT, 0)])
        end = edges[-1] + 4
        assert (counter(monitor, DOUBLED, end), counter(monitor, EARLY, end)) == (doubled, early)
        # a glitch records no phase, so no alarm, range or change follows from it
        assert monitor.read(ADDR_STATUS, end) & 0x7 == 0x4
        assert monitor.read(ADDR_EDGE_RANGE, end) == 0 and counter(monitor, EDGE_CHANGES, end) == 0
    for jump, counts in ((-2, (0, 0, 1)), (-4, (0, 0, 1)), (-5, (0, 1, 0)), (-7, (0, 1, 0)), (2, (1, 0, 0)),
                         (4, (1, 0, 0))):
        edges = steady(2, 4, 7) + [t + jump for t in steady(6, 4, 7)]
        monitor = started(edges)
        end = edges[-1] + 4
        assert tuple(counter(monitor, index, end) for index in (MISSING, DOUBLED, EARLY)) == counts


def test_phase_is_recorded_only_at_a_good_spacing():
    edges = steady(2, 3, 2) + steady(5, 3, 6)
    monitor = started(edges, writes=[(ADDR_EDGE_REF, 2)])
    end = edges[-1] + 4
    assert monitor.read(ADDR_EDGE_PHASE, end) == 4 | (6 << 4) | (6 << 8)
    # the jump by four is one missing edge, and the edge after it is not judged
    assert [t for t, _, _ in monitor.records] == [edges[1], edges[2], edges[4], edges[5]]
    assert monitor.read(ADDR_EDGE_RANGE, end) == 0x0400 and counter(monitor, EDGE_CHANGES, end) == 1


def test_restart_clears_the_settled_cycle_at_cycle_9e_plus_2():
    edges = steady(2, 4, 5)
    monitor = started(edges)
    assert monitor.read(ADDR_EDGE_PHASE, 9 * 6) == 0xC | 5 << 4 | 5 << 8
    monitor.write(ADDR_CONTROL, 0, 9 * 6)
    monitor.write(ADDR_CONTROL, EDGE_ON, 9 * 7)
    # enable clear in frame 8, set again from frame 9
    assert monitor.read(ADDR_STATUS, 9 * 9 + 2) & 0x10
    assert monitor.read(ADDR_STATUS, 9 * 9 + 3) & 0x10 == 0
    assert monitor.read(ADDR_EDGE_PHASE, 9 * 9 + 3) == 0xC | 5 << 4


def test_window_finishes_three_cycles_after_its_last_frame():
    edges = steady(2, 3, 8)
    monitor = started(edges)
    # a one-frame window of frame 2 finishes in cycle 9 * 3 + 2 with the edge of sample 26
    assert monitor.read(ADDR_STATUS, 29) == 0
    assert monitor.read(ADDR_STATUS, 30) & 0xF008 == 0x0008
    assert monitor.read(ADDR_BIN_BASE + 8, 30) == 1 and monitor.read(ADDR_HELD_WINDOW, 30) == 0


def test_hold_release_and_lost_windows():
    edges = steady(2, 40, 3)
    monitor = started(edges, EDGE_ON | (1 << 4))
    # two-frame windows from frame 2 finish in cycles 9 * 4 + 2, 9 * 6 + 2, ...
    first = 9 * 4 + 2
    assert monitor.read(ADDR_HELD_WINDOW, first + 1) == 0
    assert counter(monitor, WINDOWS_LOST, first + 18) == 0
    assert counter(monitor, WINDOWS_LOST, first + 19) == 1
    # a release in the cycle of a finish holds that window
    monitor.write(ADDR_COMMAND, 0x0001, first + 36)
    assert monitor.read(ADDR_HELD_WINDOW, first + 37) == 2
    assert monitor.read(ADDR_STATUS, first + 37) & 0xF008 == 0x1008
    assert counter(monitor, WINDOWS_LOST, first + 37) == 1
    # a release between finishes empties the held copy until the next finish
    monitor.write(ADDR_COMMAND, 0x0001, first + 40)
    assert monitor.read(ADDR_STATUS, first + 41) & 0xF008 == 0x1000
    assert monitor.read(ADDR_HELD_WINDOW, first + 41) == 2 and monitor.read(ADDR_BIN_BASE + 3, first + 41) == 2
    assert monitor.read(ADDR_HELD_WINDOW, first + 55) == 3
    # a counter clear and an event in one cycle leave zero
    monitor.write(ADDR_COUNTER_BASE + WINDOWS_LOST, 0, first + 72)
    assert counter(monitor, WINDOWS_LOST, first + 73) == 0
    assert counter(monitor, WINDOWS_LOST, first + 91) == 1


def test_release_with_nothing_held_and_window_changes():
    edges = steady(2, 60, 0)
    monitor = started(edges, EDGE_ON | (2 << 4))
    # four-frame windows from frame 2; a new W from frame 4 abandons the first one
    monitor.write(ADDR_CONTROL, EDGE_ON | (3 << 4), 9 * 2)
    assert monitor.read(ADDR_STATUS, 9 * 12 + 2) & 0x8 == 0
    assert monitor.read(ADDR_STATUS, 9 * 12 + 3) & 0xF008 == 0x3008
    assert monitor.read(ADDR_HELD_WINDOW, 9 * 12 + 3) == 0
    monitor.write(ADDR_COMMAND, 0x0001, 9 * 13)
    monitor.write(ADDR_COMMAND, 0x0001, 9 * 14)
    assert monitor.read(ADDR_STATUS, 9 * 15) & 0xF008 == 0x3000
    # the enable cleared from the frame after a window's last frame lets the window finish
    monitor.write(ADDR_CONTROL, 0, 9 * 18)
    assert monitor.read(ADDR_HELD_WINDOW, 9 * 20 + 3) == 1
    assert monitor.windows[-1][1:3] == (12, 3)
    assert monitor.read(ADDR_HELD_WINDOW, 9 * 40) == 1 and len(monitor.windows) == 2


def test_alarm_clear_and_event_in_one_cycle_keep_the_alarm():
    edges = steady(2, 20, 4)
    edges[10] += 2
    monitor = started(edges)
    # the late edge is a missing edge at sample edges[9] + 10, and the edge after it is early
    event = edges[9] + 10 + 3
    monitor.write(ADDR_COMMAND, 0x0002, event)
    assert monitor.read(ADDR_STATUS, event + 1) & 0x4
    assert counter(monitor, EARLY, edges[11] + 4) == 1
    monitor.write(ADDR_COMMAND, 0x0002, event + 20)
    assert monitor.read(ADDR_STATUS, event + 21) & 0x7 == 0
    assert not monitor.alarm(event + 21)


def test_offset_slip_from_71_to_0_is_one_step_and_one_change():
    def locked(cycle):
        if cycle < 100:
            return False, None
        if cycle < 300:
            return True, 71
        if cycle < 400:
            return False, None
        if cycle < 600:
            return True, 0
        if cycle < 700:
            return False, None
        return True, 0

    monitor = started([], OFFSET_ON, locked, writes=[(ADDR_OFFSET_REF, 71), (ADDR_OFFSET_LIMIT, 1)])
    assert monitor.read(ADDR_OFFSET, 250) == 71 << 8 and monitor.read(ADDR_STATUS, 250) == 0xC0
    assert monitor.read(ADDR_OFFSET, 650) == 1 | (0 << 8)
    assert monitor.read(ADDR_OFFSET_RANGE, 650) == 1 << 8
    assert counter(monitor, OFFSET_CHANGES, 650) == 1
    # an unlock and a relock at the same offset count nothing
    assert counter(monitor, OFFSET_CHANGES, 900) == 1 and monitor.read(ADDR_STATUS, 900) & 0x7 == 0
    monitor.write(ADDR_OFFSET_RANGE, 0, 900)
    assert monitor.read(ADDR_OFFSET_RANGE, 901) == 0 and monitor.read(ADDR_OFFSET_RANGE, 909) == 0
    assert monitor.read(ADDR_OFFSET_RANGE, 910) == 0x0101


@pytest.mark.parametrize("bits, code, alarm_at_35", [(35, 0x23, 0), (36, 0x5C, 0x2), (37, 0x5D, 0)])
def test_offset_difference_at_35_36_and_37_bits(bits, code, alarm_at_35):
    offset = (70 + bits) % 72
    for limit, alarm in ((35, alarm_at_35), (36, 0)):
        monitor = started([], OFFSET_ON, lambda cycle: (True, offset),
                          writes=[(ADDR_OFFSET_REF, 70), (ADDR_OFFSET_LIMIT, limit)])
        assert monitor.read(ADDR_OFFSET, 100) == code | offset << 8
        assert monitor.read(ADDR_OFFSET_RANGE, 100) == code | code << 8
        assert monitor.read(ADDR_STATUS, 100) & 0x7 == alarm


def test_clock_wave_samples_and_glitches():
    wave = ClockWave(seed=2)
    wave.run(0, 6, 3.5)
    assert wave.edges(60) == [3, 12, 21, 30, 39, 48]
    wave.extra(2, 3)
    wave.drop(4)
    assert wave.edges(60) == [3, 12, 21, 24, 30, 48]
    for time, _ in wave.transitions():
        assert 25 <= time % CYCLE_PS <= CYCLE_PS - 25
    jittered = ClockWave(seed=3)
    jittered.run(0, 200, 8.95, jitter=0.49)
    spacings = np.diff(jittered.edges(9 * 201))
    assert set(spacings.tolist()) == {8, 9, 10}
    assert all(0 < rise - FRAME_PS * k - 8 * CYCLE_PS < 2 * CYCLE_PS for k, (rise, _) in enumerate(jittered.pulses))
