from bisect import bisect_right
from dataclasses import dataclass

from fel_codes import crc8

CYCLE_PS = 2778
FRAME_CYCLES = 9
FRAME_PS = FRAME_CYCLES * CYCLE_PS
BYTE_BITS = 10
MAX_BYTES = 32
IDLE = 1

MASK32 = 0xFFFFFFFF


# message and line bits

def message_bytes(data):
    data = list(data)
    if not 1 <= len(data) <= MAX_BYTES:
        raise ValueError(f"a message of {len(data)} bytes")
    return [len(data)] + data + [crc8([len(data)] + data)]


def byte_bits(value):
    return [0] + [(value >> position) & 1 for position in range(7, -1, -1)] + [1]


def message_bits(data):
    return [bit for value in message_bytes(data) for bit in byte_bits(value)]


def message_frames(length):
    return BYTE_BITS * (length + 2)


class Lines:
    """Levels of fe_cfg_o, every line idle high from cycle 0. A send drives one bit per frame on
    the lines of its mask, each bit from the edge that starts cycle 9n + L for nine cycles. A cut
    returns the lines to idle from a cycle on."""

    def __init__(self, channels):
        self.channels = channels
        self.full = (1 << channels) - 1
        self.changes = {}

    def _set(self, cycle, mask, value):
        before, after = self.changes.get(cycle, (0, 0))
        self.changes[cycle] = ((before & ~mask) | mask, (after & ~mask) | (value & mask))

    def send(self, first, mask, bits):
        mask &= self.full
        for index, bit in enumerate(bits):
            self._set(first + FRAME_CYCLES * index, mask, self.full if bit else 0)
        self._set(first + FRAME_CYCLES * len(bits), mask, self.full)
        return first + FRAME_CYCLES * len(bits)

    def cut(self, cycle):
        """Every line idle from cycle on, whatever a send had placed later."""
        for later in [c for c in self.changes if c > cycle]:
            del self.changes[later]
        self._set(cycle, self.full, self.full)

    def waveform(self, cycles):
        """(cycle, value) at cycle 0 and at every cycle where the value changes."""
        value = self.full
        out = [(0, value)]
        for cycle in sorted(self.changes):
            if cycle >= cycles:
                break
            mask, levels = self.changes[cycle]
            new = (value & ~mask) | levels
            if cycle == 0:
                out[0] = (0, new)
            elif new != value:
                out.append((cycle, new))
            value = new
        return out


def level_at(waveform, cycle, line):
    index = bisect_right([c for c, _ in waveform], cycle) - 1
    return (waveform[index][1] >> line) & 1


# front-end receivers

@dataclass
class FrontEnd:
    """One front end on one line: it samples on the rising edges of clk_mon_i moved by a skew,
    and a line transition from setup ps before to hold ps after a sample gives an unpredictable
    value, drawn from the seed."""
    line: int
    skew: int = 0
    setup: int = 150
    hold: int = 100


def mix(seed, receiver, sample):
    """The unpredictable value of a sample, the same in the testbench."""
    x = (seed * 0x9E3779B1 ^ (receiver + 1) * 0x85EBCA6B ^ (sample + 1) * 0xC2B2AE35) & MASK32
    x ^= x >> 16
    x = (x * 0x7FEB352D) & MASK32
    x ^= x >> 15
    x = (x * 0x846CA68B) & MASK32
    x ^= x >> 16
    return x & 1


def line_transitions(waveform, line):
    """Times in ps of the changes of one line, from the start of cycle 0."""
    out = []
    level = (waveform[0][1] >> line) & 1
    for cycle, value in waveform[1:]:
        bit = (value >> line) & 1
        if bit != level:
            out.append(cycle * CYCLE_PS)
            level = bit
    return out


def receiver_samples(rises, waveform, receiver, index, seed, limit):
    """(time, cycle, value, violated) of every sample in a cycle before limit."""
    changes = line_transitions(waveform, receiver.line)
    cycles = [c for c, _ in waveform]
    out = []
    for number, rise in enumerate(time + receiver.skew for time in rises):
        cycle = rise // CYCLE_PS
        if cycle >= limit:
            break
        low = bisect_right(changes, rise - receiver.setup - 1)
        violated = low < len(changes) and changes[low] <= rise + receiver.hold
        if violated:
            value = mix(seed, index, number)
        else:
            value = (waveform[bisect_right(cycles, cycle) - 1][1] >> receiver.line) & 1
        out.append((rise, cycle, value, violated))
    return out


def decode(samples):
    """Bytes found by a receiver: ("B", cycle of the start bit, value) or ("F", cycle, value) for
    a byte whose stop bit reads 0. After a framing error the receiver waits for a 1."""
    events = []
    state = "idle"
    value = count = start = 0
    for _, cycle, bit, _ in samples:
        if state == "idle":
            if bit == 0:
                state, value, count, start = "data", 0, 0, cycle
        elif state == "data":
            value = (value << 1) | bit
            count += 1
            if count == 8:
                state = "stop"
        elif state == "stop":
            events.append(("B" if bit else "F", start, value))
            state = "idle" if bit else "wait"
        elif bit:
            state = "idle"
    return events


def predict_receiver(rises, waveform, receiver, index, seed, limit):
    samples = receiver_samples(rises, waveform, receiver, index, seed, limit)
    return {"line": receiver.line, "skew": receiver.skew, "samples": len(samples),
            "violations": sum(1 for sample in samples if sample[3]),
            "violated_cycles": [sample[1] for sample in samples if sample[3]][:64],
            "events": [list(event) for event in decode(samples)]}


def messages_of(events):
    """Messages in a stream of received bytes: (start cycle, data, crc good)."""
    out = []
    index = 0
    while index < len(events):
        kind, cycle, length = events[index]
        if kind != "B" or not 1 <= length <= MAX_BYTES or index + length + 1 >= len(events):
            index += 1
            continue
        body = events[index + 1:index + length + 2]
        if any(event[0] != "B" for event in body):
            index += 1
            continue
        data = [event[2] for event in body[:-1]]
        good = crc8([length] + data) == body[-1][2]
        out.append((cycle, data, good))
        # a bad CRC may come from a false length byte, so the search goes on at the next byte
        index += length + 2 if good else 1
    return out


def read_receiver_file(path):
    """Events and counts of the last pass from a receiver file of the testbench."""
    passes = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            fields = line.split()
            if not fields:
                continue
            if fields[0] == "P":
                passes.append({"events": [], "samples": None, "violations": None, "unknown": 0})
            elif not passes:
                raise ValueError(f"{path}:{number}: data before the first pass line")
            elif fields[0] in ("B", "F") and len(fields) == 3:
                passes[-1]["events"].append([fields[0], int(fields[1]), int(fields[2], 16)])
            elif fields[0] == "N" and len(fields) == 4:
                passes[-1]["samples"] = int(fields[1])
                passes[-1]["violations"] = int(fields[2])
                passes[-1]["unknown"] = int(fields[3])
            else:
                raise ValueError(f"{path}:{number}: cannot read '{line.strip()}'")
    if not passes or passes[-1]["samples"] is None:
        raise ValueError(f"{path}: no complete pass")
    return passes[-1]


def compare_receivers(expected, folder):
    """Receiver files of the testbench against the model; (ok, report lines)."""
    import os

    lines = []
    decoded = 0
    messages = 0
    for index, want in enumerate(expected["receivers"]):
        path = os.path.join(folder, f"rx{index}.txt")
        try:
            seen = read_receiver_file(path)
        except (OSError, ValueError) as error:
            lines.append(f"FAIL receiver {index}: {error}")
            continue
        name = f"receiver {index} (line {want['line']}, skew {want['skew']} ps)"
        if seen["unknown"]:
            lines.append(f"FAIL {name}: {seen['unknown']} samples of an unknown level")
        if (seen["samples"], seen["violations"]) != (want["samples"], want["violations"]):
            lines.append(f"FAIL {name}: {seen['samples']} samples with {seen['violations']} in the setup and "
                         f"hold window, predicted {want['samples']} with {want['violations']}"
                         + (f" (first at cycle {want['violated_cycles'][0]})" if want["violated_cycles"] else ""))
        events = [list(event) for event in want["events"]]
        if seen["events"] != events:
            first = next(i for i, (a, b) in enumerate(zip(seen["events"] + [None] * len(events),
                                                          events + [None] * len(seen["events"]))) if a != b)
            got = seen["events"][first] if first < len(seen["events"]) else None
            wanted = events[first] if first < len(events) else None
            lines.append(f"FAIL {name}: byte {first} of {len(events)}: expected {wanted}, seen {got}")
        decoded += len(seen["events"])
        found = [(cycle, data) for cycle, data, good in messages_of(seen["events"]) if good]
        for rule in expected.get("rules", []):
            if rule["receiver"] != index:
                continue
            for first, last, data in rule["messages"]:
                inside = [got for cycle, got in found if first <= cycle <= last]
                if inside != [data]:
                    lines.append(f"FAIL {name}: message sent in cycle {first} not received with a good CRC "
                                 f"(found {inside})")
                    break
            else:
                messages += len(rule["messages"])
    lines.append(f"FIGURE bcast_receivers {len(expected['receivers'])} receivers, {decoded} bytes, "
                 f"{messages} messages checked")
    return not any(line.startswith("FAIL") for line in lines), lines


# the broadcast unit

ADDR_CONTROL = 0x0070
ADDR_BUNCH = 0x0071
ADDR_LAUNCH = 0x0072
ADDR_MASK_LOW = 0x0073
ADDR_MASK_HIGH = 0x0074
ADDR_START = 0x0075
ADDR_STATUS = 0x0076
ADDR_SENT = 0x0077
ADDR_REFUSED = 0x0078
ADDR_DATA_BASE = 0x0080
DATA_WORDS = 16
ADDRESSES = frozenset(list(range(ADDR_CONTROL, ADDR_REFUSED + 1))
                      + list(range(ADDR_DATA_BASE, ADDR_DATA_BASE + DATA_WORDS)))
REFUSABLE = frozenset([ADDR_CONTROL, ADDR_BUNCH, ADDR_LAUNCH, ADDR_MASK_LOW, ADDR_MASK_HIGH, ADDR_START]
                      + list(range(ADDR_DATA_BASE, ADDR_DATA_BASE + DATA_WORDS)))
NAMES = {ADDR_CONTROL: "BCAST_CONTROL", ADDR_BUNCH: "BCAST_BUNCH", ADDR_LAUNCH: "BCAST_LAUNCH",
         ADDR_MASK_LOW: "BCAST_MASK_LOW", ADDR_MASK_HIGH: "BCAST_MASK_HIGH", ADDR_START: "BCAST_START",
         ADDR_STATUS: "BCAST_STATUS", ADDR_SENT: "BCAST_SENT", ADDR_REFUSED: "BCAST_REFUSED"}
NAMES.update({ADDR_DATA_BASE + k: f"BCAST_DATA{k}" for k in range(DATA_WORDS)})

REPLY_OK = 0x00
REPLY_BUSY = 0x02
REPLY_RANGE = 0x03

CONTROL_RESET = 0x0001
MODE_BUNCH = 0x1000
START_GO = 0x1
START_ABORT = 0x2
STATUS_BUSY = 0x1
STATUS_WAITING = 0x2
STATUS_ABORTED = 0x4
COUNTER_MAX = 0xFFFF

# a start may wait for its cycle at most this long after the earliest cycle
START_GAP = 3
IDLE_FRAMES = 10


def control_value(length, repeats=0, mode=0):
    return (length & 0x3F) | ((repeats & 0xF) << 8) | ((mode & 1) << 12)


def data_words(data):
    padded = list(data) + [0] * (2 * DATA_WORDS - len(data))
    return [(padded[2 * k] << 8) | padded[2 * k + 1] for k in range(DATA_WORDS)]


def bunch_prediction(bc0_cycles, orbit):
    """The count that bcnt_o, counting on from its value in cycle s - 2 without a BC0, shows in
    cycle s + 4, as a function of s."""
    def predict(first):
        index = bisect_right(bc0_cycles, first - 2) - 1
        base = bc0_cycles[index] if index >= 0 else 0
        return ((first + 4 - base) // FRAME_CYCLES) % orbit
    return predict


@dataclass
class Job:
    accepted: int
    earliest: int
    first: int
    sends: list
    mask: int
    message: list
    launch: int
    cut: int = None
    high: int = None

    @property
    def end(self):
        return self.sends[-1][1] if self.first is not None else None

    def busy(self, cycle):
        if cycle <= self.accepted or (self.cut is not None and cycle > self.cut):
            return False
        return self.end is None or cycle <= self.end

    def waiting(self, cycle):
        if not self.busy(cycle):
            return False
        return self.first is None or cycle < self.first

    def idle_point(self):
        return self.high if self.cut is not None else self.end + 1

    def counted(self):
        """Cycles e_k of the sends that complete."""
        if self.first is None:
            return []
        return [end for _, end in self.sends if self.cut is None or end <= self.cut]


class Broadcast:
    """The configuration broadcast as seen at its registers and lines. bunch(s) gives the count
    predicted for a first bit in cycle s, and core_resets holds the frame enables of the uplink core resets as the uplink applies them,
    which are taken before an access of the same or a later cycle."""

    def __init__(self, channels, orbit, bunch, core_resets=None, horizon=None):
        self.channels = channels
        self.full = (1 << channels) - 1
        self.orbit = orbit
        self.predicted = bunch
        self.core_resets = core_resets if core_resets is not None else []
        self.applied = 0
        self.horizon = horizon
        self.lines = Lines(channels)
        self.control = CONTROL_RESET
        self.bunch = 0
        self.launch = 0
        self.mask = 0
        self.data = [0] * DATA_WORDS
        self.jobs = []
        self.refused = []
        self.sent_clear = -1
        self.refused_clear = -1
        self.aborts = []
        self.log = []

    # settings

    @property
    def length(self):
        return self.control & 0x3F

    @property
    def repeats(self):
        return (self.control >> 8) & 0xF

    @property
    def mode(self):
        return (self.control >> 12) & 1

    def buffer(self):
        out = []
        for word in self.data:
            out += [word >> 8, word & 0xFF]
        return out[:self.length]

    # core resets

    def _catch_up(self, cycle):
        while self.applied < len(self.core_resets) and FRAME_CYCLES * self.core_resets[self.applied] <= cycle:
            self.core_reset(FRAME_CYCLES * self.core_resets[self.applied])
            self.applied += 1

    def core_reset(self, cycle, why="core reset"):
        """End the unit's work at cycle T: what remains after T is abandoned, the bit of cycle T is
        held to its end and the lines are high from the next launch cycle h."""
        job = self.jobs[-1] if self.jobs else None
        if job is None or not job.busy(cycle) or job.end == cycle:
            return
        job.cut = cycle
        job.high = cycle + 1 + (job.launch - cycle - 1) % FRAME_CYCLES
        self.lines.cut(job.high)
        self.aborts.append(cycle + 1)
        self.log.append((why, cycle, job.high))

    def finish(self, cycles):
        self._catch_up(cycles)

    # state

    def busy(self, cycle):
        return bool(self.jobs) and self.jobs[-1].busy(cycle)

    def status(self, cycle):
        value = 0
        if self.busy(cycle):
            value |= STATUS_BUSY
            if self.jobs[-1].waiting(cycle):
                value |= STATUS_WAITING
        aborted = [at for at in self.aborts if at <= cycle]
        started = [job.accepted + 1 for job in self.jobs if job.accepted + 1 <= cycle]
        if aborted and (not started or aborted[-1] > started[-1]):
            value |= STATUS_ABORTED
        return value

    def sent_cycles(self):
        return sorted(cycle for job in self.jobs for cycle in job.counted())

    @staticmethod
    def _count(events, clear, cycle):
        return min(COUNTER_MAX, sum(1 for event in events if clear < event < cycle))

    # slow control

    def read(self, address, cycle):
        self._catch_up(cycle)
        if address == ADDR_CONTROL:
            return self.control
        if address == ADDR_BUNCH:
            return self.bunch
        if address == ADDR_LAUNCH:
            return self.launch
        if address == ADDR_MASK_LOW:
            return self.mask & 0xFFFF
        if address == ADDR_MASK_HIGH:
            return self.mask >> 16
        if address == ADDR_START:
            return 0
        if address == ADDR_STATUS:
            return self.status(cycle)
        if address == ADDR_SENT:
            return self._count(self.sent_cycles(), self.sent_clear, cycle)
        if address == ADDR_REFUSED:
            return self._count(self.refused, self.refused_clear, cycle)
        if ADDR_DATA_BASE <= address < ADDR_DATA_BASE + DATA_WORDS:
            return self.data[address - ADDR_DATA_BASE]
        return None

    def write(self, address, data, cycle):
        """Reply status of a write whose access is in cycle."""
        self._catch_up(cycle)
        data &= 0xFFFF
        if address == ADDR_START and data & START_ABORT and self.busy(cycle):
            self.core_reset(cycle + 1, "abort")
            return REPLY_OK
        if address in REFUSABLE and self.busy(cycle):
            self.refused.append(cycle)
            self.log.append(("refused", cycle, address))
            return REPLY_BUSY
        if address == ADDR_BUNCH:
            if data & 0xFFF >= self.orbit:
                self.refused.append(cycle)
                self.log.append(("range", cycle, address))
                return REPLY_RANGE
            self.bunch = data & 0xFFF
        elif address == ADDR_CONTROL:
            length = min(max(data & 0x3F, 1), MAX_BYTES)
            self.control = length | (data & 0x1F00)
        elif address == ADDR_LAUNCH:
            self.launch = min(data & 0xF, FRAME_CYCLES - 1)
        elif address == ADDR_MASK_LOW:
            self.mask = ((self.mask & ~0xFFFF) | data) & self.full
        elif address == ADDR_MASK_HIGH:
            self.mask = ((self.mask & 0xFFFF) | (data << 16)) & self.full
        elif address == ADDR_START:
            if data & START_GO:
                self._start(cycle)
        elif address == ADDR_SENT:
            self.sent_clear = cycle
        elif address == ADDR_REFUSED:
            self.refused_clear = cycle
        elif ADDR_DATA_BASE <= address < ADDR_DATA_BASE + DATA_WORDS:
            self.data[address - ADDR_DATA_BASE] = data
        return REPLY_OK

    def _start(self, cycle):
        idle = self.jobs[-1].idle_point() if self.jobs else 0
        earliest = max(cycle + START_GAP, idle + IDLE_FRAMES * FRAME_CYCLES)
        first = earliest + (self.launch - earliest) % FRAME_CYCLES
        if self.mode:
            limit = self.horizon if self.horizon is not None else first + 2 * FRAME_CYCLES * (self.orbit + 1)
            while first < limit and self.predicted(first) != self.bunch:
                first += FRAME_CYCLES
            if first >= limit:
                first = None
        message = message_bytes(self.buffer())
        sends = []
        if first is not None:
            bits = [bit for value in message for bit in byte_bits(value)]
            span = FRAME_CYCLES * BYTE_BITS * len(message)
            for k in range(self.repeats + 1):
                begin = first + FRAME_CYCLES * BYTE_BITS * k * (len(message) + 1)
                sends.append((begin, begin + span - 1))
                self.lines.send(begin, self.mask, bits)
        job = Job(cycle, earliest, first, sends, self.mask, message, self.launch)
        self.jobs.append(job)
        self.log.append(("start", cycle, first))
        return job


def launch_cycle(bins):
    """L as software sets it from a held edge histogram: the edge cycle p is the one filled bin,
    or the earlier of two adjacent ones (8 for a split between 8 and 0), and L = (p + 5) mod 9."""
    filled = [p for p in range(FRAME_CYCLES) if bins[p]]
    if len(filled) == 1:
        p = filled[0]
    elif len(filled) == 2 and filled[1] - filled[0] == 1:
        p = filled[0]
    elif filled == [0, FRAME_CYCLES - 1]:
        p = FRAME_CYCLES - 1
    else:
        raise ValueError(f"no launch cycle fits the histogram {bins}")
    return (p + 5) % FRAME_CYCLES
