from bisect import bisect_right
from dataclasses import dataclass, field

import numpy as np

CYCLE_PS = 2778
FRAME_CYCLES = 9
FRAME_PS = FRAME_CYCLES * CYCLE_PS
SYNC_DELAY = 3
BINS = 9
COUNTER_MAX = 0xFFFF
WINDOW_NUMBERS = 1 << 16

# no transition of clk_mon_i comes closer than this to a rising edge of clk_i
GUARD_PS = 25

ADDR_CONTROL = 0x0040
ADDR_EDGE_REF = 0x0041
ADDR_EDGE_LIMIT = 0x0042
ADDR_OFFSET_REF = 0x0043
ADDR_OFFSET_LIMIT = 0x0044
ADDR_STATUS = 0x0045
ADDR_EDGE_PHASE = 0x0046
ADDR_EDGE_RANGE = 0x0047
ADDR_OFFSET = 0x0048
ADDR_OFFSET_RANGE = 0x0049
ADDR_HELD_WINDOW = 0x004A
ADDR_COMMAND = 0x004B
ADDR_BIN_BASE = 0x0050
ADDR_COUNTER_BASE = 0x0060

COUNTERS = ["CLKMON_MISSING", "CLKMON_DOUBLED", "CLKMON_EARLY", "CLKMON_EDGE_CHANGES",
            "CLKMON_OFFSET_CHANGES", "CLKMON_WINDOWS_LOST"]
MISSING, DOUBLED, EARLY, EDGE_CHANGES, OFFSET_CHANGES, WINDOWS_LOST = range(len(COUNTERS))

NAMES = {ADDR_CONTROL: "CLKMON_CONTROL", ADDR_EDGE_REF: "CLKMON_EDGE_REF", ADDR_EDGE_LIMIT: "CLKMON_EDGE_LIMIT",
         ADDR_OFFSET_REF: "CLKMON_OFFSET_REF", ADDR_OFFSET_LIMIT: "CLKMON_OFFSET_LIMIT", ADDR_STATUS: "CLKMON_STATUS",
         ADDR_EDGE_PHASE: "CLKMON_EDGE_PHASE", ADDR_EDGE_RANGE: "CLKMON_EDGE_RANGE", ADDR_OFFSET: "CLKMON_OFFSET",
         ADDR_OFFSET_RANGE: "CLKMON_OFFSET_RANGE", ADDR_HELD_WINDOW: "CLKMON_HELD_WINDOW",
         ADDR_COMMAND: "CLKMON_COMMAND"}
NAMES.update({ADDR_BIN_BASE + p: f"CLKMON_BIN{p}" for p in range(BINS)})
NAMES.update({ADDR_COUNTER_BASE + index: name for index, name in enumerate(COUNTERS)})
# unit of the monitor's voted cells in the upset monitor
UNIT = 13

CONTROL_EDGE = 0x0001
CONTROL_OFFSET = 0x0002
CONTROL_EXP_SHIFT = 4
CONTROL_MASK = 0x00F3
COMMAND_RELEASE = 0x0001
COMMAND_ALARM_CLEAR = 0x0002

ALARM_EDGE = 0x1
ALARM_OFFSET = 0x2
ALARM_FAULT = 0x4
STATUS_HELD = 0x08
STATUS_SETTLED = 0x10
STATUS_EDGE_RANGE = 0x20
STATUS_OFFSET_RANGE = 0x40
STATUS_LAST_OFFSET = 0x80
STATUS_HELD_EXP_SHIFT = 12

# shadow registers: field mask, largest stored value, reset value
SHADOWS = {
    ADDR_CONTROL: (CONTROL_MASK, None, 0),
    ADDR_EDGE_REF: (0xF, 8, 0),
    ADDR_EDGE_LIMIT: (0x7, 4, 4),
    ADDR_OFFSET_REF: (0x7F, 71, 0),
    ADDR_OFFSET_LIMIT: (0x3F, 36, 36),
}
READ_ONLY = (ADDR_STATUS, ADDR_EDGE_PHASE, ADDR_OFFSET, ADDR_HELD_WINDOW)
ADDRESSES = frozenset(list(range(ADDR_CONTROL, ADDR_COMMAND + 1)) + list(range(ADDR_BIN_BASE, ADDR_BIN_BASE + BINS))
                      + list(range(ADDR_COUNTER_BASE, ADDR_COUNTER_BASE + len(COUNTERS))))


def edge_difference(p, reference):
    return (p - reference + 4) % 9 - 4


def offset_difference(offset, reference):
    return (offset - reference + 36) % 72 - 36


def circular_distance(a, b):
    return min((a - b) % 9, (b - a) % 9)


def spacing_class(d):
    if 8 <= d <= 10:
        return "good"
    if 2 <= d <= 4:
        return "doubled"
    if 5 <= d <= 7:
        return "early"
    raise ValueError(f"spacing {d} cannot occur between two edges")


def twos(value, bits):
    return value & ((1 << bits) - 1)


# clk_mon_i

def clear_of_clock(time):
    """Moves a transition out of the guard band around the rising edges of clk_i."""
    rest = time % CYCLE_PS
    if rest < GUARD_PS:
        return time + GUARD_PS - rest
    if rest > CYCLE_PS - GUARD_PS:
        return time - (rest - (CYCLE_PS - GUARD_PS))
    return time


@dataclass
class ClockWave:
    """clk_mon_i as pulses (rise, fall) in ps from the start of cycle 0. It is low before the
    first rise. Times are kept clear of every rising edge of clk_i, so each sample is exact."""
    seed: int = 1
    pulses: list = field(default_factory=list)

    def __post_init__(self):
        self.rng = np.random.default_rng([self.seed, 41])

    def run(self, first, last, phase, jitter=0.0, drift=0.0, high=4.5):
        """One pulse in each frame k of first to last - 1, rising at phase + drift (k - first)
        cycles into the frame, moved by a uniform jitter of +-jitter cycles."""
        for k in range(first, last):
            nominal = phase + drift * (k - first)
            offset = float(self.rng.uniform(-jitter, jitter)) if jitter else 0.0
            rise = clear_of_clock(int(round((FRAME_CYCLES * k + nominal + offset) * CYCLE_PS)))
            if rise < CYCLE_PS:
                continue
            fall = clear_of_clock(rise + int(round(high * CYCLE_PS)))
            self.pulses.append((rise, fall))
        return phase + drift * (last - first)

    def pulse_at(self, frame):
        lo, hi = FRAME_PS * frame, FRAME_PS * (frame + 1)
        return next(i for i, (rise, _) in enumerate(sorted(self.pulses)) if lo <= rise < hi)

    def drop(self, frame):
        """No rise in this frame: the clock stays low for one period."""
        self.pulses.sort()
        del self.pulses[self.pulse_at(frame)]

    def extra(self, frame, spacing):
        """An extra rise spacing cycles after the rise of this frame. The glitch and the gaps
        around it last whole cycles."""
        self.pulses.sort()
        index = self.pulse_at(frame)
        rise, _ = self.pulses[index]
        following = self.pulses[index + 1][0]
        second = rise + spacing * CYCLE_PS
        room = (following - second) // CYCLE_PS
        if room < 2:
            raise ValueError(f"no room for an extra rise at a spacing of {spacing}")
        high = max(1, min(4, room - 2))
        self.pulses[index:index + 1] = [(rise, rise + (spacing // 2) * CYCLE_PS),
                                        (second, second + high * CYCLE_PS)]

    def transitions(self):
        pulses = sorted(self.pulses)
        out = []
        previous = None
        for rise, fall in pulses:
            if not rise < fall:
                raise ValueError(f"pulse falls at {fall} ps before it rises at {rise} ps")
            if previous is not None and rise <= previous:
                raise ValueError(f"pulse rising at {rise} ps overlaps the one before")
            for time in (rise, fall):
                if time < 0 or not GUARD_PS <= time % CYCLE_PS <= CYCLE_PS - GUARD_PS:
                    raise ValueError(f"transition at {time} ps next to a clock edge")
            out += [(rise, 1), (fall, 0)]
            previous = fall
        return out

    def samples(self, cycles):
        """x(t): clk_mon_i at the rising edge of clk_i that ends cycle t."""
        changes = self.transitions()
        times = np.array([time for time, _ in changes], dtype=np.int64)
        levels = np.array([0] + [level for _, level in changes], dtype=np.int8)
        ends = (np.arange(cycles, dtype=np.int64) + 1) * CYCLE_PS
        return levels[np.searchsorted(times, ends, side="right")]

    def edges(self, cycles):
        x = self.samples(cycles)
        return (np.flatnonzero((x[1:] == 1) & (x[:-1] == 0)) + 1).tolist()


# the monitor

@dataclass
class Settings:
    control: int = 0
    edge_ref: int = 0
    edge_limit: int = 4
    offset_ref: int = 0
    offset_limit: int = 36

    @property
    def edge(self):
        return bool(self.control & CONTROL_EDGE)

    @property
    def offset(self):
        return bool(self.control & CONTROL_OFFSET)

    @property
    def exponent(self):
        return (self.control >> CONTROL_EXP_SHIFT) & 0xF


class Window:
    def __init__(self, start, exponent):
        self.start = start
        self.exponent = exponent
        self.bins = [0] * BINS

    @property
    def end(self):
        return self.start + (1 << self.exponent)

    @property
    def finish(self):
        return FRAME_CYCLES * self.end + SYNC_DELAY - 1


class ClockMonitor:
    """The clock-phase monitor, evaluated cycle by cycle up to the cycle of each access.
    locked(cycle) gives the aligner's voted (lock, offset) as DL_STATUS shows it."""

    def __init__(self, edges=(), locked=None):
        self.edge_set = set(edges)
        self.locked = locked or (lambda cycle: (False, None))
        self.writes = {address: ([], []) for address in SHADOWS}
        self.commands = {}
        self.range_clears = {"edge": set(), "offset": set()}
        self.counter_clears = [set() for _ in COUNTERS]
        self.settings_cache = {}
        self.started = False
        self.cycle = 0

        # registers
        self.alarms = 0
        self.alarm_history = [(0, 0)]
        self.counters = [0] * len(COUNTERS)
        self.events = [[] for _ in COUNTERS]
        self.edge_current = (0, 0)
        self.settled = None
        self.edge_range = None
        self.offset_current = (0, 0)
        self.last_offset = None
        self.offset_range = None
        self.held = False
        self.held_bins = [0] * BINS
        self.held_number = 0
        self.held_exponent = 0
        self.next_number = 0

        # edge monitor
        self.reference = None
        self.reference_edge = False
        self.window = None
        self.records = []
        self.windows = []

    # slow control

    def write(self, address, data, cycle):
        self.advance(cycle)
        if address in SHADOWS:
            mask, largest, _ = SHADOWS[address]
            value = data & mask
            if largest is not None:
                value = min(value, largest)
            cycles, values = self.writes[address]
            cycles.append(cycle)
            values.append(value)
            self.settings_cache.clear()
            if address == ADDR_CONTROL and value & (CONTROL_EDGE | CONTROL_OFFSET):
                self.started = True
            return True
        if address == ADDR_COMMAND:
            self.commands[cycle] = self.commands.get(cycle, 0) | (data & (COMMAND_RELEASE | COMMAND_ALARM_CLEAR))
            return True
        if address == ADDR_EDGE_RANGE:
            self.range_clears["edge"].add(cycle)
            return True
        if address == ADDR_OFFSET_RANGE:
            self.range_clears["offset"].add(cycle)
            return True
        if ADDR_COUNTER_BASE <= address < ADDR_COUNTER_BASE + len(COUNTERS):
            self.counter_clears[address - ADDR_COUNTER_BASE].add(cycle)
            return True
        return address in ADDRESSES

    def read(self, address, cycle):
        self.advance(cycle)
        if address in SHADOWS:
            return self.shadow(address, cycle)
        if address == ADDR_COMMAND:
            return 0
        if address == ADDR_STATUS:
            return self.status()
        if address == ADDR_EDGE_PHASE:
            value, p = self.edge_current
            return twos(value, 4) | (p << 4) | ((self.settled or 0) << 8)
        if address == ADDR_EDGE_RANGE:
            if self.edge_range is None:
                return 0
            return twos(self.edge_range[0], 4) | (twos(self.edge_range[1], 4) << 8)
        if address == ADDR_OFFSET:
            value, offset = self.offset_current
            return twos(value, 7) | (offset << 8)
        if address == ADDR_OFFSET_RANGE:
            if self.offset_range is None:
                return 0
            return twos(self.offset_range[0], 7) | (twos(self.offset_range[1], 7) << 8)
        if address == ADDR_HELD_WINDOW:
            return self.held_number
        if ADDR_BIN_BASE <= address < ADDR_BIN_BASE + BINS:
            return self.held_bins[address - ADDR_BIN_BASE]
        if ADDR_COUNTER_BASE <= address < ADDR_COUNTER_BASE + len(COUNTERS):
            return self.counters[address - ADDR_COUNTER_BASE]
        return None

    def status(self):
        value = self.alarms
        value |= STATUS_HELD if self.held else 0
        value |= STATUS_SETTLED if self.settled is not None else 0
        value |= STATUS_EDGE_RANGE if self.edge_range is not None else 0
        value |= STATUS_OFFSET_RANGE if self.offset_range is not None else 0
        value |= STATUS_LAST_OFFSET if self.last_offset is not None else 0
        return value | (self.held_exponent << STATUS_HELD_EXP_SHIFT)

    def shadow(self, address, cycle, before=True):
        """Shadow value seen by an access in cycle (before=True) or after the writes of cycle."""
        cycles, values = self.writes[address]
        index = bisect_right(cycles, cycle - 1 if before else cycle) - 1
        return values[index] if index >= 0 else SHADOWS[address][2]

    def settings(self, frame):
        """Settings of frame n: the active copies in cycle 9n, loaded by writes before cycle 9n - 9."""
        if frame not in self.settings_cache:
            cutoff = FRAME_CYCLES * frame - FRAME_CYCLES - 1
            values = [self.shadow(address, cutoff, before=False) for address in SHADOWS]
            self.settings_cache[frame] = Settings(*values)
        return self.settings_cache[frame]

    def edge_running(self, frame):
        return frame >= 0 and self.settings(frame).edge

    def alarm(self, cycle):
        """The clock alarm, OR of the three, as seen in cycle."""
        self.advance(cycle)
        return self.alarms != 0

    # evaluation

    def advance(self, until):
        """Evaluates every clock edge that ends a cycle before until."""
        if until < self.cycle:
            raise ValueError(f"access in cycle {until} after the model evaluated cycle {self.cycle - 1}")
        if not self.started:
            self.cycle = max(self.cycle, until)
            return
        while self.cycle < until:
            self._step(self.cycle)
            self.cycle += 1

    def _count(self, index, cycle, events):
        self.events[index].extend([cycle] * events)
        if cycle in self.counter_clears[index]:
            self.counters[index] = 0
        elif events:
            self.counters[index] = min(COUNTER_MAX, self.counters[index] + events)

    def _step(self, c):
        counts = [0] * len(COUNTERS)
        alarms = 0
        edge_record = None
        offset_record = None

        # restart of the edge monitor: the settled cycle clears at 9e + 2
        if c % FRAME_CYCLES == SYNC_DELAY - 1:
            frame = c // FRAME_CYCLES
            if self.edge_running(frame) and not self.edge_running(frame - 1):
                self.settled = None

        # the sample found in this cycle
        t = c - SYNC_DELAY
        if t >= 0:
            frame = t // FRAME_CYCLES
            if self.edge_running(frame):
                settings = self.settings(frame)
                if t == FRAME_CYCLES * frame:
                    self._frame_start(frame)
                if t in self.edge_set:
                    self.window.bins[t % FRAME_CYCLES] += 1
                    recorded = False
                    if self.reference_edge:
                        kind = spacing_class(t - self.reference)
                        if kind == "doubled":
                            counts[DOUBLED] += 1
                            alarms |= ALARM_FAULT
                        elif kind == "early":
                            counts[EARLY] += 1
                            alarms |= ALARM_FAULT
                        else:
                            recorded = True
                    self.reference = t
                    self.reference_edge = True
                    if recorded:
                        p = t % FRAME_CYCLES
                        difference = edge_difference(p, settings.edge_ref)
                        edge_record = difference
                        self.edge_current = (difference, p)
                        if self.settled is None:
                            self.settled = p
                        elif circular_distance(p, self.settled) >= 2:
                            counts[EDGE_CHANGES] += 1
                            self.settled = p
                        if abs(difference) > settings.edge_limit:
                            alarms |= ALARM_EDGE
                        self.records.append((t, p, difference))
                elif t == self.reference + 10:
                    counts[MISSING] += 1
                    alarms |= ALARM_FAULT
                    self.reference = t
                    self.reference_edge = False
            elif t == FRAME_CYCLES * frame:
                # the edge enable is clear: a window that has not ended is abandoned
                self.window = None

        # offset record of enable n
        if c % FRAME_CYCLES == 0:
            n = c // FRAME_CYCLES
            settings = self.settings(n)
            if settings.offset:
                locked, offset = self.locked(c)
                if locked:
                    difference = offset_difference(offset, settings.offset_ref)
                    offset_record = difference
                    self.offset_current = (difference, offset)
                    if self.last_offset is not None and self.last_offset != offset:
                        counts[OFFSET_CHANGES] += 1
                    self.last_offset = offset
                    if abs(difference) > settings.offset_limit:
                        alarms |= ALARM_OFFSET

        # window finish, before a release of the same cycle takes effect
        command = self.commands.get(c, 0)
        window = self.window
        if window is not None and window.finish == c:
            self.window = None
            number = self.next_number
            self.next_number = (self.next_number + 1) % WINDOW_NUMBERS
            kept = not self.held or bool(command & COMMAND_RELEASE)
            self.windows.append((number, window.start, window.exponent, list(window.bins), c, kept))
            if kept:
                self.held_bins = list(window.bins)
                self.held_number = number
                self.held_exponent = window.exponent
                self.held = True
                command &= ~COMMAND_RELEASE
            else:
                counts[WINDOWS_LOST] += 1
        if command & COMMAND_RELEASE:
            self.held = False

        # ranges, which a write in this cycle leaves empty
        if edge_record is not None:
            low, high = self.edge_range or (edge_record, edge_record)
            self.edge_range = (min(low, edge_record), max(high, edge_record))
        if c in self.range_clears["edge"]:
            self.edge_range = None
        if offset_record is not None:
            low, high = self.offset_range or (offset_record, offset_record)
            self.offset_range = (min(low, offset_record), max(high, offset_record))
        if c in self.range_clears["offset"]:
            self.offset_range = None

        # alarms and counters
        before = self.alarms
        if command & COMMAND_ALARM_CLEAR:
            self.alarms = alarms
        else:
            self.alarms |= alarms
        if self.alarms != before:
            self.alarm_history.append((c + 1, self.alarms))
        for index, events in enumerate(counts):
            self._count(index, c, events)

    def _frame_start(self, frame):
        """Steps taken with the first sample of a frame in which the edge monitor runs. A window
        that ended with the frame before has finished in the cycle before."""
        previous = self.edge_running(frame - 1)
        if not previous:
            self.reference = FRAME_CYCLES * frame - 1
            self.reference_edge = False
        exponent = self.settings(frame).exponent
        if not previous or exponent != self.settings(frame - 1).exponent or self.window is None:
            self.window = Window(frame, exponent)


# checks on captured frames

MSG_REPLY = 0x01
MSG_STATUS = 0x02
CMD_READ = 0x2


def estimate_phase(bins):
    """Edge position in cycles from the frame start: the mean edge cycle around the fullest bin,
    plus half a cycle. It is unbiased for a jitter that spans at most one cycle."""
    total = sum(bins)
    if total == 0:
        raise ValueError("an empty histogram")
    mode = max(range(BINS), key=lambda p: bins[p])
    mean = sum(count * ((p - mode + 4) % 9 - 4) for p, count in enumerate(bins)) / total
    return (mode + mean + 0.5) % 9


def phase_error(estimate, phase):
    return ((estimate - phase + 4.5) % 9 - 4.5) * CYCLE_PS


def compare_captured(expected, messages):
    """Monitor reads and clock-alarm flags of the captured priority messages against the model."""
    lines = []
    replies = []
    flags = []
    for message in messages:
        if message[0] == MSG_REPLY and len(message) >= 8 and message[2] == CMD_READ:
            address = (message[3] << 8) | message[4]
            if address in ADDRESSES:
                replies.append((address, (message[5] << 8) | message[6]))
        elif message[0] == MSG_STATUS and len(message) >= 7:
            flags.append([(message[2] << 8) | message[3], message[4] >> 5 & 1])

    seen = {}
    reads = expected["reads"]
    if len(replies) != len(reads):
        lines.append(f"FAIL {len(replies)} monitor reads in the frames, {len(reads)} predicted")
    for (address, value, label), got in zip(reads, replies):
        seen[label] = got[1]
        if (address, value) != got:
            lines.append(f"FAIL {label}: expected {address:#06x} = {value:#06x}, seen {got[0]:#06x} = {got[1]:#06x}")

    predicted = expected["flags"]
    if not flags:
        lines.append("FAIL no status message in the frames")
    elif flags != predicted[:len(flags)]:
        first = next(i for i, (a, b) in enumerate(zip(flags, predicted + [None] * len(flags))) if a != b)
        lines.append(f"FAIL status message {first}: clock alarm flag {flags[first]}, predicted "
                     f"{predicted[first] if first < len(predicted) else 'none'}")
    raised = [frame for frame, flag in flags if flag]
    rule = expected.get("flag_rule")
    if rule == "clear" and raised:
        lines.append(f"FAIL clock alarm flag set in {len(raised)} status messages")
    cleared = raised and any(not flag for frame, flag in flags if frame > raised[0])
    if rule == "set and cleared" and not cleared:
        lines.append("FAIL clock alarm flag not set and then cleared in the status messages")
    lines.append(f"FIGURE clkmon_status_flags {len(raised)} of {len(flags)} set")

    phases = expected.get("phases") or []
    if phases:
        worst = 0.0
        edges = 0
        for entry in phases:
            bins = [seen.get(label) for label in entry["labels"]]
            if None in bins:
                lines.append(f"FAIL histogram of phase {entry['phase']} not read back")
                worst = None
                break
            edges = max(edges, sum(bins))
            worst = max(worst, abs(phase_error(estimate_phase(bins), entry["phase"])))
        if worst is not None:
            lines.append(f"FIGURE clkmon_phase_error {worst:.0f} ps at W {expected['window']} "
                         f"({edges} edges a window, {len(phases)} phases)")
            if worst >= CYCLE_PS / 2:
                lines.append("FAIL an edge phase estimated half a cycle or more from the source")
    return not any(line.startswith("FAIL") for line in lines), lines
