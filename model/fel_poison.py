import bisect
from collections import deque
from dataclasses import dataclass, field

from fel_sc import PriorityQueue
from fel_up import FRAME_CYCLES, STAGE_FRAMES, BankEpisode, ModelError

# testbench action kinds of the register words, as written to act.hex
ACT_OPEN = 3
ACT_ROLLBACK = 4
ACT_PRIO = 5
WORD_KINDS = (ACT_OPEN, ACT_ROLLBACK, ACT_PRIO)

INGEST_UNIT = 0
SC_UNIT = 9

DATA_BITS = 64
CODE_BITS = 72
POISON = 0x03
ENTRY_BYTES = 8
PRIO_ENTRIES = 4
DAMAGED_TAG = 0x00

# A double flip is refused this close to a byte of its channel, or to a push or
# pop of the priority queue, because the cycle at which the word takes the byte
# or the message is not specified.
BYTE_GUARD = 5
PUSH_GUARD = 3
POP_BEFORE = 3
POP_AFTER = 2 * FRAME_CYCLES + 2


def hsiao_columns():
    # data bits take the 56 bytes of weight three in ascending order, then 0x1F rotated left
    columns = [value for value in range(256) if bin(value).count("1") == 3]
    columns += [((0x1F << r) | (0x1F >> (8 - r))) & 0xFF for r in range(8)]
    columns += [1 << j for j in range(CODE_BITS - DATA_BITS)]
    return columns


COLUMNS = hsiao_columns()


def syndrome(bits):
    value = 0
    for bit in bits:
        value ^= COLUMNS[bit]
    return value


def counted(bits):
    # a word whose syndrome is zero or exactly the poison pattern is no disagreement
    return syndrome(bits) not in (0, POISON)


def flip_groups(word_flips, kinds=WORD_KINDS):
    """Bits flipped in each register word in each cycle; two flips of one bit cancel."""
    groups = {}
    for cycle, kind, index, bit in word_flips:
        if kind not in kinds:
            continue
        if not 0 <= bit < CODE_BITS:
            raise ModelError(f"flip of bit {bit} of a {CODE_BITS}-bit word")
        groups.setdefault((cycle, kind, index), set()).symmetric_difference_update({bit})
    return {key: bits for key, bits in groups.items() if bits}


def word_flip_disagreements(word_flips):
    """Cycles of unit disagreement caused by flipped ingest and priority-queue words."""
    units = {INGEST_UNIT: set(), SC_UNIT: set()}
    for (cycle, kind, _), bits in flip_groups(word_flips).items():
        if not counted(bits):
            continue
        if kind == ACT_PRIO:
            units[SC_UNIT].add(cycle)
        else:
            units[INGEST_UNIT].add(cycle + 1)
    return {unit: sorted(cycles) for unit, cycles in units.items() if cycles}


def damaged_message(message, bits):
    stored = bytearray(message.ljust(ENTRY_BYTES, b"\x00"))
    for bit in bits:
        if bit < DATA_BITS:
            stored[bit // 8] ^= 1 << (bit % 8)
    stored[0] = DAMAGED_TAG
    return bytes(stored)


# ingest open and roll-back words

@dataclass
class Poison:
    word: int
    start: int
    end: int = None
    episode: BankEpisode = None


@dataclass
class ChannelWords:
    epoch: int
    open_from: int = None
    rollback: bool = False
    records: list = field(default_factory=list)


class IngestPoison:
    """Poisoned open and roll-back words of the ingest channels, and the bursts they cut."""

    def __init__(self, uplink, word_flips):
        self.uplink = uplink
        self.pending = {}
        for (cycle, kind, index), bits in sorted(flip_groups(word_flips, (ACT_OPEN, ACT_ROLLBACK)).items()):
            if index >= uplink.channels:
                raise ModelError(f"flip of channel {index} of {uplink.channels}")
            self.pending.setdefault(index, []).append((cycle, kind, frozenset(bits)))
        for flips in self.pending.values():
            flips.reverse()
        self.channels = {}
        self.log = []
        self.cuts = []

    def _epoch(self, index):
        resets = sum(1 for _, channel, _ in self.uplink.channel_resets if channel == index)
        return resets + len(self.uplink.core_resets)

    def _state(self, index):
        epoch = self._epoch(index)
        state = self.channels.get(index)
        if state is None or state.epoch != epoch:
            state = self.channels[index] = ChannelWords(epoch)
        return state

    @staticmethod
    def _open_poisoned(state, write):
        start = state.open_from
        if start is None:
            return False
        # the first byte of a new word cleans the register
        return write == start or (start % 8 != 0 and write // 8 == start // 8)

    def catch_up(self, channel, until):
        flips = self.pending.get(channel.index)
        while flips and flips[-1][0] <= until:
            cycle, kind, bits = flips.pop()
            self.uplink._ingest_bytes(channel, cycle)
            self._flip(channel, cycle, kind, bits)

    def _flip(self, channel, cycle, kind, bits):
        state = self._state(channel.index)
        poisoned = self._open_poisoned(state, channel.write) if kind == ACT_OPEN else state.rollback
        if poisoned:
            raise ModelError(f"flip in cycle {cycle} of a poisoned word of channel {channel.index}")
        if len(bits) == 1:
            self.log.append((cycle, channel.index, kind, "corrected", channel.write))
            return
        if len(bits) > 2:
            raise ModelError(f"{len(bits)} bits of one ingest word flipped in cycle {cycle}")
        self._refuse_near(channel, cycle)
        if kind == ACT_ROLLBACK:
            state.rollback = True
            self.log.append((cycle, channel.index, kind, "poisoned", channel.commit))
            return
        state.open_from = channel.write
        if channel.write % 8:
            self._poison(channel, state, channel.write // 8, cycle)
            self.log.append((cycle, channel.index, kind, "poisoned", channel.write))
        else:
            self.log.append((cycle, channel.index, kind, "empty", channel.write))

    def _refuse_near(self, channel, cycle):
        arrivals = channel.cycles
        near = bisect.bisect_left(arrivals, cycle - BYTE_GUARD)
        if near < len(arrivals) and arrivals[near] <= cycle + BYTE_GUARD:
            raise ModelError(f"double flip in cycle {cycle} next to a byte of channel {channel.index}")
        uplink = self.uplink
        if channel.reset_cycle is not None or uplink.core_cycle is not None:
            raise ModelError(f"double flip in cycle {cycle} while a reset of channel {channel.index} is pending")
        clears = [n for n, index, _ in uplink.channel_resets if index == channel.index] + uplink.core_resets
        if any(0 <= cycle - FRAME_CYCLES * n <= BYTE_GUARD for n in clears):
            raise ModelError(f"double flip in cycle {cycle} next to a clear of channel {channel.index}")

    def _poison(self, channel, state, word, cycle):
        # the word counts in SRAM_DED whenever it is read or scrubbed, which the model does not follow
        flat = channel.index * self.uplink.region_words + word % self.uplink.region_words
        episode = BankEpisode(flat, cycle, channel.index, True, False)
        episode.bits = {0, 1}
        self.uplink.bank_log.append(episode)
        state.records.append(Poison(word, cycle, None, episode))

    def packet_end(self, channel, cycle):
        state = self._state(channel.index)
        if channel.crc_received == channel.crc:
            state.rollback = self._open_poisoned(state, channel.write)
            return

        # words completed since the last commit are discarded and the open word takes the roll-back word
        commit = channel.commit
        for record in state.records:
            if record.end is None and record.word >= commit // 8:
                record.end = cycle
                record.episode.end = cycle
        state.open_from = None
        if state.rollback:
            state.open_from = commit
            if commit % 8:
                self._poison(channel, state, commit // 8, cycle)
            self.log.append((cycle, channel.index, ACT_ROLLBACK, "rolled back", commit))

    def cut(self, burst):
        state = self.channels.get(burst.channel)
        if state is None or state.epoch != self._epoch(burst.channel):
            return None
        grant = FRAME_CYCLES * burst.grant
        done = FRAME_CYCLES * (burst.grant + STAGE_FRAMES)
        first = burst.start // 8
        last = (burst.start + burst.length - 1) // 8
        found = None
        for record in state.records:
            if not first <= record.word <= last:
                continue
            if any(edge is not None and grant <= edge <= done for edge in (record.start, record.end)):
                raise ModelError(f"word {record.word} of channel {burst.channel} poisoned or replaced "
                                 f"while its burst of enable {burst.grant} was staging")
            if record.start < grant and (record.end is None or record.end > done):
                position = max(0, record.word * 8 - burst.start)
                found = position if found is None else min(found, position)
        if found is not None:
            self.cuts.append((burst.grant, burst.channel, found))
        return found


# priority queue entries

class DamageQueue(PriorityQueue):
    """Priority queue whose entries take flips; a double flip of all four damages what they hold."""

    def __init__(self, word_flips):
        super().__init__()
        groups = {}
        for (cycle, _, entry), bits in flip_groups(word_flips, (ACT_PRIO,)).items():
            if entry >= PRIO_ENTRIES:
                raise ModelError(f"flip of priority-queue entry {entry}")
            groups.setdefault(cycle, {})[entry] = frozenset(bits)
        self.flips = sorted(groups.items(), reverse=True)
        self.moves = []
        self.doubles = []
        self.damaged = []

    def push(self, cycle, message):
        self._settle(cycle)
        self._move(cycle, "push")
        return super().push(cycle, message)

    def pop_available(self, cycle):
        self._settle(cycle)
        message = super().pop_available(cycle)
        if message is not None:
            self._move(cycle, "pop")
        return message

    @staticmethod
    def _close(flipped, moved, kind):
        if kind == "pop":
            return moved - POP_BEFORE <= flipped <= moved + POP_AFTER
        return abs(moved - flipped) <= PUSH_GUARD

    def _move(self, cycle, kind):
        for flipped in self.doubles:
            if self._close(flipped, cycle, kind):
                raise ModelError(f"priority-queue double flip in cycle {flipped} next to a {kind} in cycle {cycle}")
        self.moves.append((cycle, kind))

    def _settle(self, now):
        while self.flips and self.flips[-1][0] < now:
            cycle, entries = self.flips.pop()
            self._flip(cycle, entries)

    def _flip(self, cycle, entries):
        if self.doubles:
            raise ModelError(f"priority-queue flip in cycle {cycle} after its entries were poisoned")
        sizes = {len(bits) for bits in entries.values()}
        if sizes == {1}:
            return
        pairs = set(entries.values())
        if len(entries) != PRIO_ENTRIES or len(pairs) != 1 or sizes != {2}:
            raise ModelError(f"priority-queue flips in cycle {cycle} leave the damage to depend on "
                             "which entry holds which message")
        for moved, kind in self.moves:
            if self._close(cycle, moved, kind):
                raise ModelError(f"priority-queue double flip in cycle {cycle} next to a {kind} in cycle {moved}")
        bits = pairs.pop()
        self.entries = deque((queued, damaged_message(message, bits)) for queued, message in self.entries)
        self.damaged.append((cycle, len(self.entries)))
        self.doubles.append(cycle)


def apply_word_flips(uplink, monitor, word_flips):
    """Attach the flips of ingest and priority-queue words to a model before it runs."""
    flips = [flip for flip in word_flips if flip[1] in WORD_KINDS]
    if not flips:
        return
    uplink.word_poison = IngestPoison(uplink, flips)
    queue = DamageQueue(flips)
    if uplink.queue.entries or uplink.queue.lost_cycles:
        raise ModelError("priority-queue flips attached after the model started")
    uplink.queue = queue
    if monitor is not None:
        for unit, cycles in word_flip_disagreements(flips).items():
            monitor.add_disagreements(unit, cycles)
