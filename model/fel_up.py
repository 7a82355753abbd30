from collections import deque

import numpy as np

from fel_codes import CRC16_INIT, CRC16_TABLE, UP_RS, crc8, up_scrambler
from fel_fec import PAYLOAD_SIZES, STANDARD, CodeSchedule
from fel_prbs import Prbs31
from fel_sc import (CH_BAD_PACKETS, CH_BURST_ACTIVE, CH_BURST_SHADOW, CH_COMMIT_POINTER,
                    CH_CONTROL, CH_COUNT_ACTIVE, CH_COUNT_SHADOW, CH_DROPPED, CH_OVERFLOWS,
                    CH_READ_POINTER, CH_STATUS, CH_SUPPRESSED, STATUS_INTERVAL_RESET, AmbiguousRead,
                    PriorityQueue, UnmodelledRegister, status_message)

FRAME_CYCLES = 9
PAYLOAD_BYTES = 26
UP_HEADER = (0xF6, 0x28)
COMMIT_CYCLES = 4
STAGE_FRAMES = 5
RING_WORDS = 64
QUEUE_ENTRIES = 8
GRANT_WORDS = 17
BACKLOG_LIMIT = 16
MAX_BURST = 128
SKIP_SEED = 0xA5
FLAG_PERIOD = 8
KEEP_MASK = 0x3
CONTROL_SUPPRESS = 0x4

KIND_IDLE = 0
KIND_DATA = 1
KIND_MARKER = 2
KIND_PRIORITY = 3
CHANNEL_BYTES = 4

MARK_CLEARED = 0x00
MARK_DED = 0x01
MARK_CHANNEL_RESET = 0x02
MARK_CORE_RESET = 0x03
MARK_RING = 0x04

# testbench action kind of a ring-word flip, as written to act.hex
ACT_RING = 2
STAGE_UNIT = 3
CODE_BITS = 72
WORD_DATA_BITS = 64
READ_START = 5

HUNT = 0
SYNC = 1
RECEIVE = 2
DROP = 3

READ_GUARD = 6
IDLE_RECORD = bytes([0x00, 0x00, 0xD7])

MODE_RECORDS = 0
MODE_PRBS = 1
MODE_LOOPBACK = 2
LOOPBACK_BYTES = 6

# the payload of enable n loops back frames with t_last up to 9n - 2
LOOPBACK_LEAD = 2

# frames without a record boundary that make a watchdog event
WATCHDOG_FRAMES = 16

SAVED_SHOWN = 1
SAVED_RESUMED = 2
SCHED_ACTIVE_VALID = 1 << 5
SCHED_SAVED_VALID = 1 << 13
SCHED_PRIORITY_PENDING = 1 << 14

# a scrub pass is assumed to take at most this many cycles per bank word, which
# the specification does not bound
SCRUB_CYCLES_PER_WORD = 4
BANK_GUARD = 20


class ModelError(Exception):
    pass


def skip_step(value):
    feedback = ((value >> 7) ^ (value >> 5) ^ (value >> 4) ^ (value >> 3)) & 1
    return ((value << 1) & 0xFF) | feedback


def record_header(kind, channel, length, offset=None):
    header = [(kind << 6) | ((offset is not None) << 5) | channel, length]
    if offset is not None:
        header.append(offset)
    header.append(crc8(header))
    return bytes(header)


def marker_record(channel, reason, dropped):
    dropped &= 0xFFFF
    return record_header(KIND_MARKER, channel, 3) + bytes([reason, dropped >> 8, dropped & 0xFF])


def priority_record(message):
    return record_header(KIND_PRIORITY, 0, len(message)) + message


def follow_packets(payload, packet_left):
    position = packet_left
    while position < len(payload):
        position += payload[position] + 1
    return position - len(payload)


class Record:
    __slots__ = ("data", "kind", "header", "position", "burst", "last", "channel")

    def __init__(self, data, kind, header, channel=0, burst=None, last=False):
        self.data = data
        self.kind = kind
        self.header = header
        self.position = 0
        self.burst = burst
        self.last = last
        self.channel = channel


def burst_words(start, length):
    return (start % 8 + length + 7) // 8


class Burst:
    __slots__ = ("channel", "grant", "start", "length", "commit", "payload", "words", "entry",
                 "first_word", "ready", "records", "free_at", "packet_left")

    def __init__(self, channel, grant, start, length, commit, payload, entry=0, first_word=0):
        self.channel = channel
        self.grant = grant
        self.start = start
        self.length = length
        self.commit = commit
        self.payload = payload
        self.words = burst_words(start, length)
        self.entry = entry
        self.first_word = first_word
        self.ready = False
        self.records = []
        self.free_at = None
        self.packet_left = 0


class Channel:
    def __init__(self, index, region_bytes, cycles, data):
        self.index = index
        self.region = bytearray(region_bytes)
        self.word_store = [-1] * (region_bytes // 8)
        self.cycles = cycles
        self.data = data
        self.cursor = 0
        self.enabled = True
        self.suppress = False
        self.suppress_writes = []
        self.burst_shadow = MAX_BURST
        self.count_shadow = 1
        self.burst_active = MAX_BURST
        self.count_active = 1
        self.overflow = False
        self.overflow_events = []
        self.bad_events = []
        self.drop_events = []
        self.suppress_events = []
        self.clears = {CH_OVERFLOWS: -1, CH_BAD_PACKETS: -1, CH_DROPPED: -1, CH_SUPPRESSED: -1}
        self.changes = {}
        self.discard_after = None
        self.reset_cycle = None
        self.committed_packets = 0
        self.commit_cycles = []
        self.packets = []
        self.reset_ingest()
        self.reset_context()

    def reset_ingest(self):
        self.state = HUNT
        self.skip = 0
        self.hunted = True
        self.skip_register = SKIP_SEED
        self.write = 0
        self.commit = 0
        self.left = 0
        self.crc = CRC16_INIT
        self.crc_received = 0
        self.crc_count = 0
        self.length_cycle = None
        self.commits = deque()
        self.discard_after = None

    def reset_context(self):
        self.visible = 0
        self.read = 0
        self.read_before = 0
        self.pending = False
        self.request = False
        self.staging = None
        self.reset_pending = False
        self.reset_cycle = None
        self.packet_left = 0
        self.since_flag = FLAG_PERIOD - 1
        self.bursts_left = 0
        self.flag_due = False


class BankEpisode:
    __slots__ = ("word", "cycle", "bits", "channel", "written", "consumed", "read", "end")

    def __init__(self, word, cycle, channel, written, consumed):
        self.word = word
        self.cycle = cycle
        self.bits = set()
        self.channel = channel
        self.written = written
        self.consumed = consumed
        self.read = False
        self.end = None


class RingFlips:
    """Flipped bits of staging ring words, and what the reads of held records find."""

    def __init__(self, actions=()):
        self.flips = {}
        for cycle, kind, index, bit in actions:
            if kind != ACT_RING:
                continue
            if not 0 <= index < RING_WORDS or not 0 <= bit < CODE_BITS:
                raise ModelError(f"ring flip of word {index} bit {bit}")
            self.flips.setdefault(index, []).append((cycle, bit))
        self.released = None
        self.releases = {}
        self.ends = {}
        self.windows = {}
        self.pending = set()
        self.damaged = []
        self.errors = []

    def seen(self, index, requested, written, first, last):
        # flips before the first request are overwritten, and a flip that may fall on
        # either side of the write or of the read is refused
        bits = set()
        for cycle, bit in self.flips.get(index, ()):
            if cycle < requested or cycle > last:
                continue
            if cycle < written or cycle >= first:
                raise ModelError(f"ring word {index} flipped in cycle {cycle}, near its write or its read")
            bits ^= {bit}
        return bits


class Uplink:
    ring = None

    def __init__(self, channels, region_bytes, stimulus, accesses, timeline, flips=()):
        self.channels = channels
        self.region_bytes = region_bytes
        self.region_words = region_bytes // 8
        self.channel_states = [Channel(c, region_bytes, *stimulus[c]) for c in range(channels)]
        self.accesses = sorted(accesses, key=lambda access: access.cycle)
        self.timeline = timeline
        self.flips = sorted(flips)
        self.corrupted = {}
        self.word_poison = None
        self.queue = PriorityQueue()
        self.registers = None
        self.held = deque()
        self.ready = deque()
        self.next_entry = 0
        self.next_word = 0
        self.backlog = 0
        self.current = None
        self.active = None
        self.round_robin = 0
        self.priority_cycle = None
        self.priority_pending = False
        self.core_cycle = None
        self.core_markers = deque()
        self.channel_markers = {}
        self.last_enable = 0
        self.status_timer = 0
        self.status_sequence = 0
        self.status_interval = STATUS_INTERVAL_RESET
        self.status_write = None
        self.monitor = None
        self.clock_monitor = None
        self.statuses = []
        self.payloads = []
        self.frame_bytes = []
        self.grants = []
        self.allocations = []
        self.records = []
        self.preemptions = 0
        self.spanning_preemptions = 0
        self.fill_bursts = 0
        self.channel_resets = []
        self.core_resets = []
        self.core_reset_found = []
        self.cleared_markers = []
        self.priority_resets = []
        self.ded_cuts = []
        self.access_log = []
        self.replies = []
        self.up_mode = MODE_RECORDS
        self.mode_writes = []
        self.payload_modes = []
        self.prbs = None
        self.codes = CodeSchedule()
        self.payload_bytes = PAYLOAD_BYTES
        self.saved = None
        self.sched_last = None
        self.sched_notes = []
        self.episodes = {}
        self.bank_log = []
        self.boundaries = []
        self.sched_trace = []
        self.data_records = []
        self.forced_flags = []
        self.suppress_keep = 0
        self.keep_writes = []
        self.record_starts = []
        self.holds = []
        self.watchdog_count = 0
        self.watchdog_events = []
        self.watchdog_cycles = []

    # register side

    def _touch(self, channel, name, cycle):
        channel.changes[name] = cycle

    def _guard(self, channel, names, cycle):
        for name in names:
            last = channel.changes.get(name)
            if last is not None and 0 <= cycle - last < READ_GUARD:
                raise AmbiguousRead(f"channel {channel.index} {name} changed in cycle {last}", cycle)

    def _counter(self, channel, offset, cycle):
        events = {CH_OVERFLOWS: channel.overflow_events, CH_BAD_PACKETS: channel.bad_events,
                  CH_DROPPED: channel.drop_events, CH_SUPPRESSED: channel.suppress_events}[offset]
        if any(cycle - READ_GUARD < event <= cycle for event in events):
            raise AmbiguousRead(f"channel {channel.index} counter event near the read", cycle)
        clear = channel.clears[offset]
        return min(0xFFFF, sum(1 for event in events if clear < event <= cycle))

    def channel_register(self, index, offset, cycle):
        channel = self.channel_states[index]
        if offset == CH_CONTROL:
            return int(channel.enabled) | (CONTROL_SUPPRESS if channel.suppress else 0)
        if offset == CH_STATUS:
            self._guard(channel, ("status", "reset"), cycle)
            return (int(channel.pending) | (int(channel.overflow) << 1)
                    | (int(self.active == index) << 2) | (int(channel.reset_pending) << 3))
        if offset == CH_BURST_ACTIVE:
            self._guard(channel, ("active",), cycle)
            return channel.burst_active
        if offset == CH_COUNT_ACTIVE:
            self._guard(channel, ("active",), cycle)
            return channel.count_active
        if offset == CH_COUNT_SHADOW:
            return channel.count_shadow
        if offset == CH_BURST_SHADOW:
            return channel.burst_shadow
        if offset in (CH_OVERFLOWS, CH_BAD_PACKETS, CH_DROPPED, CH_SUPPRESSED):
            return self._counter(channel, offset, cycle)
        if offset == CH_READ_POINTER:
            self._guard(channel, ("read",), cycle)
            return channel.read & 0xFFFF
        if offset == CH_COMMIT_POINTER:
            self._guard(channel, ("commit", "visible"), cycle)
            if channel.commit != channel.visible:
                raise AmbiguousRead(f"channel {index} commit not yet visible", cycle)
            return channel.commit & 0xFFFF
        raise ModelError(f"channel register offset {offset}")

    def write_channel_register(self, index, offset, data, cycle):
        channel = self.channel_states[index]
        if offset == CH_CONTROL:
            channel.enabled = bool(data & 1)
            channel.suppress = bool(data & CONTROL_SUPPRESS)
            channel.suppress_writes.append((cycle, channel.suppress))
            self._touch(channel, "status", cycle)
            if data & 2:
                self.request_channel_reset(index, cycle + 1)
        elif offset == CH_STATUS:
            if data & 2 and not (channel.overflow_events and channel.overflow_events[-1] == cycle):
                channel.overflow = False
                self._touch(channel, "status", cycle)
        elif offset == CH_COUNT_SHADOW:
            channel.count_shadow = (data & 0xFF) or 1
        elif offset == CH_BURST_SHADOW:
            channel.burst_shadow = min(MAX_BURST, data & 0xFF) or 1
        elif offset in (CH_OVERFLOWS, CH_BAD_PACKETS, CH_DROPPED, CH_SUPPRESSED):
            channel.clears[offset] = cycle

    def request_channel_reset(self, index, cycle):
        channel = self.channel_states[index]
        if channel.reset_cycle is None:
            channel.reset_cycle = cycle
            self._touch(channel, "reset", cycle)
        if channel.discard_after is None:
            channel.discard_after = cycle

    def request_core_reset(self, cycle):
        if self.core_cycle is None:
            self.core_cycle = cycle
        for channel in self.channel_states:
            if channel.discard_after is None:
                channel.discard_after = cycle

    def request_priority_reset(self, cycle):
        if self.priority_cycle is None:
            self.priority_cycle = cycle

    def write_suppress_keep(self, value, cycle):
        self.suppress_keep = value & KEEP_MASK
        self.keep_writes.append((cycle, self.suppress_keep))

    def write_status_interval(self, value, cycle):
        self.status_write = (cycle, value)

    def write_up_code(self, value, cycle):
        self.codes.write(value, cycle)

    def write_up_mode(self, value, cycle):
        mode = value & 3
        self.mode_writes.append((cycle, MODE_RECORDS if mode == 3 else mode))

    def sched_status(self, cycle):
        for start, span in self.sched_notes:
            if start <= cycle < start + span:
                raise AmbiguousRead("SCHED_STATUS changed near the read", cycle)
        if self.active is None:
            raise UnmodelledRegister("SCHED_STATUS active channel without an active transfer")
        value = self.active | SCHED_ACTIVE_VALID
        if self.saved is not None:
            state, channel = self.saved
            if state != SAVED_SHOWN:
                raise UnmodelledRegister("SCHED_STATUS saved channel after the saved record resumed")
            value |= (channel << 8) | SCHED_SAVED_VALID
        if self.priority_pending:
            value |= SCHED_PRIORITY_PENDING
        return value

    # bank error counters

    def _scrub_bound(self):
        return SCRUB_CYCLES_PER_WORD * self.channels * self.region_words

    def _quiet(self, episode, until):
        channel = self.channel_states[episode.channel]
        if max(channel.word_store) > episode.cycle:
            return False
        resets = [FRAME_CYCLES * n for n, index, _ in self.channel_resets if index == episode.channel]
        resets += [FRAME_CYCLES * n for n in self.core_resets]
        return not any(episode.cycle < cycle <= until for cycle in resets)

    def bank_count(self, double, cycle, clear):
        total = 0
        for episode in self.bank_log:
            if episode.cycle > cycle or not episode.written:
                continue
            if len(episode.bits) > 2:
                raise UnmodelledRegister("bank word with more than two flipped bits")
            if (len(episode.bits) == 2) != double:
                continue
            if episode.end is not None and episode.end + BANK_GUARD <= clear:
                continue

            # a single error in a word that is never read or written again is found once by the scrubber
            scrubbed = episode.cycle + self._scrub_bound()
            once = (not double and episode.consumed and not episode.read
                    and self._quiet(episode, max(cycle, episode.end or 0)))
            if once and scrubbed + BANK_GUARD <= clear:
                continue
            if once and clear + BANK_GUARD <= episode.cycle and scrubbed <= cycle:
                total += 1
                continue
            raise UnmodelledRegister(f"bank word {episode.word} flipped in cycle {episode.cycle} "
                                     "is counted a number of times that depends on the scrubber")
        return total

    # ingest

    def _ingest(self, channel, until):
        if self.word_poison is not None:
            self.word_poison.catch_up(channel, until)
        self._ingest_bytes(channel, until)

    def _ingest_bytes(self, channel, until):
        cycles = channel.cycles
        cursor = channel.cursor
        end = len(cycles)
        if cursor >= end or cycles[cursor] > until:
            return
        data = channel.data
        region = channel.region
        region_bytes = self.region_bytes
        last_enable = self.last_enable
        corrupted = self.corrupted
        while cursor < end and cycles[cursor] <= until:
            cycle = cycles[cursor]
            byte = data[cursor]
            cursor += 1
            if channel.discard_after is not None and cycle > channel.discard_after:
                continue
            state = channel.state
            if state == RECEIVE:
                if channel.left:
                    index = channel.write % region_bytes
                    region[index] = byte
                    channel.word_store[index >> 3] = cycle
                    if corrupted:
                        self._overwrite(channel, index >> 3, cycle)
                    channel.write += 1
                    channel.crc = ((channel.crc << 8) & 0xFFFF) ^ CRC16_TABLE[(channel.crc >> 8) ^ byte]
                    channel.left -= 1
                else:
                    channel.crc_received = (channel.crc_received << 8) | byte
                    channel.crc_count += 1
                    if channel.crc_count == 2:
                        self._packet_end(channel, cycle)
            elif state == SYNC:
                if byte:
                    read = channel.read if cycle - 2 >= last_enable else channel.read_before
                    if byte + 1 <= region_bytes - (channel.write - read):
                        index = channel.write % region_bytes
                        region[index] = byte
                        channel.word_store[index >> 3] = cycle
                        if corrupted:
                            self._overwrite(channel, index >> 3, cycle)
                        channel.write += 1
                        channel.crc = CRC16_TABLE[(CRC16_INIT >> 8) ^ byte] ^ ((CRC16_INIT << 8) & 0xFFFF)
                        channel.left = byte
                        channel.crc_received = 0
                        channel.crc_count = 0
                        channel.length_cycle = cycle
                        channel.state = RECEIVE
                    else:
                        channel.left = byte + 2
                        channel.state = DROP
                        channel.drop_events.append(cycle + 1)
            elif state == HUNT:
                if byte == 0:
                    if channel.skip:
                        channel.skip -= 1
                    else:
                        channel.state = SYNC
            else:
                channel.left -= 1
                if channel.left == 0:
                    channel.state = SYNC
        channel.cursor = cursor

    def _latched(self, channel):
        # the pair of the length byte's cycle, whose writes are all applied by the packet's end
        enable = False
        keep = 0
        for written, value in reversed(channel.suppress_writes):
            if written <= channel.length_cycle:
                enable = value
                break
        for written, value in reversed(self.keep_writes):
            if written <= channel.length_cycle:
                keep = value
                break
        return enable, keep

    def _suppressed(self, channel):
        enable, keep = self._latched(channel)
        length = channel.write - channel.commit - 1
        if not enable or length <= keep:
            return None
        region = channel.region
        first = channel.commit + 1 + keep
        if any(region[index % self.region_bytes] for index in range(first, channel.write)):
            return None
        return keep

    def _packet_end(self, channel, cycle):
        keep = None
        if channel.crc_received == channel.crc:
            keep = self._suppressed(channel)
        if self.word_poison is not None:
            state = self.word_poison.channels.get(channel.index)
            if keep is not None and state is not None and (state.rollback or state.open_from is not None):
                raise ModelError(f"zero suppression in cycle {cycle} on channel {channel.index}, "
                                 "whose ingest words were poisoned")
            self.word_poison.packet_end(channel, cycle)
        if keep is not None:
            channel.suppress_events.append(cycle + 1)
            channel.write = channel.commit
            if keep == 0:
                channel.hunted = False
                channel.state = SYNC
                return

            # the shortened packet is written from the commit pointer in the same cycle
            index = channel.commit % self.region_bytes
            channel.region[index] = keep
            channel.word_store[index >> 3] = cycle
            if self.corrupted:
                self._overwrite(channel, index >> 3, cycle)
            channel.write = channel.commit + keep + 1
        if channel.crc_received == channel.crc:
            packet = bytes(channel.region[(channel.commit + index) % self.region_bytes]
                           for index in range(channel.write - channel.commit))
            channel.packets.append(packet)
            channel.commit = channel.write
            channel.commits.append((cycle, channel.commit))
            channel.hunted = False
            channel.state = SYNC
            channel.committed_packets += 1
            channel.commit_cycles.append(cycle)
            self._touch(channel, "commit", cycle)
        else:
            channel.write = channel.commit
            channel.bad_events.append(cycle + 1)
            if channel.hunted:
                channel.skip_register = skip_step(channel.skip_register)
                channel.skip = channel.skip_register & 7
            else:
                channel.skip = 0
            channel.hunted = True
            channel.state = HUNT

    def _overwrite(self, channel, word, cycle):
        flat = channel.index * self.region_words + word
        if flat in self.corrupted and self.corrupted[flat][0] < cycle:
            del self.corrupted[flat]
            episode = self.episodes.pop(flat, None)
            if episode is not None:
                episode.end = cycle

    def _consumed(self, channel, offset):
        # the word's last store is whole and below the word of the read pointer
        words = self.region_words
        open_word = channel.write // 8
        if offset == open_word % words:
            return False
        latest = open_word - 1 - (open_word - 1 - offset) % words
        return latest < channel.read // 8

    def _flip(self, cycle, word, bit):
        entry = self.corrupted.get(word)
        episode = self.episodes.get(word)
        if entry is not None and entry[0] != cycle and episode is not None:
            settled = (len(episode.bits) == 1 and episode.consumed and not episode.read
                       and cycle >= episode.cycle + self._scrub_bound() and self._quiet(episode, cycle))
            if settled or not episode.written:
                del self.corrupted[word]
                del self.episodes[word]
                episode.end = cycle
        entry = self.corrupted.setdefault(word, [cycle, set()])
        if entry[0] != cycle:
            raise ModelError("bits of one bank word flipped in different cycles depend on scrub timing")
        entry[1].add(bit)
        index, offset = divmod(word, self.region_words)
        if index < self.channels:
            channel = self.channel_states[index]
            stored = channel.word_store[offset]
            if stored > cycle - 100:
                raise ModelError(f"flip of word {word} in cycle {cycle} too close to its write")
            if word not in self.episodes:
                episode = BankEpisode(word, cycle, index, stored >= 0, self._consumed(channel, offset))
                self.episodes[word] = episode
                self.bank_log.append(episode)
            self.episodes[word].bits.symmetric_difference_update({bit})

    # frame enable

    def _enable(self, n):
        cycle = FRAME_CYCLES * n
        states = self.channel_states
        for channel in states:
            channel.read_before = channel.read
        self.last_enable = cycle
        self._release(n)

        if self.core_cycle is not None and self.core_cycle < cycle:
            self._core_reset(n)
        self._watchdog(n)

        for channel in states:
            channel.request = False
            commits = channel.commits
            if commits and commits[0][0] <= cycle - COMMIT_CYCLES:
                while commits and commits[0][0] <= cycle - COMMIT_CYCLES:
                    channel.visible = commits.popleft()[1]
                channel.request = True
                self._touch(channel, "visible", cycle)

        for burst in self.held:
            if not burst.ready and burst.grant + STAGE_FRAMES == n:
                self._complete(burst, n)

        for channel in states:
            if channel.reset_cycle is not None and channel.reset_cycle < cycle:
                if not channel.reset_pending:
                    channel.reset_pending = True
                    self._touch(channel, "reset", cycle)
                if not any(burst.channel == channel.index for burst in self.held):
                    self._clear_channel(channel, n)

        if self.priority_cycle is not None and self.priority_cycle < cycle:
            self.priority_pending = True
            if not any(not burst.ready for burst in self.held):
                if self.active is not None:
                    self._touch(states[self.active], "status", cycle)
                self.active = None
                self.round_robin = 0
                self.priority_pending = False
                self.priority_cycle = None
                self.priority_resets.append(n)

        for channel in states:
            if self.active != channel.index:
                self._load(channel, cycle)

        granted = self._grant(n)
        granted_words = self.held[-1].words if granted is not None else 0
        self.backlog = max(0, self.backlog + granted_words - FRAME_CYCLES)

        for channel in states:
            if channel.request or channel.pending:
                hit = granted == channel.index
                if channel.request and channel.pending and not hit:
                    channel.overflow = True
                    channel.overflow_events.append(cycle)
                channel.pending = channel.request or (channel.pending and not hit)
                self._touch(channel, "status", cycle)

        self.payloads.append(self._payload(n))

    def _release(self, n):
        while self.held and self.held[0].free_at is not None and self.held[0].free_at <= n:
            self.held.popleft()
        if any(burst.free_at is not None and burst.free_at <= n for burst in self.held):
            raise ModelError("a burst was released ahead of an older one")

    def free_words(self):
        return RING_WORDS - sum(burst.words for burst in self.held)

    def room(self):
        return (len(self.held) < QUEUE_ENTRIES and self.free_words() >= GRANT_WORDS
                and self.backlog <= BACKLOG_LIMIT)

    def _load(self, channel, cycle):
        if channel.burst_active != channel.burst_shadow or channel.count_active != channel.count_shadow:
            channel.burst_active = channel.burst_shadow
            channel.count_active = channel.count_shadow
            self._touch(channel, "active", cycle)

    def _eligible(self, index):
        channel = self.channel_states[index]
        return (channel.enabled and channel.visible != channel.read and channel.staging is None
                and not channel.reset_pending and not self.priority_pending)

    def _grant(self, n):
        cycle = FRAME_CYCLES * n
        states = self.channel_states
        active = self.active
        if active is not None and states[active].staging is None and not self._eligible(active):
            self._end_transfer(cycle)
            # out of its transfer before the grant decision, so the shadow loads at this enable
            self._load(states[active], cycle)
            active = None
        if not self.room():
            return None
        if active is not None and self._eligible(active):
            channel = states[active]
            channel.bursts_left -= 1
            if channel.bursts_left == 0:
                self._end_transfer(cycle)
            self._issue(active, n, False)
            return active
        chosen = None
        for step in range(self.channels):
            index = (self.round_robin + step) % self.channels
            if index != active and self._eligible(index):
                chosen = index
                break
        if chosen is None:
            return None
        self.round_robin = (chosen + 1) % self.channels
        channel = states[chosen]
        fill = active is not None
        if not fill:
            self._load(channel, cycle)
            channel.bursts_left = channel.count_active - 1
            if channel.bursts_left:
                self.active = chosen
                self._touch(channel, "status", cycle)
        else:
            self.fill_bursts += 1
        self._issue(chosen, n, fill)
        return chosen

    def _end_transfer(self, cycle):
        index = self.active
        self.active = None
        self.round_robin = (index + 1) % self.channels
        self._touch(self.channel_states[index], "status", cycle)

    def _issue(self, index, n, fill):
        channel = self.channel_states[index]
        length = min(channel.burst_active, channel.visible - channel.read)
        start = channel.read
        region = channel.region
        offset = start % self.region_bytes
        if offset + length <= self.region_bytes:
            payload = bytes(region[offset:offset + length])
        else:
            payload = bytes(region[offset:]) + bytes(region[:offset + length - self.region_bytes])
        burst = Burst(index, n, start, length, channel.visible, payload, self.next_entry,
                      self.next_word)
        if burst.words > self.free_words():
            raise ModelError(f"burst of {burst.words} words granted with {self.free_words()} free")
        self.held.append(burst)
        self.next_entry = (self.next_entry + 1) % QUEUE_ENTRIES
        self.next_word = (self.next_word + burst.words) % RING_WORDS
        self.allocations.append((n, index, burst.entry, burst.first_word, burst.words))
        channel.staging = burst
        stores = [channel.word_store[word % self.region_words]
                  for word in range(start // 8, (start + length - 1) // 8 + 1)]
        for word in range(start // 8, (start + length - 1) // 8 + 1):
            episode = self.episodes.get(index * self.region_words + word % self.region_words)
            if episode is not None:
                episode.read = True
        self.grants.append((n, index, start, length, fill, stores))

    def _cut(self, burst):
        cuts = [self._bank_cut(burst)]
        if self.word_poison is not None:
            cuts.append(self.word_poison.cut(burst))
        cuts = [cut for cut in cuts if cut is not None]
        return min(cuts) if cuts else None

    def _bank_cut(self, burst):
        if not self.corrupted:
            return None
        grant_cycle = FRAME_CYCLES * burst.grant
        done_cycle = FRAME_CYCLES * (burst.grant + STAGE_FRAMES)
        first = burst.start // 8
        last = (burst.start + burst.length - 1) // 8
        for word in range(first, last + 1):
            flat = burst.channel * self.region_words + word % self.region_words
            entry = self.corrupted.get(flat)
            if entry is None:
                continue
            if grant_cycle <= entry[0] <= done_cycle:
                raise ModelError(f"word {flat} flipped while its burst was staging")
            if entry[0] < grant_cycle and len(entry[1]) >= 2:
                return max(0, word * 8 - burst.start)
        return None

    def _complete(self, burst, n):
        channel = self.channel_states[burst.channel]
        cut = self._cut(burst)
        payload = burst.payload if cut is None else burst.payload[:cut]
        records = []
        burst.packet_left = channel.packet_left
        if payload:
            flag = channel.packet_left < len(payload) and channel.since_flag == FLAG_PERIOD - 1
            header = record_header(KIND_DATA, burst.channel, len(payload),
                                   channel.packet_left if flag else None)
            channel.packet_left = follow_packets(payload, channel.packet_left)
            channel.since_flag = 0 if flag else min(channel.since_flag + 1, FLAG_PERIOD - 1)
            records.append((header + payload, KIND_DATA, len(header)))
        if cut is None:
            channel.read += burst.length
        else:
            dropped = burst.commit - (burst.start + cut)
            records.append((marker_record(burst.channel, MARK_DED, dropped), KIND_MARKER, 3))
            channel.read = burst.commit
            channel.packet_left = 0
            channel.since_flag = FLAG_PERIOD - 1
            self.ded_cuts.append((n, burst.channel, cut, dropped))
        self._touch(channel, "read", FRAME_CYCLES * n)
        burst.records = records
        burst.ready = True
        channel.staging = None
        self.ready.append(burst)

    def _clear_channel(self, channel, n):
        # The count runs to the commit pointer, not the visible one, because a packet committed
        # up to t_w is held by the channel even when the scheduler cannot see it yet.
        dropped = (channel.commit - channel.read) & 0xFFFF
        pending = self.channel_markers.get(channel.index, 0)
        self.channel_markers[channel.index] = (pending + dropped) & 0xFFFF
        self.channel_resets.append((n, channel.index, dropped))
        channel.reset_ingest()
        channel.reset_context()
        for name in ("read", "commit", "visible", "status", "reset"):
            self._touch(channel, name, FRAME_CYCLES * n)

    def _watchdog(self, n):
        # Payload n - 1 is judged at enable n, where the builder reports its boundaries, so
        # a hold of the monitor's boundary input over cycle 9n hides them and no other cycle counts.
        cycle = FRAME_CYCLES * n
        if len(self.payload_modes) != n or n == 0 or self.payload_modes[n - 1] != MODE_RECORDS:
            self.watchdog_count = 0
            return
        held = any(first <= cycle < first + length for first, length in self.holds)
        if self.record_starts[n - 1] and not held:
            self.watchdog_count = 0
            return
        self.watchdog_count += 1
        if self.watchdog_count < WATCHDOG_FRAMES:
            return
        self.watchdog_count = 0
        self.watchdog_events.append(n)
        self.watchdog_cycles.append(cycle + 1)
        self.request_core_reset(cycle + 1)
        if self.monitor is not None:
            self.monitor.add_events([cycle])

    def _core_reset(self, n):
        cycle = FRAME_CYCLES * n
        current = self.current
        self.core_reset_found.append((n, len(self.core_markers), current.kind if current is not None else None,
                                      len(self.queue.entries)))
        if current is not None:
            current.burst = None
            if current.kind == KIND_MARKER and current.position <= current.header:
                self.cleared_markers.append((n, current.channel))
            if current.kind in (KIND_DATA, KIND_MARKER):
                keep = max(current.position, current.header)
                current.data = current.data[:keep] + bytes(len(current.data) - keep)
        self.held.clear()
        self.ready.clear()
        self.backlog = 0
        self.channel_markers.clear()
        for channel in self.channel_states:
            channel.reset_ingest()
            channel.reset_context()
            for name in ("read", "commit", "visible", "status", "reset"):
                self._touch(channel, name, cycle)
        self.active = None
        self.round_robin = 0
        self.priority_pending = False
        self.priority_cycle = None
        self.core_cycle = None
        self.core_markers = deque(range(self.channels))
        self.next_entry = 0
        self.next_word = 0
        self.core_resets.append(n)
        if self.saved is not None:
            self.saved = (SAVED_RESUMED, self.saved[1])

    # staging ring words

    def _ring_take(self, record, n, start, take, offset):
        ring = self.ring
        if ring is None:
            ring = self.ring = RingFlips()
        burst = record.burst
        end = start + take
        if record.kind == KIND_DATA:
            self._ring_reads(record, n, start, end)
            if end == len(record.data):
                ring.ends[(burst.grant, burst.channel)] = (n, offset + take)
        if end == len(record.data) and record.last:
            ring.released = (burst, n)
            ring.releases[(burst.grant, burst.channel)] = n

    def _ring_load(self, burst):
        # words 0 and 1 are read when the burst ahead is released, or by the completion
        # enable if that comes first
        requested = FRAME_CYCLES * burst.grant + READ_START
        done = FRAME_CYCLES * (burst.grant + STAGE_FRAMES)
        released = self.ring.released
        if released is not None and FRAME_CYCLES * released[1] + 1 > done:
            return FRAME_CYCLES * released[1] + 1, FRAME_CYCLES * released[1] + FRAME_CYCLES - 1
        return requested, done

    def _ring_reads(self, record, n, start, end):
        ring = self.ring
        burst = record.burst
        offset = burst.start % 8
        length = len(record.data) - record.header
        taken = max(0, start - record.header)
        after = max(0, end - record.header)
        holding = [k for k in range(burst.words) if 8 * k < offset + length]

        # word k of 2 or more is read by the take that moves into word k - 1
        reads = []
        if start == 0:
            window = self._ring_load(burst)
            reads += [(k, window) for k in range(min(2, burst.words))]
        payload_cycles = (FRAME_CYCLES * n + 1, FRAME_CYCLES * n + FRAME_CYCLES - 1)
        reads += [(k, payload_cycles) for k in range(2, burst.words + 1)
                  if taken < 8 * (k - 1) - offset <= after]
        for k, window in reads:
            ring.windows[(burst.grant, burst.channel, k)] = window
        reads = [(k, window) for k, window in reads if k in holding]

        requested = FRAME_CYCLES * burst.grant + READ_START
        done = FRAME_CYCLES * (burst.grant + STAGE_FRAMES)
        for k, (first, last) in reads:
            index = (burst.first_word + k) % RING_WORDS
            bits = ring.seen(index, requested, done, first, last)
            if not bits:
                continue
            if len(bits) > 2:
                raise ModelError(f"ring word {index} read with {len(bits)} flipped bits")
            ring.errors.append((first, last, index, len(bits)))
            if len(bits) == 2:
                self.channel_states[burst.channel].flag_due = True
            if self.monitor is not None:
                self.monitor.add_window(STAGE_UNIT, first + 1, last + 1)
            if len(bits) == 1:
                continue

            # a double-bit error goes out as stored
            data = bytearray(record.data)
            for bit in bits:
                position = 8 * k + 7 - bit // 8 - offset
                if bit < WORD_DATA_BITS and 0 <= position < length:
                    data[record.header + position] ^= 1 << (bit % 8)
            record.data = bytes(data)
            ring.pending.add(burst)

        if end < len(record.data) or burst not in ring.pending:
            return
        ring.pending.discard(burst)
        ring.damaged.append((burst.grant, burst.channel, n))
        if record.last:
            record.last = False
            burst.records.append((marker_record(burst.channel, MARK_RING, 0), KIND_MARKER, 3))
            self.ready.appendleft(burst)
        else:
            data, kind, header = burst.records[0]
            burst.records[0] = (marker_record(burst.channel, MARK_RING, (data[4] << 8) | data[5]),
                                kind, header)

    # payload modes

    def _sched_state(self):
        return (self.active, self.priority_pending, self.saved)

    def _payload(self, n):
        cycle = FRAME_CYCLES * n
        state = self._sched_state()
        if state != self.sched_last:
            self.sched_notes.append((cycle, READ_GUARD))
        self.payload_bytes = PAYLOAD_SIZES[self.codes.enable(n, lambda allowed: self._load_mode(cycle, allowed))]
        mode = self.up_mode
        previous = self.payload_modes[-1] if self.payload_modes else MODE_RECORDS
        self.payload_modes.append(mode)

        if mode == MODE_PRBS:
            if previous != MODE_PRBS:
                self.prbs = Prbs31()
            payload = self.prbs.take(self.payload_bytes)
        elif mode == MODE_LOOPBACK:
            payload = self._loopback(n)
        else:
            payload = self._build(n)
        if mode != MODE_RECORDS:
            self.frame_bytes.append([0, 0, 0, 0, 0])
            self.record_starts.append([])

        after = self._sched_state()
        if after != state:
            self.sched_notes.append((cycle, FRAME_CYCLES + READ_GUARD))
        self.sched_last = after
        self.sched_trace.append((n, mode, after))
        return payload

    def _load_mode(self, cycle, allowed):
        # unlike the status interval, the mode loaded at an enable applies to its own payload
        loads = [value for written, value in self.mode_writes if written < cycle]
        if loads and allowed:
            self.up_mode = loads[-1]
            self.mode_writes = [write for write in self.mode_writes if write[0] >= cycle]
        return self.up_mode == MODE_RECORDS

    def _loopback(self, n):
        last = FRAME_CYCLES * n - LOOPBACK_LEAD
        chosen = None
        for frame in self.timeline.frames:
            if frame.t_last > last:
                break
            if frame.good:
                chosen = frame
        if chosen is None or not chosen.user_valid:
            raise ModelError(f"loopback at enable {n} has no good frame after a good frame")
        data = (chosen.user << 24) | (chosen.sc << 8) | chosen.fc
        return data.to_bytes(LOOPBACK_BYTES, "big") + bytes(self.payload_bytes - LOOPBACK_BYTES)

    # record stream

    def _select(self, n, spans_from_data):
        if self.codes.choosable(n):
            if self.ready:
                self.preemptions += 1
                if spans_from_data:
                    self.spanning_preemptions += 1
                self.saved = (SAVED_SHOWN, self.ready[0].channel)
            return Record(priority_record(self.codes.choose(n)), KIND_PRIORITY, 3)
        if self.core_markers:
            index = self.core_markers.popleft()
            return Record(marker_record(index, MARK_CORE_RESET, 0), KIND_MARKER, 3, index)
        message = self.queue.pop_available(FRAME_CYCLES * n)
        if message is not None:
            if self.ready:
                self.preemptions += 1
                if spans_from_data:
                    self.spanning_preemptions += 1
                self.saved = (SAVED_SHOWN, self.ready[0].channel)
            return Record(priority_record(message), KIND_PRIORITY, 3)
        if self.channel_markers:
            index = min(self.channel_markers)
            dropped = self.channel_markers.pop(index)
            return Record(marker_record(index, MARK_CHANNEL_RESET, dropped), KIND_MARKER, 3, index)
        if self.ready:
            burst = self.ready[0]
            if self.saved is not None:
                self.saved = (SAVED_RESUMED, self.saved[1])
            data, kind, header = burst.records.pop(0)
            last = not burst.records
            if last:
                self.ready.popleft()
            if kind == KIND_DATA:
                data, header = self._forced_flag(burst, data, header, n)
                self.data_records.append((n, burst.channel, burst.grant, burst.start, len(data) - header,
                                          header == 4, burst.packet_left < len(data) - header))
            return Record(data, kind, header, burst.channel, burst, last)
        return None

    def _forced_flag(self, burst, data, header, n):
        # the record is loaded no later than here, and no damage of its own channel can be
        # found between its load and its selection
        channel = self.channel_states[burst.channel]
        payload = data[header:]
        if not channel.flag_due or burst.packet_left >= len(payload):
            return data, header
        channel.flag_due = False
        if header == 4:
            return data, header
        self.forced_flags.append((n, burst.channel, burst.grant, burst.packet_left))
        data = record_header(KIND_DATA, burst.channel, len(payload), burst.packet_left) + payload
        return data, 4

    def _build(self, n):
        out = bytearray()
        counts = [0, 0, 0, 0, 0]
        starts = []
        spans_from_data = False
        current = self.current
        while len(out) < self.payload_bytes:
            if current is None:
                waiting = bool(self.ready)
                queued = self.queue.entries[0][0] if self.queue.entries else None
                current = self._select(n, spans_from_data)
                chosen = (current.kind, len(current.data)) if current is not None else (None, 0)
                self.boundaries.append((n, len(out), waiting, queued) + chosen)
                starts.append(len(out))
                spans_from_data = False
                if current is None:
                    fill = self.payload_bytes - len(out)
                    whole, part = divmod(fill, 3)
                    starts += [len(out) + 3 * index for index in range(1, whole + (part > 0))]
                    out += IDLE_RECORD * whole
                    counts[KIND_IDLE] += 3 * whole
                    self.records += [(n, KIND_IDLE, 0, 3)] * (whole + (part > 0))
                    if part:
                        current = Record(IDLE_RECORD, KIND_IDLE, 3)
                    continue
                self.records.append((n, current.kind, current.channel, len(current.data)))
            start = current.position
            opening = not out
            take = min(self.payload_bytes - len(out), len(current.data) - start)
            if current.burst is not None:
                self._ring_take(current, n, start, take, len(out))
            out += current.data[start:start + take]
            current.position += take
            if current.kind == KIND_DATA:
                channel_bytes = current.position - max(start, current.header)
                if channel_bytes > 0:
                    counts[CHANNEL_BYTES] += channel_bytes
            counts[current.kind] += take
            if current.position == len(current.data):
                spans_from_data = opening and start > 0 and current.kind == KIND_DATA
                if current.burst is not None and current.last:
                    current.burst.free_at = n + 1
                current = None
        self.current = current
        self.frame_bytes.append(counts)
        self.record_starts.append(starts)
        return bytes(out)

    def _status(self, n):
        cycle = FRAME_CYCLES * n
        if self.status_timer >= self.status_interval - 1:
            alarm = self.monitor.alarm(cycle) if self.monitor is not None else False
            clock_alarm = self.clock_monitor.alarm(cycle) if self.clock_monitor is not None else False
            codes = self.codes
            message = status_message(self.status_sequence, n % 65536, self.timeline.locked(cycle), alarm,
                                     codes.payload_codes[-1], codes.pending, clock_alarm)
            self.statuses.append((n, message))
            self.queue.push(cycle, message)
            self.status_sequence += 1
            self.status_timer = 0
        else:
            self.status_timer += 1

        # the active interval loaded at this enable counts from the next one, as a pointer
        # advanced at an enable is seen in the cycle after it
        if self.status_write is not None and self.status_write[0] < cycle:
            self.status_interval = self.status_write[1]
            self.status_write = None

    # main loop

    def _ingest_all(self, until):
        for channel in self.channel_states:
            self._ingest(channel, until)

    def _events_until(self, until):
        while True:
            access_cycle = flip_cycle = None
            if self._access_index < len(self.accesses):
                access_cycle = self.accesses[self._access_index].cycle
            if self._flip_index < len(self.flips):
                flip_cycle = self.flips[self._flip_index][0]
            candidates = [cycle for cycle in (access_cycle, flip_cycle)
                          if cycle is not None and cycle <= until]
            if not candidates:
                return
            cycle = min(candidates)
            self._ingest_all(cycle)
            if flip_cycle == cycle:
                _, word, bit = self.flips[self._flip_index]
                self._flip_index += 1
                self._flip(cycle, word, bit)
            else:
                access = self.accesses[self._access_index]
                self._access_index += 1
                reply = self.registers.access(access)
                self.access_log.append((cycle, self.active))
                self.replies.append((cycle, reply))
                self.queue.push(cycle, reply)

    def run(self, enables):
        for first, length in self.holds:
            if first < 0 or length <= 0:
                raise ModelError(f"boundary hold from cycle {first} for {length} cycles")
        self._access_index = 0
        self._flip_index = 0
        for n in range(enables):
            cycle = FRAME_CYCLES * n
            self._events_until(cycle - 1)
            self._ingest_all(cycle)
            self._enable(n)
            self._events_until(cycle)
            self._status(n)
            self._events_until(cycle + FRAME_CYCLES - 1)
            self._ingest_all(cycle + FRAME_CYCLES - 1)
        return self.payloads


def encode_uplink(payloads, frames):
    scrambler = up_scrambler()
    scrambled = np.zeros((frames, PAYLOAD_BYTES), dtype=np.uint8)
    zero = bytes(PAYLOAD_BYTES)
    for frame in range(frames):
        payload = zero if frame == 0 else payloads[frame - 1]
        value = scrambler.run(int.from_bytes(payload, "big"), 8 * PAYLOAD_BYTES)
        scrambled[frame] = np.frombuffer(value.to_bytes(PAYLOAD_BYTES, "big"), dtype=np.uint8)
    words_a = scrambled[:, 0::2]
    words_b = scrambled[:, 1::2]
    code_a = np.concatenate([words_a, UP_RS.parity(words_a)], axis=1)
    code_b = np.concatenate([words_b, UP_RS.parity(words_b)], axis=1)
    out = np.zeros((frames, 36), dtype=np.uint8)
    out[:, 0], out[:, 1] = UP_HEADER
    out[:, 2::2] = code_a
    out[:, 3::2] = code_b
    return out
