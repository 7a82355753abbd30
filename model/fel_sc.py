from collections import deque
from dataclasses import dataclass

import numpy as np

from fel_codes import crc8, up_scrambler
from fel_dl import FIELDS_LATENCY, Transmitter
from fel_fec import ENCODERS, FRAME_BYTES, FRAME_CYCLES, HEADERS, PAYLOAD_SIZES, STANDARD
from fel_clkmon import ADDRESSES as CLKMON_ADDRESSES
from fel_bcast import ADDRESSES as BCAST_ADDRESSES
from fel_prbs import EVENT_GUARD, DownlinkPrbsCheck

SC_LATENCY = 16
SC_EVENT_LATENCY = FIELDS_LATENCY + 1

START_TAG = 0xA
CMD_WRITE = 0x1
CMD_READ = 0x2
IDLE_WORD = 0x0000

MSG_REPLY = 0x01
MSG_STATUS = 0x02
REPLY_OK = 0x00
REPLY_BAD_ADDRESS = 0x01
QUEUE_DEPTH = 6

STATUS_INTERVAL_RESET = 1024
STATUS_INTERVAL_MIN = 64

ID_VALUE = 0x4B46
VERSION_VALUE = 0x0105

ADDR_ID = 0x0000
ADDR_VERSION = 0x0001
ADDR_BUILD = 0x0002
ADDR_CONTROL = 0x0004
ADDR_UP_MODE = 0x0005
ADDR_STATUS_INTERVAL = 0x0006
ADDR_DL_CONTROL = 0x0007
ADDR_SCHED_STATUS = 0x0008
ADDR_DL_STATUS = 0x0009
ADDR_SEU_STATUS = 0x000A
ADDR_UP_CODE = 0x000B
ADDR_UP_SWITCH = 0x000C
ADDR_SUPPRESS_KEEP = 0x000D
ADDR_COUNTER_BASE = 0x0010
ADDR_SEU_BASE = 0x0020
ADDR_CHECK_CONTROL = 0x0030
ADDR_CHECK_PATTERN_HI = 0x0031
ADDR_CHECK_PATTERN_LO = 0x0032
ADDR_CHECK_MASK = 0x0033
ADDR_CHECK_STATUS = 0x0034
ADDR_CHECK_COUNTER_BASE = 0x0038
ADDR_CHANNEL_BASE = 0x0100
CHANNEL_STRIDE = 16

COUNTERS = ["DL_CORRECTED", "DL_UNCORRECTABLE", "SC_CRC", "SC_ABORT", "SC_DUPLICATE",
            "SC_LOST", "SRAM_SBE", "SRAM_DED", "DL_PRBS", "WATCHDOG",
            "ALIGN_RESYNC0", "ALIGN_RESYNC1", "ALIGN_RESYNC2"]
SEU_UNITS = 15

CHECK_COUNTERS = ["CHECK_FRAMES", "CHECK_HEADER", "CHECK_CORRECTED", "CHECK_SYMBOLS",
                  "CHECK_UNCORRECTABLE", "CHECK_COMPARE", "CHECK_PRBS", "CHECK_LOCK_LOSS"]
CHECK_ADDRESSES = frozenset(list(range(ADDR_CHECK_CONTROL, ADDR_CHECK_STATUS + 1))
                            + list(range(ADDR_CHECK_COUNTER_BASE,
                                         ADDR_CHECK_COUNTER_BASE + len(CHECK_COUNTERS))))
CHECK_RANGE = range(ADDR_CHECK_CONTROL, ADDR_CHECK_COUNTER_BASE + len(CHECK_COUNTERS))

# CHECK_CONTROL bits
CHECK_ENABLE = 0x001
CHECK_LOOPBACK = 0x002
CHECK_INJECT_EVERY = 0x004
CHECK_PRBS = 0x008
CHECK_INJECT_ONCE = 0x100

# loopback source events, as written to loop.hex
LOOP_ON = 1
LOOP_OFF = 2
LOOP_ERROR = 3
LOOP_DROP = 4
LOOP_LATENCY_MAX = 20

CH_CONTROL = 0
CH_STATUS = 1
CH_BURST_ACTIVE = 2
CH_COUNT_ACTIVE = 3
CH_COUNT_SHADOW = 4
CH_BURST_SHADOW = 5
CH_OVERFLOWS = 6
CH_BAD_PACKETS = 7
CH_DROPPED = 8
CH_READ_POINTER = 9
CH_COMMIT_POINTER = 10
CH_SUPPRESSED = 11
CH_REGISTERS = 12


class UnmodelledRegister(Exception):
    pass


class AmbiguousRead(Exception):
    def __init__(self, message, cycle):
        super().__init__(message)
        self.cycle = cycle


# request words

def start_word(command, sequence):
    return (START_TAG << 12) | ((command & 0xF) << 8) | (sequence & 0xFF)


def check_word(start, address, data):
    payload = [start >> 8, start & 0xFF, address >> 8, address & 0xFF, data >> 8, data & 0xFF]
    return crc8(payload)


def request_words(command, sequence, address, data):
    start = start_word(command, sequence)
    return [start, address & 0xFFFF, data & 0xFFFF, check_word(start, address & 0xFFFF, data & 0xFFFF)]


def request_frames(words, scrambler_state=0, user=0, fc=0, idle_words=1):
    transmitter = Transmitter(scrambler_state)
    frames = [transmitter.frame(user, IDLE_WORD, fc) for _ in range(idle_words)]
    frames += [transmitter.frame(user, word, fc) for word in words]
    return frames, transmitter.scrambler.state


# priority messages

def reply_message(sequence, command, address, data, status):
    return bytes([MSG_REPLY, sequence & 0xFF, command & 0xFF, address >> 8, address & 0xFF,
                  data >> 8, data & 0xFF, status])


def status_message(sequence, frame, locked, alarm=False, code=0, pending=None, clock_alarm=False):
    flags = int(locked) | (int(alarm) << 1) | (code << 2) | (int(clock_alarm) << 5)
    switch = 0
    if pending is not None:
        flags |= (1 << 3) | (pending[0] << 4)
        switch = pending[1]
    return bytes([MSG_STATUS, sequence & 0xFF, (frame >> 8) & 0xFF, frame & 0xFF, flags,
                  switch >> 8, switch & 0xFF])


@dataclass
class Access:
    cycle: int
    sequence: int
    command: int
    address: int
    data: int
    duplicate: bool


class Agent:
    WAIT = 0
    READY = 1
    ADDRESS = 2
    DATA = 3
    CHECK = 4

    def __init__(self):
        self.state = self.WAIT
        self.last = None
        self.accesses = []
        self.events = {"SC_CRC": [], "SC_ABORT": [], "SC_DUPLICATE": []}
        self.words = []

    def frame(self, good, word, t_last):
        event_cycle = t_last + SC_EVENT_LATENCY
        if not good:
            if self.state in (self.ADDRESS, self.DATA, self.CHECK):
                self.events["SC_ABORT"].append(event_cycle)
            self.state = self.WAIT
            return
        if self.state == self.WAIT:
            if word == IDLE_WORD:
                self.state = self.READY
        elif self.state == self.READY:
            if word == IDLE_WORD:
                return
            if word >> 12 == START_TAG and (word >> 8) & 0xF in (CMD_WRITE, CMD_READ):
                self.words = [word]
                self.state = self.ADDRESS
            else:
                self.events["SC_ABORT"].append(event_cycle)
                self.state = self.WAIT
        elif self.state in (self.ADDRESS, self.DATA):
            self.words.append(word)
            self.state += 1
        else:
            start, address, data = self.words
            self.state = self.WAIT
            if word >> 8 or word != check_word(start, address, data):
                self.events["SC_CRC"].append(event_cycle)
                return
            key = (start & 0xFF, (start >> 8) & 0xF, address, data)
            duplicate = key == self.last
            access = t_last + SC_LATENCY
            if duplicate:
                self.events["SC_DUPLICATE"].append(access + 1)
            self.last = key
            self.accesses.append(Access(access, *key, duplicate))


class PriorityQueue:
    def __init__(self):
        self.entries = deque()
        self.lost_cycles = []
        self.lost = []
        self.peak = 0

    def push(self, cycle, message):
        if len(self.entries) >= QUEUE_DEPTH:
            self.lost_cycles.append(cycle)
            self.lost.append((cycle, message))
            return False
        self.entries.append((cycle, message))
        self.peak = max(self.peak, len(self.entries))
        return True

    def pop_available(self, cycle):
        if self.entries and self.entries[0][0] < cycle:
            return self.entries.popleft()[1]
        return None


# uplink check unit

class LoopSource:
    """up_loop_i as the testbench drives it: the words of up_data_o L cycles late, one cycle
    earlier after each word dropped since the source was turned on, XOR the error of the
    cycle, and zero while off or before the first delayed word."""

    def __init__(self, events=()):
        self.events = sorted(events, key=lambda event: event[0])
        self.next = 0
        self.on = False
        self.latency = 0
        self.dropped = 0

    def word(self, cycle, words):
        error = 0
        while self.next < len(self.events) and self.events[self.next][0] <= cycle:
            at, kind, argument = self.events[self.next]
            self.next += 1
            if at < cycle:
                raise ValueError(f"loopback event of cycle {at} reached in cycle {cycle}")
            if kind == LOOP_ON:
                if not 0 <= argument <= LOOP_LATENCY_MAX:
                    raise ValueError(f"loopback latency {argument}")
                self.on = True
                self.latency = argument
                self.dropped = 0
            elif kind == LOOP_OFF:
                self.on = False
            elif kind == LOOP_ERROR:
                error ^= argument & 0xFFFFFFFF
            elif kind == LOOP_DROP:
                self.dropped += 1
            else:
                raise ValueError(f"loopback event kind {kind}")
        if not self.on:
            return 0
        index = cycle - self.latency + self.dropped
        if index > cycle:
            raise ValueError(f"a dropped word in cycle {cycle} needs a word not yet sent")
        if index < 0:
            return 0
        return words[index] ^ error


class CheckTap:
    """Feeds the check unit, in cycle order, with up_data_o and up_frame_o as the encoder
    sends them, the payloads and codes of the frame builder, and up_loop_i."""

    def __init__(self, unit, uplink, loop):
        self.unit = unit
        self.uplink = uplink
        self.loop = loop
        self.cycle = 0
        self.scrambler = up_scrambler()
        self.frame = [0] * FRAME_CYCLES
        self.words = []
        self.loop_words = []

    def _encode(self, payload, code):
        size = PAYLOAD_SIZES[code]
        if len(payload) != size:
            raise ValueError(f"a payload of {len(payload)} bytes in a {size}-byte code")
        value = self.scrambler.run(int.from_bytes(payload, "big"), 8 * size)
        data = np.frombuffer(value.to_bytes(size, "big"), dtype=np.uint8)
        frame = np.zeros(FRAME_BYTES, dtype=np.uint8)
        frame[0], frame[1] = HEADERS[code]
        for column, symbols in ((2, data[0::2]), (3, data[1::2])):
            frame[column::2] = np.concatenate([symbols, ENCODERS[code].parity(symbols)])
        return [int.from_bytes(frame[4 * word:4 * word + 4].tobytes(), "big") for word in range(FRAME_CYCLES)]

    def advance(self, last):
        uplink = self.uplink
        while self.cycle <= last:
            cycle = self.cycle
            start = cycle >= FRAME_CYCLES and cycle % FRAME_CYCLES == 0
            if start:
                # frame m carries payload m - 1 and takes payload m into the encoder
                frame = cycle // FRAME_CYCLES - 1
                if frame == 0:
                    self.frame = self._encode(bytes(PAYLOAD_SIZES[STANDARD]), STANDARD)
                else:
                    self.frame = self._encode(uplink.payloads[frame - 1], uplink.codes.payload_codes[frame - 1])
                if frame < len(uplink.payloads):
                    self.unit.payload(frame, uplink.payloads[frame], uplink.codes.payload_codes[frame])
            word = self.frame[cycle % FRAME_CYCLES] if cycle >= FRAME_CYCLES else 0
            self.words.append(word)
            self.unit.up_word(cycle, word, start)
            loop_word = self.loop.word(cycle, self.words)
            self.loop_words.append(loop_word)
            self.unit.loop_word(cycle, loop_word)
            self.cycle += 1


# events are kept as the cycle they count in, so a read shows those before its own
# cycle and a clear loses the one in its own cycle
def _count(events, clear, cycle):
    return min(0xFFFF, sum(1 for event in events if clear < event < cycle))


class RegisterFile:
    # reads of registers whose value the model cannot predict raise

    def __init__(self, channels, region_bytes, uplink, timeline, agent, receiver_periods):
        self.channels = channels
        self.region_bytes = region_bytes
        self.uplink = uplink
        self.timeline = timeline
        self.agent = agent
        self.periods = receiver_periods
        self.up_mode = 0
        self.up_code = 0
        self.status_interval = STATUS_INTERVAL_RESET
        self.dl_control = 0
        self.dl_writes = []
        self.prbs_check = None
        self.clears = {name: -1 for name in COUNTERS}
        self.last_reply = None
        self.monitor = None
        self.seu_clears = [-1] * SEU_UNITS
        self.check_tap = None
        self.clock_monitor = None
        self.bcast = None
        self.write_status = REPLY_OK

    def _check(self, cycle):
        if self.check_tap is None:
            raise UnmodelledRegister("check register access without the check unit model")
        self.check_tap.advance(cycle - 1)
        return self.check_tap.unit

    def _clock_monitor(self):
        if self.clock_monitor is None:
            raise UnmodelledRegister("clock-phase monitor access without its model")
        return self.clock_monitor

    def _bcast(self):
        if self.bcast is None:
            raise UnmodelledRegister("broadcast access without its model")
        return self.bcast

    def _counter_events(self, name):
        if name == "DL_CORRECTED":
            return self.timeline.corrected_cycles
        if name == "DL_UNCORRECTABLE":
            return self.timeline.uncorrectable_cycles
        if name in self.agent.events:
            return self.agent.events[name]
        if name == "SC_LOST":
            return self.uplink.queue.lost_cycles
        if name == "WATCHDOG":
            return self.uplink.watchdog_cycles
        if name.startswith("ALIGN_RESYNC") and self._upsets():
            raise UnmodelledRegister(f"{name} under upsets")
        return []

    def _counter(self, name, cycle):
        clear = self.clears[name]
        if name in ("SRAM_SBE", "SRAM_DED"):
            return min(0xFFFF, self.uplink.bank_count(name == "SRAM_DED", cycle, clear))
        if name == "DL_PRBS":
            if self.prbs_check is None:
                self.prbs_check = DownlinkPrbsCheck(self.timeline.frames)
            events = self.prbs_check.events(self.dl_writes, cycle)
            if any(abs(event - cycle) <= EVENT_GUARD or abs(event - clear) <= EVENT_GUARD
                   for event in events):
                raise AmbiguousRead("DL_PRBS event near the read or clear", cycle)
            return _count(events, clear, cycle)
        return _count(self._counter_events(name), clear, cycle)

    def _dl_status(self, cycle):
        states = set()
        for probe in range(cycle - 4, cycle + 5):
            locked, offset = self.timeline.locked_internal(probe, self.periods)
            states.add((locked, offset))
            states.add((self.timeline.locked(probe), offset if locked else None))
        if len(states) != 1:
            raise AmbiguousRead("DL_STATUS read near a lock change", cycle)
        locked, offset = states.pop()
        if not locked:
            raise AmbiguousRead("DL_STATUS offset while unlocked", cycle)
        return 1 | (offset << 1)

    def read(self, address, cycle):
        if address == ADDR_ID:
            return ID_VALUE
        if address == ADDR_VERSION:
            return VERSION_VALUE
        if address == ADDR_BUILD:
            return self.channels | ((self.region_bytes.bit_length() - 1) << 8)
        if address == ADDR_CONTROL:
            return 0
        if address == ADDR_UP_MODE:
            return self.up_mode
        if address == ADDR_STATUS_INTERVAL:
            return self.status_interval
        if address == ADDR_DL_CONTROL:
            return self.dl_control
        if address == ADDR_SCHED_STATUS:
            return self.uplink.sched_status(cycle)
        if address == ADDR_DL_STATUS:
            return self._dl_status(cycle)
        if address == ADDR_SEU_STATUS:
            return self._seu_status(cycle)
        if address == ADDR_UP_CODE:
            return self.up_code | self.uplink.codes.register(cycle)
        if address == ADDR_UP_SWITCH:
            return self.uplink.codes.switch_register(cycle)
        if address == ADDR_SUPPRESS_KEEP:
            return self.uplink.suppress_keep
        if ADDR_COUNTER_BASE <= address < ADDR_COUNTER_BASE + len(COUNTERS):
            return self._counter(COUNTERS[address - ADDR_COUNTER_BASE], cycle)
        if ADDR_SEU_BASE <= address < ADDR_SEU_BASE + SEU_UNITS:
            if self.monitor is None:
                return 0
            unit = address - ADDR_SEU_BASE
            return self.monitor.count(unit, self.seu_clears[unit], cycle)
        if address in CHECK_ADDRESSES:
            return self._check(cycle).read(address, cycle)
        if address in CLKMON_ADDRESSES:
            return self._clock_monitor().read(address, cycle)
        if address in BCAST_ADDRESSES:
            return self._bcast().read(address, cycle)
        channel, offset = self._channel(address)
        if channel is not None:
            return self.uplink.channel_register(channel, offset, cycle)
        return None

    def write(self, address, data, cycle):
        if address == ADDR_CONTROL:
            if data & 1:
                self.uplink.request_core_reset(cycle + 1)
            if data & 2:
                self.uplink.request_priority_reset(cycle + 1)
            if data & 4 and self.monitor is not None:
                self.monitor.clear(cycle)
            return True
        if address == ADDR_UP_MODE:
            self.up_mode = data & 3
            self.uplink.write_up_mode(data, cycle)
            return True
        if address == ADDR_UP_CODE:
            self.up_code = data & 1
            self.uplink.codes.write(data, cycle)
            return True
        if address == ADDR_STATUS_INTERVAL:
            self.status_interval = max(STATUS_INTERVAL_MIN, data)
            self.uplink.write_status_interval(self.status_interval, cycle)
            return True
        if address == ADDR_DL_CONTROL:
            self.dl_control = data & 1
            self.dl_writes.append((cycle, data & 1))
            return True
        if address == ADDR_SUPPRESS_KEEP:
            self.uplink.write_suppress_keep(data, cycle)
            return True
        if address in (ADDR_ID, ADDR_VERSION, ADDR_BUILD, ADDR_SCHED_STATUS, ADDR_DL_STATUS,
                       ADDR_SEU_STATUS, ADDR_UP_SWITCH):
            return True
        if ADDR_COUNTER_BASE <= address < ADDR_COUNTER_BASE + len(COUNTERS):
            self.clears[COUNTERS[address - ADDR_COUNTER_BASE]] = cycle
            return True
        if ADDR_SEU_BASE <= address < ADDR_SEU_BASE + SEU_UNITS:
            self.seu_clears[address - ADDR_SEU_BASE] = cycle
            return True
        if address == ADDR_CHECK_STATUS:
            return True
        if address in CHECK_ADDRESSES:
            self._check(cycle).write(address, data, cycle)
            return True
        if address in CLKMON_ADDRESSES:
            return self._clock_monitor().write(address, data, cycle)
        if address in BCAST_ADDRESSES:
            self.write_status = self._bcast().write(address, data, cycle)
            return True
        channel, offset = self._channel(address)
        if channel is not None:
            self.uplink.write_channel_register(channel, offset, data, cycle)
            return True
        return False

    def _upsets(self):
        return self.monitor is not None and bool(self.monitor.upsets)

    def _seu_status(self, cycle):
        return int(self.monitor.alarm(cycle)) if self.monitor is not None else 0

    def _channel(self, address):
        if address < ADDR_CHANNEL_BASE:
            return None, None
        channel, offset = divmod(address - ADDR_CHANNEL_BASE, CHANNEL_STRIDE)
        if channel >= self.channels or offset >= CH_REGISTERS:
            return None, None
        return channel, offset

    def access(self, access):
        if access.duplicate:
            return self.last_reply
        self.write_status = REPLY_OK
        if access.command == CMD_WRITE:
            present = self.write(access.address, access.data, access.cycle)
            data = access.data
        else:
            value = self.read(access.address, access.cycle)
            present = value is not None
            data = value if present else 0
        status = self.write_status if present else REPLY_BAD_ADDRESS
        self.last_reply = reply_message(access.sequence, access.command, access.address, data, status)
        return self.last_reply
