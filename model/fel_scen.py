from dataclasses import dataclass

import numpy as np

from fel_clkmon import ADDR_BIN_BASE as CLKMON_ADDR_BIN_BASE
from fel_clkmon import ADDR_COMMAND as CLKMON_ADDR_COMMAND
from fel_clkmon import ADDR_CONTROL as CLKMON_ADDR_CONTROL
from fel_clkmon import ADDR_COUNTER_BASE as CLKMON_COUNTER_BASE
from fel_clkmon import ADDR_EDGE_LIMIT as CLKMON_ADDR_EDGE_LIMIT
from fel_clkmon import ADDR_EDGE_PHASE as CLKMON_ADDR_EDGE_PHASE
from fel_clkmon import ADDR_EDGE_RANGE as CLKMON_ADDR_EDGE_RANGE
from fel_clkmon import ADDR_EDGE_REF as CLKMON_ADDR_EDGE_REF
from fel_clkmon import ADDR_HELD_WINDOW as CLKMON_ADDR_HELD_WINDOW
from fel_clkmon import ADDR_OFFSET as CLKMON_ADDR_OFFSET
from fel_clkmon import ADDR_OFFSET_LIMIT as CLKMON_ADDR_OFFSET_LIMIT
from fel_clkmon import ADDR_OFFSET_RANGE as CLKMON_ADDR_OFFSET_RANGE
from fel_clkmon import ADDR_OFFSET_REF as CLKMON_ADDR_OFFSET_REF
from fel_clkmon import ADDR_STATUS as CLKMON_ADDR_STATUS
from fel_clkmon import ADDRESSES as CLKMON_ADDRESSES
from fel_clkmon import COUNTERS as CLKMON_COUNTERS
from fel_clkmon import NAMES as CLKMON_NAMES
from fel_clkmon import UNIT as CLKMON_UNIT
from fel_clkmon import CYCLE_PS as CLKMON_CYCLE_PS
from fel_clkmon import ClockMonitor, ClockWave
from fel_bcast import Broadcast, bunch_prediction
from fel_codes import DL_CORRECTED, crc16
from fel_dl import (FC_BC0, FC_CALIB, FC_ECR, FC_L1A, FC_LATENCY, FC_OCR, FRAME_BITS,
                    DownlinkConfig, DownlinkTimeline, Impairments, Receiver, Transmitter,
                    serial_channel)
from fel_sc import (ADDR_BUILD, ADDR_CHANNEL_BASE, ADDR_CONTROL, ADDR_COUNTER_BASE, ADDR_ID,
                    ADDR_STATUS_INTERVAL, ADDR_VERSION, CH_BURST_ACTIVE, CH_BURST_SHADOW,
                    CH_COMMIT_POINTER, CH_CONTROL, CH_COUNT_ACTIVE, CH_COUNT_SHADOW,
                    CH_READ_POINTER, CHANNEL_STRIDE, CMD_READ, CMD_WRITE, SC_LATENCY, Agent,
                    AmbiguousRead, RegisterFile, request_words, start_word)
from fel_sc import ADDR_SEU_BASE, ADDR_SEU_STATUS
from fel_seu import ALARM_LATENCY, STAGE_COPY, UpsetMonitor
from fel_sc import ADDR_DL_CONTROL, ADDR_SCHED_STATUS, ADDR_UP_MODE, COUNTERS
from fel_prbs import prbs23_words
from fel_up import ModelError
from fel_poison import (ACT_OPEN, ACT_PRIO, ACT_ROLLBACK, BYTE_GUARD, INGEST_UNIT, POISON, SC_UNIT,
                        apply_word_flips, syndrome)
from fel_stim import Segment, channel_stimulus, check_peak
from fel_up import (CHANNEL_BYTES, FRAME_CYCLES, KIND_DATA, KIND_IDLE, KIND_MARKER, KIND_PRIORITY,
                    MARK_CLEARED, PAYLOAD_BYTES, STAGE_FRAMES, WATCHDOG_FRAMES, Uplink, encode_uplink)
from fel_up import ACT_RING, CODE_BITS, COMMIT_CYCLES, RING_WORDS, STAGE_UNIT, WORD_DATA_BITS, RingFlips
from fel_up import MARK_CHANNEL_RESET
from fel_fec import CODE_NAMES, FEC8, PAYLOAD_SIZES, STANDARD, encode_frames
from fel_sc import ADDR_UP_CODE, ADDR_UP_SWITCH
from fel_sc import ADDR_SUPPRESS_KEEP, CH_BAD_PACKETS, CH_DROPPED, CH_SUPPRESSED, QUEUE_DEPTH, VERSION_VALUE
from fel_stim import PEAK_BYTES
from fel_fec import decode_uplink
from fel_sc import (ADDR_CHECK_CONTROL, ADDR_CHECK_COUNTER_BASE, ADDR_CHECK_MASK, ADDR_CHECK_PATTERN_HI,
                    ADDR_CHECK_PATTERN_LO, ADDR_CHECK_STATUS, CHECK_COUNTERS, CHECK_ENABLE, CHECK_INJECT_EVERY,
                    CHECK_INJECT_ONCE, CHECK_LOOPBACK, CHECK_PRBS, CHECK_RANGE, LOOP_DROP, LOOP_ERROR, LOOP_OFF,
                    LOOP_ON, CheckTap, LoopSource)

# the request of a run in FEC8 from reset, the first after lock
FEC8_WRITE_FRAME = 20

REPLAN = "replan"


@dataclass
class Build:
    channels: int = 24
    region: int = 1024
    lock: int = 8
    unlock: int = 8
    window: int = 64
    orbit: int = 3564


@dataclass
class Request:
    frame: int
    words: list
    label: str
    sequence: int = None


def channel_address(channel, offset):
    return ADDR_CHANNEL_BASE + CHANNEL_STRIDE * channel + offset


def counter_address(name):
    return ADDR_COUNTER_BASE + COUNTERS.index(name)


class Run:
    def __init__(self, build, scenario, frames, seed, ber, slip, upsets=(), fec=4):
        if fec not in (4, 8):
            raise ValueError(f"no code with {fec} parity bytes")
        self.build = build
        self.fec = fec
        self.scenario = scenario
        self.frames = frames
        self.cycles = FRAME_CYCLES * frames
        self.seed = seed
        self.ber = ber
        self.slip = slip
        self.sequence = int(np.random.default_rng([seed, 11]).integers(0, 256))
        self.requests = []
        self.slips = []
        self.bursts = []
        self.flips = []
        self.word_flips = []
        self.loop_events = []
        self.holds = []
        self.restarts = {}
        self.delays = {}
        self.check = None
        self.clock = None
        self.clock_monitor = None
        self.bcast = None
        self.receivers = []
        self.upsets = list(upsets)
        late = [upset for upset in self.upsets if upset.cycle >= self.cycles]
        if late:
            raise ValueError(f"upset in cycle {late[0].cycle} is past the {self.cycles} cycles of the run")
        rng = np.random.default_rng([seed, 1])
        self.drop = int(rng.integers(0, FRAME_BITS))
        self.scrambler_state = int(rng.integers(0, 1 << 23))
        self.phases = [int(value) for value in rng.integers(0, FRAME_CYCLES, build.channels)]

    # request helpers

    def _next_sequence(self):
        value = self.sequence
        self.sequence = (self.sequence + 1) & 0xFF
        return value

    def _add(self, frame, words, label, sequence=None):
        index = len(self.requests)
        shift = sum(count for position, count in self.delays.items() if position <= index)
        self.requests.append(Request(frame + shift, list(words), label, sequence))
        return self.requests[-1]

    def write(self, frame, address, data, label=None):
        sequence = self._next_sequence()
        words = request_words(CMD_WRITE, sequence, address, data)
        return self._add(frame, words, label or f"write {address:#06x}", sequence)

    def read(self, frame, address, label=None):
        sequence = self._next_sequence()
        words = request_words(CMD_READ, sequence, address, 0)
        return self._add(frame, words, label or f"read {address:#06x}", sequence)

    def write_code(self, frame, code, label=None):
        return self.write(frame, ADDR_UP_CODE, code, label or f"code {CODE_NAMES[code]}")

    def raw(self, frame, words, label):
        return self._add(frame, words, label)

    def access_cycle(self, frame):
        last_bit = self.bit_of_frame(frame + 3) + FRAME_BITS - 1
        return last_bit // 8 + SC_LATENCY

    def bit_of_frame(self, frame):
        # received bit index, valid before any slip
        return FRAME_BITS * frame - self.drop

    # downlink

    def simulate_downlink(self):
        build = self.build
        lost = sum(max(amount, 0) for _, amount in self.slips)
        count = self.frames + 4 + lost // FRAME_BITS + 2
        rng = np.random.default_rng([self.seed, 2])
        user = rng.integers(0, 1 << 24, count)
        fc = self.scenario.fast_commands(self, rng, count)
        user = self.scenario.user_bits(self, user)
        sc = np.zeros(count, dtype=np.int64)
        used = set()
        for request in self.requests:
            span = range(request.frame - 1, request.frame + len(request.words))
            if used.intersection(span):
                raise ValueError(f"request '{request.label}' overlaps another")
            used.update(span)
            for index, word in enumerate(request.words):
                if request.frame + index < count:
                    sc[request.frame + index] = word
        tx = Transmitter(self.scrambler_state).frames(user, sc, fc)
        impairments = Impairments(self.drop, self.slips, self.bursts, self.ber)
        noise = np.random.default_rng([self.seed, 3])
        self.bits = serial_channel(tx, impairments, 8 * self.cycles, noise)
        self.scenario.line_errors(self, self.bits)
        config = DownlinkConfig(build.lock, build.unlock, build.window, build.orbit)
        self.receiver = Receiver(config)
        self.delivered = self.receiver.run(self.bits)
        self.timeline = DownlinkTimeline(self.delivered, self.cycles, build.orbit)
        self.agent = Agent()
        for frame in self.delivered:
            self.agent.frame(frame.good, frame.sc, frame.t_last)
        self.accesses = [access for access in self.agent.accesses if access.cycle < self.cycles]

    # uplink

    def stimulus(self):
        out = []
        for channel in range(self.build.channels):
            segments = self.scenario.segments(self, channel)
            if channel in self.restarts:
                restart = self.restarts[channel]
                segments = [segment for segment in segments if segment.start < restart.start] + [restart]
            phase = self.phases[channel]
            cycles, data = self.scenario.channel_stream(self, channel, phase, segments)
            if not check_peak(cycles, phase):
                raise ValueError(f"channel {channel} exceeds the peak input rate")
            out.append((cycles.tolist(), data.tolist()))
        return out

    def simulate_uplink(self):
        self.front_end = self.stimulus()
        self.uplink = Uplink(self.build.channels, self.build.region, self.front_end, self.accesses,
                         self.timeline, list(self.flips))
        self.uplink.ring = RingFlips(self.word_flips)
        self.registers = RegisterFile(self.build.channels, self.build.region, self.uplink,
                                      self.timeline, self.agent, self.receiver.periods)
        self.uplink.registers = self.registers
        self.monitor = UpsetMonitor(self.upsets)
        apply_word_flips(self.uplink, self.monitor, self.word_flips)
        self.uplink.monitor = self.monitor
        self.uplink.holds = list(self.holds)
        self.registers.monitor = self.monitor
        self.check = None
        if self.loop_events or any(access.address in CHECK_RANGE for access in self.accesses):
            from fel_check import CheckUnit

            self.check = CheckUnit()
            self.registers.check_tap = CheckTap(self.check, self.uplink, LoopSource(self.loop_events))
        self.clock_monitor = ClockMonitor(self.clock.edges(self.cycles) if self.clock is not None else (),
                                          self._aligner_state)
        self.registers.clock_monitor = self.clock_monitor
        self.bcast = Broadcast(self.build.channels, self.build.orbit,
                               bunch_prediction(self.timeline.bc0_cycles, self.build.orbit), self.uplink.core_resets,
                               self.cycles + FRAME_CYCLES * self.build.orbit)
        self.registers.bcast = self.bcast
        self.uplink.clock_monitor = self.clock_monitor
        self.uplink.run(self.frames)
        self.bcast.finish(self.cycles)
        if self.check is not None:
            self.registers.check_tap.advance(self.cycles - 1)

    def _aligner_state(self, cycle):
        return self.timeline.locked_internal(cycle, self.receiver.periods)

    def execute(self, attempts=40):
        for _ in range(attempts):
            self.scenario.plan(self)
            self.simulate_downlink()
            try:
                self.simulate_uplink()
                while self.scenario.second_pass(self):
                    self.simulate_uplink()
            except AmbiguousRead as error:
                self._delay(error.cycle)
                continue
            late = self.scenario.retry(self)
            if late is None:
                return self
            if late != REPLAN:
                self._delay_request(late)
        raise RuntimeError("scenario could not place its requests")

    def _delay(self, cycle):
        for access in self.accesses:
            if access.cycle == cycle:
                found = [index for index, request in enumerate(self.requests)
                         if request.sequence == access.sequence and request.words[1] == access.address]
                if found:
                    index = min(found, key=lambda index: abs(self.access_cycle(self.requests[index].frame) - cycle))
                    self._delay_request(index)
                    return
        raise RuntimeError(f"ambiguous read in cycle {cycle} matches no request")

    def access_of(self, request, duplicate=True):
        """The access of a request, or None. Sequence numbers wrap after 256 requests, so it is the
        access with the request's number and address nearest to the cycle its frame gives."""
        cycle = self.access_cycle(request.frame)
        found = [access for access in self.accesses if access.sequence == request.sequence
                 and access.address == request.words[1] and (duplicate or not access.duplicate)]
        return min(found, key=lambda access: abs(access.cycle - cycle), default=None)

    def _delay_request(self, index):
        self.delays[index] = self.delays.get(index, 0) + 1

    # results

    def uplink_frames(self):
        count = max(0, (self.cycles - 10) // FRAME_CYCLES + 1)
        return encode_frames(self.uplink.payloads, self.uplink.codes.payload_codes, count)

    def _payload_total(self, first_frame):
        return sum(PAYLOAD_SIZES[code] for code in self.uplink.codes.payload_codes[first_frame:])

    def data_share(self, first_frame=0):
        rows = np.array(self.uplink.frame_bytes[first_frame:], dtype=np.int64)
        if len(rows) == 0:
            return 0.0
        return float(rows[:, CHANNEL_BYTES].sum()) / self._payload_total(first_frame)

    def idle_share(self, first_frame=0):
        rows = np.array(self.uplink.frame_bytes[first_frame:], dtype=np.int64)
        if len(rows) == 0:
            return 0.0
        return float(rows[:, KIND_IDLE].sum()) / self._payload_total(first_frame)

    def relocks(self):
        periods = self.receiver.periods
        events = sorted([position for position, _ in self.slips]
                        + [position + length for position, length in self.bursts])
        out = []
        for index, period in enumerate(periods):
            lock_bit = period.first + 8
            if index == 0:
                reference = 0
            else:
                before = [position for position in events if position < lock_bit]
                reference = before[-1] if before else 0
            out.append({
                "offset": period.offset,
                "lock_cycle": period.check_cycle,
                "frames": round((lock_bit - reference) / FRAME_BITS, 2),
                "locked_frames": period.frames,
                "unlocked": period.unlocked,
            })
        return out

    def summary(self):
        uplink = self.uplink
        timeline = self.timeline
        latencies = [event[0] - frame.t_last for event, frame in self._fc_pairs()]
        locks = self.relocks()
        records = {"idle": 0, "data": 0, "marker": 0, "priority": 0}
        names = {KIND_IDLE: "idle", KIND_DATA: "data", KIND_MARKER: "marker", KIND_PRIORITY: "priority"}
        for _, kind, _, _ in uplink.records:
            records[names[kind]] += 1
        replies = []
        messages = dict(uplink.replies)
        for access in self.accesses:
            replies.append({"cycle": access.cycle, "sequence": access.sequence,
                            "command": access.command, "address": access.address,
                            "data": access.data, "duplicate": access.duplicate,
                            "reply": messages[access.cycle].hex() if access.cycle in messages else None})
        summary = {
            "scenario": self.scenario.name,
            "seed": self.seed,
            "cycles": self.cycles,
            "channels": self.build.channels,
            "region_bytes": self.build.region,
            "ber": self.ber,
            "lock_frames": locks[0]["frames"] if locks else None,
            "relock_frames": [lock["frames"] for lock in locks[1:]],
            "relocks": max(0, len(locks) - 1),
            "unlocks": sum(1 for lock in locks if lock["unlocked"]),
            "lock_periods": locks,
            "fc_events": len(timeline.fc_events),
            "fc_latency": {"min": min(latencies), "max": max(latencies)} if latencies else None,
            "dl_corrected": sum(1 for frame in self.delivered if frame.status == DL_CORRECTED),
            "dl_bad": sum(1 for frame in self.delivered if not frame.good),
            "sc_accesses": replies,
            "sc_crc_errors": len(self.agent.events["SC_CRC"]),
            "sc_aborts": len(self.agent.events["SC_ABORT"]),
            "sc_duplicates": len(self.agent.events["SC_DUPLICATE"]),
            "sc_lost": len(uplink.queue.lost_cycles),
            "codes": {"switches": [[n, CODE_NAMES[code]] for n, code in uplink.codes.switches],
                      "announcements": [[n, message.hex()] for n, message in uplink.codes.sent],
                      "held_modes": len(uplink.codes.held_modes)},
            "records": records,
            "data_share": round(self.data_share(), 5),
            "grants": len(uplink.grants),
            "fill_bursts": uplink.fill_bursts,
            "preemptions": uplink.preemptions,
            "spanning_preemptions": uplink.spanning_preemptions,
            "committed_packets": [channel.committed_packets for channel in uplink.channel_states],
            "bad_packets": [len(channel.bad_events) for channel in uplink.channel_states],
            "dropped_packets": [len(channel.drop_events) for channel in uplink.channel_states],
            "overflows": [len(channel.overflow_events) for channel in uplink.channel_states],
            "suppressed_packets": [len(channel.suppress_events) for channel in uplink.channel_states],
            "channel_resets": [{"enable": n, "channel": c, "dropped": d}
                               for n, c, d in uplink.channel_resets],
            "core_resets": uplink.core_resets,
            "priority_resets": uplink.priority_resets,
            "ded_cuts": [{"enable": n, "channel": c, "cut": cut, "dropped": d}
                         for n, c, cut, d in uplink.ded_cuts],
            "bcnt_samples": [[cycle, timeline.bcnt(cycle)] for cycle in self._bcnt_cycles()],
            "check_frames": len(list(self.check.frames())) if self.check is not None else None,
        }
        summary.update(self.scenario.summary(self))
        return summary

    def _bcnt_cycles(self):
        marks = set(range(0, self.cycles, max(1, self.cycles // 16)))
        for cycle in self.timeline.bc0_cycles[:4]:
            marks.update(cycle + step for step in (0, 8, 9) if cycle + step < self.cycles)
        return sorted(marks)

    def _fc_pairs(self):
        by_cycle = {frame.t_last + FC_LATENCY: frame for frame in self.delivered}
        return [(event, by_cycle[event[0]]) for event in self.timeline.fc_events]


# scenarios

class Scenario:
    name = "random"
    frames = 2000
    ber = 0.0
    slip = 0
    fc_rate = 0.05

    def plan(self, run):
        run.requests = []
        run.slips = []
        run.bursts = []
        run.flips = []
        run.word_flips = []
        run.loop_events = []
        run.holds = []
        run.restarts = {}
        run.clock = None
        run.receivers = []
        run.sequence = int(np.random.default_rng([run.seed, 11]).integers(0, 256))
        if run.fec == 8:
            run.write_code(FEC8_WRITE_FRAME, FEC8, "FEC8 from reset")
        self.setup(run)
        if run.slip:
            self.place_slip(run)

    def setup(self, run):
        pass

    def place_slip(self, run):
        rng = np.random.default_rng([run.seed, 5])
        position = int(rng.integers(int(0.4 * run.cycles), int(0.6 * run.cycles))) * 8
        run.slips.append((position, run.slip))

    def profile(self, run, channel):
        return "light"

    def segments(self, run, channel):
        return [Segment(0, self.profile(run, channel))]

    def channel_stream(self, run, channel, phase, segments):
        return channel_stimulus(run.seed, channel, run.cycles, phase, segments)

    def fast_commands(self, run, rng, count):
        fc = np.zeros(count, dtype=np.int64)
        fc[rng.random(count) < self.fc_rate] |= FC_L1A
        fc[np.arange(count) % run.build.orbit == 40 % run.build.orbit] |= FC_BC0
        rare = rng.random(count)
        fc[rare < self.fc_rate / 20] |= FC_ECR
        fc[(rare > 0.5) & (rare < 0.5 + self.fc_rate / 40)] |= FC_OCR
        fc[(rare > 0.7) & (rare < 0.7 + self.fc_rate / 20)] |= FC_CALIB
        pick = (rare > 0.9) & (rare < 0.9 + self.fc_rate / 20)
        fc[pick] |= 0xE0 & rng.integers(0, 256, count)[pick]
        return fc

    def user_bits(self, run, user):
        return user

    def line_errors(self, run, bits):
        pass

    def second_pass(self, run):
        return False

    def retry(self, run):
        return None

    def summary(self, run):
        return {}


class RandomMix(Scenario):
    name = "random"

    def profile(self, run, channel):
        return ("backlogged", "quiet", "random", "random", "dirty", "light")[channel % 6]

    def setup(self, run):
        rng = np.random.default_rng([run.seed, 6])
        frame = 40
        while frame < run.frames - 40:
            channel = int(rng.integers(0, run.build.channels))
            choice = int(rng.integers(0, 6))
            if choice == 0:
                run.read(frame, int(rng.choice([ADDR_ID, ADDR_VERSION, ADDR_BUILD, ADDR_STATUS_INTERVAL])))
            elif choice == 1:
                run.write(frame, channel_address(channel, CH_BURST_SHADOW), int(rng.integers(8, 129)))
            elif choice == 2:
                run.write(frame, channel_address(channel, CH_COUNT_SHADOW), int(rng.integers(1, 5)))
            elif choice == 3:
                run.read(frame, channel_address(channel, CH_BURST_SHADOW))
            elif choice == 4:
                run.read(frame, 0x0003, "read of an empty address")
            else:
                run.write(frame, 0x00F0, 0x1234, "write to an empty address")
            frame += int(rng.integers(60, 240))


class EndToEndOneChannel(Scenario):
    name = "e2e_one_channel"
    frames = 1500
    fc_rate = 0.1

    def profile(self, run, channel):
        return "light" if channel == 0 else "quiet"

    def setup(self, run):
        run.read(200, ADDR_ID)


class AllChannels(Scenario):
    name = "all_channels"
    frames = 4000

    def profile(self, run, channel):
        return ("random", "dirty", "backlogged", "random")[channel % 4]

    def setup(self, run):
        run.read(100, ADDR_BUILD)
        run.read(2000, ADDR_VERSION)


class ScRoundtrip(Scenario):
    name = "sc_roundtrip"
    frames = 1200

    def profile(self, run, channel):
        return "light" if channel < 2 else "quiet"

    def setup(self, run):
        frame = 40
        step = 8

        def at():
            nonlocal frame
            frame += step
            return frame

        run.write(at(), channel_address(0, CH_COUNT_SHADOW), 0x0003)
        run.read(at(), channel_address(0, CH_COUNT_SHADOW))
        run.read(at(), ADDR_ID)
        run.read(at(), 0x0003, "read of an empty address")
        run.write(at(), 0x0FFF, 0x5555, "write to an empty address")
        run.write(at(), ADDR_STATUS_INTERVAL, 0x0020, "status interval below the floor")
        again = run.read(at(), ADDR_STATUS_INTERVAL)
        run.raw(at(), again.words, "duplicate of the previous read")
        words = request_words(CMD_WRITE, run._next_sequence(), channel_address(1, CH_COUNT_SHADOW), 9)
        words[3] ^= 0x01
        run.raw(at(), words, "request with a bad check word")
        run.raw(at(), [start_word(0x3, run._next_sequence())], "start word with an unknown command")
        run.read(at(), ADDR_COUNTER_BASE + 2, "read SC_CRC")
        run.read(at(), ADDR_COUNTER_BASE + 3, "read SC_ABORT")
        run.read(at(), ADDR_COUNTER_BASE + 4, "read SC_DUPLICATE")
        run.write(at(), ADDR_COUNTER_BASE + 4, 0, "clear SC_DUPLICATE")
        run.read(at(), ADDR_COUNTER_BASE + 4, "read SC_DUPLICATE after the clear")
        frame += 30
        run.read(at(), channel_address(0, CH_COUNT_ACTIVE))
        run.read(at(), channel_address(1, CH_CONTROL))


class PreemptSpan(Scenario):
    name = "preempt_span"
    frames = 3000

    def profile(self, run, channel):
        return "backlogged"

    def setup(self, run):
        rng = np.random.default_rng([run.seed, 6])
        frame = 60
        while frame < run.frames - 30:
            run.read(frame, ADDR_ID)
            frame += int(rng.integers(7, 16))

    def summary(self, run):
        return {"measured": {"preemptions": run.uplink.preemptions,
                             "spanning_preemptions": run.uplink.spanning_preemptions}}


class ShadowWrite(Scenario):
    name = "shadow_write"
    frames = 1500

    def profile(self, run, channel):
        return "backlogged" if channel == 0 else ("light" if channel < 4 else "quiet")

    def setup(self, run):
        run.write(30, channel_address(0, CH_COUNT_SHADOW), 4)
        self.burst_write = run.write(150, channel_address(0, CH_BURST_SHADOW), 40)
        self.count_write = run.write(156, channel_address(0, CH_COUNT_SHADOW), 2)
        run.read(162, channel_address(0, CH_BURST_ACTIVE))
        run.read(400, channel_address(0, CH_BURST_ACTIVE))
        run.read(406, channel_address(0, CH_COUNT_ACTIVE))

    def retry(self, run):
        state = self._in_transfer(run)
        if state is None or state:
            return None
        return run.requests.index(self.burst_write)

    def _in_transfer(self, run):
        for access in run.accesses:
            if access.sequence == self.burst_write.sequence:
                for cycle, active in run.uplink.access_log:
                    if cycle == access.cycle:
                        return active == 0
        return None

    def summary(self, run):
        return {"measured": {"write_during_transfer": self._in_transfer(run)}}


class SlipInSc(Scenario):
    name = "slip_in_sc"
    frames = 1500
    slip = 29

    def profile(self, run, channel):
        return "light" if channel == 0 else "quiet"

    def setup(self, run):
        run.read(60, ADDR_ID)
        self.victim = run.write(200, channel_address(1, CH_COUNT_SHADOW), 2,
                                "request cut by a slip")
        run.read(320, channel_address(1, CH_COUNT_SHADOW))
        run.read(330, ADDR_COUNTER_BASE + 3, "read SC_ABORT")

    def place_slip(self, run):
        position = run.bit_of_frame(self.victim.frame + 2) + FRAME_BITS // 2
        run.slips.append((position, run.slip))


class Ded(Scenario):
    name = "ded"
    frames = 3000
    late_clear = None
    first_read = 400
    flips_after = (600, 1500)

    def setup(self, run):
        run.read(self.first_read, counter_address("SRAM_SBE"))
        run.read(self.first_read + 6, counter_address("SRAM_DED"))
        run.read(run.frames - 60, counter_address("SRAM_SBE"))
        if self.late_clear:
            run.write(self.late_clear, counter_address("SRAM_DED"), 0, "clear SRAM_DED")
            run.read(self.late_clear + 20, counter_address("SRAM_DED"))

    def retry(self, run):
        # the scrubber counts a double error again on every pass, so SRAM_DED is
        # read only once every corrupted word has been written over
        if self.late_clear is not None:
            return None
        ends = [episode.end for episode in run.uplink.bank_log]
        self.late_clear = False
        if ends and None not in ends and max(ends) // FRAME_CYCLES + 10 < run.frames - 100:
            self.late_clear = max(max(ends) // FRAME_CYCLES + 10, run.frames - 100 - 30)
            return REPLAN
        return None

    def targets(self, run):
        light, backlogged = self.flips_after
        return ((run.build.channels - 3, light, 0), (1, backlogged, 2))

    def profile(self, run, channel):
        return "light" if channel == run.build.channels - 3 else "backlogged"

    def second_pass(self, run):
        placed = len(run.flips) // 2
        if placed == len(self.targets(run)):
            return False
        channel, after, word_in_burst = self.targets(run)[placed]
        rng = np.random.default_rng([run.seed, 8, placed])
        words = run.build.region // 8
        for n, index, start, length, _, stores in run.uplink.grants:
            if index != channel or n < after or length < 24:
                continue
            word = start // 8 + word_in_burst
            cycle = FRAME_CYCLES * n - 4
            if stores[word_in_burst] > cycle - 200:
                continue
            flat = channel * words + word % words
            for bit in rng.choice(72, 2, replace=False):
                run.flips.append((cycle, flat, int(bit)))
            return True
        raise RuntimeError(f"no burst of channel {channel} to corrupt")

    def summary(self, run):
        return {"measured": {"ded_cuts": len(run.uplink.ded_cuts)}}


def core_reset_segments(run, profile):
    """Front-end segments that pause over each uplink core reset, as in the core_reset scenario."""
    cycles = sorted(access.cycle for access in run.accesses
                    if access.address == ADDR_CONTROL and access.data == 0x0001 and not access.duplicate)
    if not cycles:
        return [Segment(0, profile)]
    out = []
    start = 0
    for written in cycles:
        enable = (written // FRAME_CYCLES + 1) * FRAME_CYCLES
        out.append(Segment(start, profile, thin_from=written - FRAME_CYCLES))
        start = enable + 1
    out.append(Segment(start, profile))
    return out


class CoreReset(Scenario):
    name = "core_reset"
    frames = 2000

    def profile(self, run, channel):
        return ("random", "backlogged", "light", "dirty")[channel % 4]

    def setup(self, run):
        run.read(100, ADDR_ID)
        self.reset = run.write(600, ADDR_CONTROL, 0x0001, "uplink core reset")
        run.read(606, ADDR_ID)
        run.read(900, channel_address(2, CH_BURST_SHADOW))

    def _write_cycle(self, run):
        for access in run.accesses:
            if access.sequence == self.reset.sequence:
                return access.cycle
        return None

    def segments(self, run, channel):
        written = self._write_cycle(run)
        profile = self.profile(run, channel)
        if written is None:
            return [Segment(0, profile)]
        enable = (written // FRAME_CYCLES + 1) * FRAME_CYCLES
        return [Segment(0, profile, thin_from=written - FRAME_CYCLES),
                Segment(enable + 1, profile)]


class ChannelReset(Scenario):
    name = "channel_reset"
    frames = 2000
    target = 3
    reset_frame = None

    def profile(self, run, channel):
        return "backlogged" if channel == self.target else ("random", "light")[channel % 2]

    def setup(self, run):
        self.reset = None
        if self.reset_frame is None:
            return
        self.reset = run.write(self.reset_frame, channel_address(self.target, CH_CONTROL), 0x0003,
                               "channel reset")
        run.read(self.reset_frame + 100, channel_address(self.target, CH_READ_POINTER))
        run.read(self.reset_frame + 106, channel_address(self.target, CH_COMMIT_POINTER))

    def _written(self, run):
        return next(access.cycle for access in run.accesses if access.sequence == self.reset.sequence)

    def segments(self, run, channel):
        profile = self.profile(run, channel)
        if channel != self.target or self.reset is None:
            return [Segment(0, profile)]
        return [Segment(0, profile, thin_from=self._written(run) - FRAME_CYCLES)]

    def second_pass(self, run):
        if self.reset is None or run.restarts or not run.uplink.channel_resets:
            return False
        n, channel, _ = run.uplink.channel_resets[0]
        run.restarts[channel] = Segment(FRAME_CYCLES * n + 1, self.profile(run, channel))
        return True

    def retry(self, run):
        if self.reset is not None:
            return None
        # place the write a few cycles after a grant so that the burst is still staging
        grant = next(n for n, index, *_ in run.uplink.grants if index == self.target and n >= 600)
        frame = 500
        while run.access_cycle(frame) < FRAME_CYCLES * grant + 3:
            frame += 1
        self.reset_frame = frame
        return REPLAN

    def summary(self, run):
        written = self._written(run)
        return {"measured": {"written": written,
                             "cleared_at_enable": run.uplink.channel_resets[0][0]}}


# Each case is a channel-reset write and the packets before it, each given by the cycle of its
# second CRC byte relative to the clearing enable T'. Slots count from ten below the top channel.
COMMIT_CASES = (
    ("second CRC byte in t_w", 0, ((-1, b"\x5a"),)),
    ("second CRC byte in T' - 2", 1, ((-2, b"\x5a"),)),
    ("second CRC byte in T' - 3", 2, ((-3, b"\x5a"),)),
    ("visible at T'", 3, ((-4, b"\x5a"),)),
    ("second CRC byte in T'", 4, ((0, b"\x5a"),)),
    ("second CRC byte in T' + 1", 5, ((1, b"\x5a"),)),
    ("removed in t_w", 6, ((-1, bytes(3)),)),
    ("removed, then a packet in t_w", 7, ((-16, bytes(3)), (-1, b"\x5a"))),
    ("shortened in t_w", 8, ((-1, bytes([0x11, 0x22, 0, 0, 0])),)),
    ("visible at T', stream paused", 9, ((-4, b"\x5a"),)),
    ("second CRC byte in t_w, pending marker", 9, ((-1, bytes([0x11, 0x22, 0x33])),)),
)
COMMIT_SUPPRESSED = (6, 7, 8)
COMMIT_SHORTENED = 8
COMMIT_PENDING = 9
COMMIT_KEEP = 2
COMMIT_SPACING = 8


def commit_drop(run):
    # a bit offset that puts every register access in a cycle 9n + 7, so that t_w = T' - 1
    return 64 + run.drop % 8


def clearing_enable(written):
    return (written // FRAME_CYCLES + 1) * FRAME_CYCLES


class ChannelResetCommit(Scenario):
    name = "channel_reset_commit"
    frames = 240
    accounts = True

    def channel_of(self, run, slot):
        return run.build.channels - 10 + slot

    def setup(self, run):
        if run.build.channels < 10:
            raise ValueError(f"{self.name} needs 10 channels")
        run.drop = commit_drop(run)
        frame = 20
        for slot in COMMIT_SUPPRESSED:
            run.write(frame, channel_address(self.channel_of(run, slot), CH_CONTROL), SUPPRESS_ON,
                      f"suppression on, slot {slot}")
            frame += 6
        self.resets = []
        pausing = True
        for label, slot, _ in COMMIT_CASES:
            if slot == COMMIT_SHORTENED:
                run.write(frame, ADDR_SUPPRESS_KEEP, COMMIT_KEEP, f"KEEP {COMMIT_KEEP}")
                frame += COMMIT_SPACING
            if slot == COMMIT_PENDING and pausing:
                run.write(frame, ADDR_UP_MODE, 1, "PRBS payload")
                frame += COMMIT_SPACING
                pausing = False
            control = RESET_SUPPRESS_ON if slot in COMMIT_SUPPRESSED else 0x0003
            self.resets.append(run.write(frame, channel_address(self.channel_of(run, slot), CH_CONTROL),
                                         control, label))
            frame += COMMIT_SPACING
        run.write(frame, ADDR_UP_MODE, 0, "record payload")
        run.read(frame + 6, channel_address(self.channel_of(run, COMMIT_PENDING), CH_COMMIT_POINTER))
        self.last_request = frame + 6

    def writes(self, run):
        """t_w of each case, or None before the downlink is simulated."""
        written = [reset_written(run, request) for request in self.resets]
        return None if None in written else written

    def channel_stream(self, run, channel, phase, segments):
        # an idle byte, then the packet, one byte every third cycle up to its second CRC byte
        cycles, data = [], []
        for (_, slot, packets), written in zip(COMMIT_CASES, self.writes(run) or ()):
            if self.channel_of(run, slot) != channel:
                continue
            for offset, payload in packets:
                end = clearing_enable(written) + offset
                body = b"\x00" + packet_bytes(payload)
                cycles += range(end - 3 * (len(body) - 1), end + 1, 3)
                data += body
        return np.array(cycles, dtype=np.int64), np.array(data, dtype=np.uint8)

    def expected(self, run):
        """The bytes of each clear and the markers sent, by the rule, as (clears, markers)."""
        clears = []
        markers = []
        pending = {}
        for (_, slot, packets), written in zip(COMMIT_CASES, self.writes(run)):
            channel = self.channel_of(run, slot)
            keep = COMMIT_KEEP if slot == COMMIT_SHORTENED else 0
            count = 0
            for offset, payload in packets:
                if clearing_enable(written) + offset > written:
                    continue
                if slot in COMMIT_SUPPRESSED and len(payload) > keep and not any(payload[keep:]):
                    count += keep + 1 if keep else 0
                else:
                    count += len(payload) + 1
            clears.append((clearing_enable(written) // FRAME_CYCLES, channel, count))
            if channel in pending:
                index = pending.pop(channel)
                markers[index] = (channel, MARK_CHANNEL_RESET, markers[index][2] + count)
            else:
                markers.append((channel, MARK_CHANNEL_RESET, count))
            # the record stream is paused over the two resets of this slot alone
            if slot == COMMIT_PENDING:
                pending[channel] = len(markers) - 1
        return clears, markers

    def retry(self, run):
        if self.last_request + 20 > run.frames:
            raise ValueError(f"{self.name} needs {self.last_request + 20} frames")
        written = self.writes(run)
        if written is None or any(clearing_enable(cycle) - cycle != 1 for cycle in written):
            raise RuntimeError(f"channel-reset writes not in the cycle before an enable: {written}")
        clears, markers = self.expected(run)
        if run.uplink.channel_resets != clears:
            raise RuntimeError(f"model clears {run.uplink.channel_resets}, the rule {clears}")
        sent = [marker for marker in decode_uplink(run.uplink_frames())["markers"]
                if marker[1] == MARK_CHANNEL_RESET]
        if sent != markers:
            raise RuntimeError(f"model sends markers {sent}, the rule {markers}")
        return None

    def summary(self, run):
        return {"measured": {"cases": [
            {"case": label, "channel": channel, "written": written, "enable": n, "dropped": dropped}
            for (label, *_), written, (n, channel, dropped)
            in zip(COMMIT_CASES, self.writes(run), run.uplink.channel_resets)]}}


class ChannelResetCommitRandom(Scenario):
    """Random events on every channel and channel resets of the four lowest and four highest.

    Before each reset the channel pauses long enough to send what it holds, and then a random
    event ends a few cycles around the write, so that many clears find a packet committed but
    not yet visible.
    """
    name = "channel_reset_commit_random"
    frames = 1600
    accounts = True
    keep = 1
    traffic_end = 1500
    spacing = 6
    pause = 10

    def targets(self, run):
        return list(range(4)) + list(range(run.build.channels - 4, run.build.channels))

    def suppressed(self, run):
        return self.targets(run)[4:]

    def setup(self, run):
        run.drop = commit_drop(run)
        rng = np.random.default_rng([run.seed, 43])
        frame = 20
        for channel in self.suppressed(run):
            run.write(frame, channel_address(channel, CH_CONTROL), SUPPRESS_ON, f"suppression on {channel}")
            frame += 6
        run.write(frame, ADDR_SUPPRESS_KEEP, self.keep, f"KEEP {self.keep}")
        frame += 20
        self.resets = []
        while frame < self.traffic_end - 20:
            channel = int(rng.choice(self.targets(run)))
            control = RESET_SUPPRESS_ON if channel in self.suppressed(run) else 0x0003
            self.resets.append((channel, run.write(frame, channel_address(channel, CH_CONTROL), control,
                                                   f"channel reset {channel}")))
            frame += self.spacing

    def channel_stream(self, run, channel, phase, segments):
        rng = np.random.default_rng([run.seed, channel, 47])
        builder = StreamBuilder(channel, phase, run.cycles, rng)
        builder.idle(1)
        rate = 1.5 if channel in self.targets(run) else 0.8
        draw = event_draw(0.3)
        for index, request in self.resets:
            written = reset_written(run, request)
            if index != channel or written is None:
                continue
            clear = clearing_enable(written)
            builder.fill(clear - FRAME_CYCLES * self.pause, rate, draw)
            payload, good, _ = draw(rng)
            # a fill that ran past the chosen cycle leaves the reset to the random traffic alone
            try:
                builder.place(payload, good, last=clear + int(rng.integers(-6, 2)))
            except ValueError:
                pass
            builder.idle(1, first=clear + 1)
        builder.fill(FRAME_CYCLES * self.traffic_end, rate, draw)
        return builder.arrays()

    def hidden(self, run):
        """Bytes of each clear committed in the three cycles before it, which are not yet visible."""
        out = []
        for n, index, dropped in run.uplink.channel_resets:
            state = run.uplink.channel_states[index]
            out.append(sum(len(packet) for packet, cycle in zip(state.packets, state.commit_cycles)
                           if FRAME_CYCLES * n - 4 < cycle < FRAME_CYCLES * n))
        return out

    def retry(self, run):
        hits = sum(1 for size in self.hidden(run) if size)
        if hits < 20:
            raise RuntimeError(f"only {hits} clears found a packet committed in the three cycles before them")
        return None

    def summary(self, run):
        hidden = self.hidden(run)
        return {"measured": {"clears": len(hidden),
                             "dropped_bytes": sum(dropped for *_, dropped in run.uplink.channel_resets),
                             "clears_with_hidden_bytes": sum(1 for size in hidden if size),
                             "hidden_bytes": sum(hidden)}}


class PriorityReset(Scenario):
    name = "prio_reset"
    frames = 2000

    def profile(self, run, channel):
        return "backlogged"

    def setup(self, run):
        frame = 30
        for channel in range(8):
            run.write(frame, channel_address(channel, CH_COUNT_SHADOW), 3)
            frame += 6
        run.write(400, ADDR_CONTROL, 0x0002, "priority reset")
        run.read(405, ADDR_ID)
        run.write(700, ADDR_CONTROL, 0x0002, "second priority reset")

    def summary(self, run):
        first = []
        for n in run.uplink.priority_resets:
            after = [grant for grant in run.uplink.grants if grant[0] >= n]
            first.append({"enable": n, "next_grant": after[0][:2] if after else None})
        return {"measured": {"priority_resets": first}}


class PriorityResetShadow(Scenario):
    name = "prio_reset_shadow"
    frames = 240
    transfer = (16, 12)
    # channel 0's new shadow burst and count in each phase
    changes = ((40, 3), (32, 2))
    # enables from channel 0's last grant to the enable at which the reset is pending
    waits = (2, 1)
    # whether the last channel is eligible where the reset ends the transfer
    partner_eligible = (False, True)
    partner_burst = 8

    def __init__(self):
        self.phases = []
        self.partner_from = None
        self.restored = None

    def partner(self, run):
        return run.build.channels - 1

    def profile(self, run, channel):
        return "long" if channel == 0 else "quiet"

    def segments(self, run, channel):
        # the partner starts sending once the first phase is over
        if channel != self.partner(run) or self.partner_from is None:
            return [Segment(0, self.profile(run, channel))]
        return [Segment(0, "quiet"), Segment(self.partner_from, "backlogged")]

    def setup(self, run):
        burst, count = self.transfer
        run.write(30, channel_address(0, CH_BURST_SHADOW), burst)
        run.write(36, channel_address(0, CH_COUNT_SHADOW), count)
        run.write(42, channel_address(self.partner(run), CH_BURST_SHADOW), self.partner_burst)
        for index, phase in enumerate(self.phases, 1):
            new_burst, new_count = self.changes[index - 1]
            run.write(phase["write"], channel_address(0, CH_BURST_SHADOW), new_burst)
            run.write(phase["write"] + 6, channel_address(0, CH_COUNT_SHADOW), new_count)
            run.write(phase["control"], ADDR_CONTROL, 0x0002, f"priority reset {index}")
            run.read(phase["read"], channel_address(0, CH_BURST_ACTIVE), f"BURST_ACTIVE after reset {index}")
            run.read(phase["read"] + 6, channel_address(0, CH_COUNT_ACTIVE), f"COUNT_ACTIVE after reset {index}")
            if index == 1:
                run.write(phase["read"] + 12, channel_address(0, CH_BURST_SHADOW), burst)
                self.restored = run.write(phase["read"] + 18, channel_address(0, CH_COUNT_SHADOW), count)

    def _starts(self, run):
        trace = [(n, state[0]) for n, _, state in run.uplink.sched_trace]
        restarts = set(run.uplink.priority_resets)
        return [n for (_, before), (n, after) in zip(trace, trace[1:])
                if after == 0 and (before != 0 or n in restarts)]

    def _transfer(self, run, start):
        later = [n for n in self._starts(run) if n > start]
        end = later[0] if later else run.frames
        return [(n, length) for n, channel, _, length, *_ in run.uplink.grants if channel == 0 and start <= n < end]

    def _place(self, run, earliest, after_cycle):
        number = len(self.phases) + 1
        burst, count = self.transfer
        for start in self._starts(run):
            grants = [n for n, length in self._transfer(run, start) if length == burst]
            if FRAME_CYCLES * start <= after_cycle or len(grants) != count:
                continue

            # shadow writes with ten bursts left, then the reset pending a few enables after a later grant
            frame = earliest
            while run.access_cycle(frame) <= FRAME_CYCLES * grants[1]:
                frame += 1
            control = frame + 12
            while True:
                pending = run.access_cycle(control) // FRAME_CYCLES + 1
                grant = pending - self.waits[number - 1]
                if pending > grants[-1]:
                    break
                done = grant + STAGE_FRAMES
                eligible = self._has_data(run, self.partner(run), done)
                if grant in grants[2:-1] and eligible == self.partner_eligible[number - 1]:
                    read = control + 6
                    while run.access_cycle(read) <= FRAME_CYCLES * (done + 1):
                        read += 1
                    self.phases.append({"transfer": start, "write": frame, "control": control, "grant": grant,
                                        "done": done, "read": read})
                    return
                control += 1
        raise RuntimeError(f"no place for priority reset {number}")

    def retry(self, run):
        if not self.phases:
            self._place(run, 50, 0)
            self.partner_from = FRAME_CYCLES * (self.phases[0]["done"] + 2)
            return REPLAN
        if len(self.phases) < len(self.changes):
            self._place(run, self.phases[0]["read"] + 24, run.access_of(self.restored).cycle)
            return REPLAN
        self._check(run)
        return None

    def _has_data(self, run, channel, n):
        state = run.uplink.channel_states[channel]
        visible = sum(len(packet) for packet, cycle in zip(state.packets, state.commit_cycles)
                      if cycle <= FRAME_CYCLES * n - COMMIT_CYCLES)
        taken = sum(length for grant, index, _, length, *_ in run.uplink.grants
                    if index == channel and grant + STAGE_FRAMES <= n)
        return visible > taken

    def _check(self, run):
        # refuse vectors that miss the case
        uplink = run.uplink
        active = {n: state[0] for n, _, state in uplink.sched_trace}
        granted = {n: (channel, fill) for n, channel, _, _, fill, _ in uplink.grants}
        values = read_values(run)
        for number, phase in enumerate(self.phases, 1):
            burst, count = self.changes[number - 1]
            done = phase["done"]
            problems = []
            if done not in uplink.priority_resets:
                problems.append(f"it ended at enables {uplink.priority_resets}")
            if active.get(done - 1) != 0 or granted.get(phase["grant"]) != (0, False):
                problems.append("channel 0 was not in a transfer")
            if granted.get(done) != (0, False) or self._transfer(run, done) != [
                    (done + STAGE_FRAMES * step, burst) for step in range(count)]:
                problems.append(f"channel 0's next transfer was not {count} bursts of {burst}")
            reads = (values[f"BURST_ACTIVE after reset {number}"], values[f"COUNT_ACTIVE after reset {number}"])
            if reads != (burst, count):
                problems.append(f"BURST_ACTIVE and COUNT_ACTIVE read {reads}")
            wanted = self.partner_eligible[number - 1]
            if self._has_data(run, self.partner(run), done) != wanted:
                problems.append(f"channel {self.partner(run)} {'was not' if wanted else 'was'} eligible")
            if problems:
                raise RuntimeError(f"priority reset {number} at enable {done}: " + ", ".join(problems))

    def summary(self, run):
        return {"measured": {"phases": self.phases, "partner": self.partner(run)}}


class AlignerSlip(Scenario):
    name = "aligner_slip"
    frames = 3000
    slip = 37

    def profile(self, run, channel):
        return "light" if channel == 0 else "quiet"


class FcRelock(Scenario):
    name = "fc_relock"
    frames = 7000
    fc_rate = 0.3

    def profile(self, run, channel):
        return "light" if channel == 0 else "quiet"

    def setup(self, run):
        rng = np.random.default_rng([run.seed, 9])
        frame = 100
        count = 0
        while count < 104 and frame < run.frames - 100:
            position = run.bit_of_frame(frame) + int(rng.integers(0, FRAME_BITS))
            if count % 2 == 0:
                amount = int(rng.integers(1, FRAME_BITS))
                run.slips.append((position, amount if rng.random() < 0.5 else -amount))
            else:
                run.bursts.append((position, 12 * FRAME_BITS))
            count += 1
            frame += 64

    def place_slip(self, run):
        pass


class Efficiency(Scenario):
    name = "efficiency"
    frames = 6000
    warmup = 500

    def profile(self, run, channel):
        return "backlogged"

    def summary(self, run):
        return {"measured": {"data_share": round(run.data_share(self.warmup), 5),
                             "from_frame": self.warmup, "target": 0.97}}


class Ber(Scenario):
    name = "ber"
    frames = 200000
    ber = 1e-3

    def profile(self, run, channel):
        return "quiet"

    def summary(self, run):
        return {"measured": {"unlocks": sum(1 for period in run.receiver.periods if period.unlocked)}}


class Burst32(Scenario):
    name = "burst32"
    frames = 3000
    burst = 32

    def profile(self, run, channel):
        return "backlogged"

    def setup(self, run):
        frame = 30
        for channel in range(run.build.channels):
            run.write(frame, channel_address(channel, CH_BURST_SHADOW), self.burst)
            frame += 6
            run.write(frame, channel_address(channel, CH_COUNT_SHADOW), 8)
            frame += 6
        self.configured = frame + 20

    def summary(self, run):
        return {"measured": {"data_share": round(run.data_share(self.configured), 5),
                             "idle_share": round(run.idle_share(self.configured), 5),
                             "from_frame": self.configured,
                             "fill_bursts": run.uplink.fill_bursts}}


class Burst64(Burst32):
    name = "burst64"
    burst = 64


def configure_bursts(run, burst, frame=30):
    for channel in range(run.build.channels):
        run.write(frame, channel_address(channel, CH_BURST_SHADOW), burst)
        frame += 6
    return frame


class DedBurst32(Ded):
    name = "ded_burst32"

    def setup(self, run):
        configure_bursts(run, 32)


# short enough for the synthesized netlist
class DedShort(Ded):
    name = "ded_short"
    frames = 300
    first_read = 20
    flips_after = (40, 100)


class CoreResetBurst32(CoreReset):
    name = "core_reset_burst32"

    def setup(self, run):
        configure_bursts(run, 32)
        self.reset = run.write(600, ADDR_CONTROL, 0x0001, "uplink core reset")
        run.read(606, ADDR_ID)


class ChannelResetQueued(ChannelReset):
    name = "channel_reset_queued"
    others_until = 300

    # the others fill the link while the target's region fills, then stop, so the target
    # drains alone with one burst sending and the next one staging
    def profile(self, run, channel):
        return "backlogged" if channel == self.target else "quiet"

    def segments(self, run, channel):
        if channel == self.target:
            return super().segments(run, channel)
        if channel < self.target + 8:
            return [Segment(0, "backlogged"), Segment(FRAME_CYCLES * self.others_until, "quiet")]
        return [Segment(0, "quiet")]

    def retry(self, run):
        if self.reset is not None:
            return None
        # write just after a grant that follows the target's previous grant by the staging time,
        # so that the previous burst is still being sent
        grants = [n for n, index, *_ in run.uplink.grants if index == self.target]
        grant = next(n for before, n in zip(grants, grants[1:])
                     if n >= self.others_until + 100 and n - before == STAGE_FRAMES)
        frame = self.others_until
        while run.access_cycle(frame) < FRAME_CYCLES * grant + 3:
            frame += 1
        self.reset_frame = frame
        return REPLAN


class FalseResync(Scenario):
    name = "false_resync"
    frames = 2000

    def profile(self, run, channel):
        return "pattern" if channel == 0 else "quiet"

    def setup(self, run):
        self.reset = run.write(300, channel_address(0, CH_CONTROL), 0x0003,
                               "channel reset mid-packet")

    def summary(self, run):
        if not run.uplink.channel_resets:
            return {}
        n = run.uplink.channel_resets[0][0]
        commits = run.uplink.channel_states[0].commit_cycles
        after = [cycle for cycle in commits if cycle > FRAME_CYCLES * n]
        bad = [cycle for cycle in run.uplink.channel_states[0].bad_events if cycle > FRAME_CYCLES * n]
        return {"measured": {"cleared_at_enable": n,
                             "first_commit_after": after[0] if after else None,
                             "bad_packets_after": len(bad)}}


class SeuReads(AllChannels):
    """Backlogged channels, fast commands and a register read every 150 frames."""
    frames = 9000
    fc_rate = 0.1

    def setup(self, run):
        frame = 100
        while frame < run.frames - 40:
            run.read(frame, (ADDR_ID, ADDR_VERSION, ADDR_BUILD)[frame % 3])
            frame += 150


class SeuAlarm(AllChannels):
    name = "seu_alarm"
    frames = 3000
    fc_rate = 0.1
    interval_frame = 40
    status_at_least = 2
    broadcast = True

    def __init__(self):
        self.clean_clear = None
        self.coincident_clear = None

    def setup(self, run):
        if not run.upsets:
            raise ValueError("the seu_alarm scenario needs an upset plan")
        run.write(self.interval_frame, ADDR_STATUS_INTERVAL, 64, "status interval at its minimum")
        self.first_free = self.interval_frame + 8
        if self.broadcast:
            self.first_free = self._broadcast(run, self.interval_frame + 5)
        self.alarm_clears(run)

    def alarm_clears(self, run):
        if self.clean_clear is None:
            return
        run.write(self.clean_clear[0], ADDR_CONTROL, 0x0004, "alarm clear after the last upset")
        run.write(self.coincident_clear[0], ADDR_CONTROL, 0x0004, "alarm clear with a disagreement")
        run.read(self.clean_clear[0] + 8, ADDR_SEU_STATUS)

    def _broadcast(self, run, frame):
        """A 16-byte broadcast on every line, sent 14 times, so that it goes out through most of the run."""
        data = [(0x35 * k + 0x0B) & 0xFF for k in range(16)]
        words = [(BCAST_ADDR_DATA_BASE + k, word, f"broadcast data {k}") for k, word in enumerate(data_words(data)[:8])]
        low, high = bcast_mask_words((1 << run.build.channels) - 1)
        for address, value, label in words + [
                (BCAST_ADDR_CONTROL, control_value(len(data), 13), "broadcast control"),
                (BCAST_ADDR_MASK_LOW, low, "broadcast mask low"), (BCAST_ADDR_MASK_HIGH, high, "broadcast mask high"),
                (BCAST_ADDR_LAUNCH, 4, "broadcast launch"), (BCAST_ADDR_START, 1, "broadcast start")]:
            run.write(frame, address, value, label)
            frame += REQUEST_FRAMES
        return frame + 3

    def _frame_at(self, run, cycle):
        """Last frame whose request has its register access in cycle or before, if one is free."""
        frame = (cycle - run.access_cycle(0)) // FRAME_CYCLES - 2
        while run.access_cycle(frame + 1) <= cycle:
            frame += 1
        if frame < self.first_free or frame > run.frames - 20:
            return None
        return frame

    def _place(self, run):
        # A clear with its access after the last disagreement before a status
        # enable shows there as a clear flag. A second clear with its access in
        # the cycle of such a last disagreement must leave the flag set.
        events = run.monitor.events
        for n, _ in run.uplink.statuses:
            horizon = FRAME_CYCLES * n - ALARM_LATENCY
            before = [cycle for cycle in events if cycle <= horizon]
            if not before:
                continue
            last = before[-1]
            if self.clean_clear is None:
                frame = self._frame_at(run, horizon)
                if frame is not None and run.access_cycle(frame) > last:
                    self.clean_clear = (frame, n)
                    continue
            if self.coincident_clear is None:
                frame = self._frame_at(run, last)
                if (frame is not None and run.access_cycle(frame) == last
                        and (self.clean_clear is None or frame > self.clean_clear[0] + 16)):
                    self.coincident_clear = (frame, n)
            if self.clean_clear and self.coincident_clear:
                return
        if self.clean_clear is not None:
            # In a short run no status enable may have its last disagreement in a cycle that a request
            # reaches. The second clear then meets another disagreement, and only the comparison of
            # seu_alarm_o in every cycle shows that the alarm stays set.
            for cycle in events:
                frame = self._frame_at(run, cycle)
                if frame is not None and run.access_cycle(frame) == cycle and frame > self.clean_clear[0] + 16:
                    self.coincident_clear = (frame, None)
                    return
        raise RuntimeError("no status enables leave room for both alarm clears")

    def retry(self, run):
        if self.clean_clear is None:
            self._place(run)
            return REPLAN
        if self.broadcast:
            jobs = run.bcast.jobs
            if len(jobs) != 1 or jobs[0].cut is not None or jobs[0].end >= run.cycles - FRAME_CYCLES:
                raise RuntimeError("the broadcast did not go out whole during the upsets")
        flags = {n: message[4] for n, message in run.uplink.statuses}
        raised = sum(1 for value in flags.values() if value & 2)
        clears = sorted(access.cycle for access in run.accesses if access.address == ADDR_CONTROL)
        if (raised < self.status_at_least or flags[self.clean_clear[1]] & 2
                or (self.coincident_clear[1] is not None and not flags[self.coincident_clear[1]] & 2)
                or len(clears) != 2):
            raise RuntimeError("the alarm clears did not land as placed")
        return None

    def summary(self, run):
        flags = [message[4] for _, message in run.uplink.statuses]
        return {"measured": {"status_messages": len(flags),
                             "status_alarm_set": sum(1 for value in flags if value & 2),
                             "clean_clear": self.clean_clear, "coincident_clear": self.coincident_clear}}


class SeuCounters(AllChannels):
    name = "seu_counters"
    frames = 2000
    unit_count = 4

    def setup(self, run):
        if not run.upsets:
            raise ValueError("the seu_counters scenario needs an upset plan")
        # the counters are cleared after the synchronizer upsets, which come first
        settled = max((upset.cycle for upset in run.upsets if upset.stage != STAGE_COPY), default=0) + 16
        frame = 40
        while run.access_cycle(frame) < settled:
            frame += 1
        # the ingest counter and the units that the plan upsets most between the clears and the reads
        first = run.access_cycle(frame + 6 * self.unit_count)
        last = run.access_cycle(run.frames - 20 - 6 * self.unit_count)
        hits = {}
        for upset in run.upsets:
            if upset.stage == STAGE_COPY and first < upset.cycle < last and upset.unit != 0:
                hits[upset.unit] = hits.get(upset.unit, 0) + 1
        ranked = sorted(hits, key=lambda unit: (-hits[unit], unit))
        self.units = tuple([0] + sorted(ranked[:self.unit_count - 1]))
        for unit in self.units:
            run.write(frame, ADDR_SEU_BASE + unit, 0, f"clear SEU counter {unit}")
            frame += 6
        frame = run.frames - 20 - 6 * len(self.units)
        for unit in self.units:
            run.read(frame, ADDR_SEU_BASE + unit, f"read SEU counter {unit}")
            frame += 6

    def _counts(self, run):
        counts = {}
        for _, reply in run.uplink.replies:
            address = (reply[3] << 8) | reply[4]
            if reply[2] == CMD_READ and ADDR_SEU_BASE <= address < ADDR_CHANNEL_BASE:
                counts[address - ADDR_SEU_BASE] = (reply[5] << 8) | reply[6]
        return counts

    def retry(self, run):
        counts = self._counts(run)
        if len(counts) != len(self.units) or not all(counts.values()):
            raise RuntimeError(f"the SEU counter reads would not show every unit counting: {counts}")
        return None

    def summary(self, run):
        return {"measured": {"seu_counters": self._counts(run)}}


SCENARIOS = {scenario.name: scenario for scenario in (
    RandomMix, EndToEndOneChannel, AllChannels, ScRoundtrip, PreemptSpan, ShadowWrite, SlipInSc,
    Ded, CoreReset, ChannelReset, PriorityReset, AlignerSlip, FcRelock, Efficiency, Ber, Burst32,
    Burst64, DedBurst32, DedShort, CoreResetBurst32, ChannelResetQueued, FalseResync, SeuAlarm,
    SeuCounters)}
SCENARIOS.update({scenario.name: scenario for scenario in (
    PriorityResetShadow, ChannelResetCommit, ChannelResetCommitRandom)})


# staging ring words

@dataclass
class RingTarget:
    after: int
    kind: str
    word: int
    bank_word: int = None


class DedRing(Scenario):
    name = "ded_ring"
    frames = 1400
    losses = True
    burst = None
    min_words = 10
    flag_shows = False
    targets = (
        RingTarget(300, "double", 1),
        RingTarget(450, "check", 5),
        RingTarget(600, "double", 3, bank_word=8),
        RingTarget(750, "double", 4, bank_word=4),
        RingTarget(900, "past", 0),
        RingTarget(1150, "single", 6),
    )

    def profile(self, run, channel):
        return "backlogged"

    def setup(self, run):
        self.placed = 0
        self.cut = None
        self.bursts = []
        if self.burst is not None:
            configure_bursts(run, self.burst)
        run.read(run.frames - 50, ADDR_SEU_BASE + STAGE_UNIT, "read SEU_STAGE")

    def second_pass(self, run):
        if self.placed == len(self.targets):
            return False
        target = self.targets[self.placed]
        rng = np.random.default_rng([run.seed, 17, self.placed])
        bursts = list(zip(run.uplink.grants, run.uplink.allocations))

        # a cut burst gets its ring flips in the pass after its bank flips, from the cut record's timing
        if self.cut is not None:
            grant, allocation = next(pair for pair in bursts if pair[0][:2] == self.cut)
            flips = self._ring_flips(run, target, rng, grant, allocation)
            if flips is None:
                raise RuntimeError(f"the ring word of the cut burst at enable {self.cut[0]} is read too early")
            self._done(run, target, grant, flips)
            return True

        used = {(n, channel) for n, channel, _ in self.bursts}
        for grant, allocation in bursts:
            n, channel, start, length, _, stores = grant
            if n < target.after or (n, channel) in used or allocation[4] < self.min_words:
                continue
            if target.bank_word is not None:
                # an old, whole bank word, flipped before the grant as in Ded
                cycle = FRAME_CYCLES * n - 4
                if stores[target.bank_word] > cycle - 200:
                    continue
                words = run.build.region // 8
                flat = channel * words + (start // 8 + target.bank_word) % words
                for bit in rng.choice(CODE_BITS, 2, replace=False):
                    run.flips.append((cycle, flat, int(bit)))
                self.cut = (n, channel)
                return True
            if self.flag_shows and target.kind in ("double", "check") and not self._flag_shows(run, n, channel):
                continue
            flips = (self._past_flips(run, rng, grant, allocation) if target.kind == "past"
                     else self._ring_flips(run, target, rng, grant, allocation))
            if flips is not None:
                self._done(run, target, grant, flips)
                return True
        raise RuntimeError(f"no burst after frame {target.after} for the {target.kind} ring flip")

    # the channel's next record with a packet start has no start flag of its own
    def _flag_shows(self, run, n, channel):
        later = [record for record in run.uplink.data_records if record[1] == channel and record[2] > n]
        first = next((record for record in later if record[6]), None)
        return first is not None and not first[5] and first[0] < run.frames - 100

    def _done(self, run, target, grant, flips):
        run.word_flips += flips
        self.bursts.append((grant[0], grant[1], target.kind))
        self.placed += 1
        self.cut = None

    def _ring_flips(self, run, target, rng, grant, allocation):
        n, channel, start, length, _, _ = grant
        offset = start % 8
        done = FRAME_CYCLES * (n + STAGE_FRAMES)
        window = run.uplink.ring.windows.get((n, channel, target.word))
        if window is None or window[0] <= done + 1:
            return None
        record = length if target.bank_word is None else 8 * target.bank_word - offset
        positions = [byte for byte in range(8) if 0 <= 8 * target.word + byte - offset < record]
        data_bits = [8 * (7 - byte) + bit for byte in positions for bit in range(8)]
        if not data_bits:
            # the word holds no record byte
            bits = rng.choice(WORD_DATA_BITS, 2, replace=False)
        elif target.kind == "check":
            bits = [rng.choice(data_bits), rng.integers(WORD_DATA_BITS, CODE_BITS)]
        elif target.kind == "single":
            bits = [rng.choice(data_bits)]
        else:
            bits = rng.choice(data_bits, 2, replace=False)
        cycle = (done + window[0]) // 2
        index = (allocation[3] + target.word) % RING_WORDS
        return [(cycle, ACT_RING, index, int(bit)) for bit in bits]

    def _past_flips(self, run, rng, grant, allocation):
        # The word after the burst's last word is read by the take into that last word, when
        # at least four record bytes lie in it. It is the next burst's first word, so the
        # flips are undone after that read and before the next burst loads the word.
        n, channel, start, length, _, _ = grant
        first_word, words = allocation[3], allocation[4]
        ring = run.uplink.ring
        window = ring.windows.get((n, channel, words))
        release = ring.releases.get((n, channel))
        following = [later for later in run.uplink.allocations if later[0] > n]
        if window is None or release is None or not following:
            return None
        index = (first_word + words) % RING_WORDS
        written = FRAME_CYCLES * (following[0][0] + STAGE_FRAMES)
        if ((start % 8) + length - 8 * (words - 1) < 4 or following[0][3] != index
                or written > window[0] - 1 or FRAME_CYCLES * release <= window[1]):
            return None
        bits = rng.choice(WORD_DATA_BITS, 2, replace=False)
        return ([(window[0] - 1, ACT_RING, index, int(bit)) for bit in bits]
                + [(window[1] + 1, ACT_RING, index, int(bit)) for bit in bits])

    def summary(self, run):
        ring = run.uplink.ring
        return {"measured": {"ring_bursts": [list(burst) for burst in self.bursts],
                             "ring_damaged": [list(entry) for entry in ring.damaged],
                             "ring_errors": len(ring.errors),
                             "ded_cuts": len(run.uplink.ded_cuts)}}


class DedRingBurst32(DedRing):
    name = "ded_ring_burst32"
    burst = 32
    min_words = 5
    flag_shows = True
    targets = (
        RingTarget(300, "double", 1),
        RingTarget(400, "double", 2),
        RingTarget(500, "check", 3),
        RingTarget(600, "double", 2, bank_word=4),
        RingTarget(700, "double", 4),
        RingTarget(800, "double", 2, bank_word=2),
        RingTarget(900, "past", 0),
        RingTarget(1000, "double", 3),
        RingTarget(1150, "single", 2),
    )


class DedRingCoreReset(DedRing):
    name = "ded_ring_core_reset"
    frames = 1200
    losses = False
    targets = (
        RingTarget(300, "double", 1),
        RingTarget(600, "reset", 5),
    )
    reset_frame = None

    def setup(self, run):
        super().setup(run)
        self.reset = None
        self.reset_enable = None
        if self.reset_frame is not None:
            self.reset = run.write(self.reset_frame, ADDR_CONTROL, 0x0001, "uplink core reset")

    def segments(self, run, channel):
        profile = self.profile(run, channel)
        if self.reset is None:
            return [Segment(0, profile)]
        written = next(access.cycle for access in run.accesses if access.sequence == self.reset.sequence)
        enable = (written // FRAME_CYCLES + 1) * FRAME_CYCLES
        return [Segment(0, profile, thin_from=written - FRAME_CYCLES), Segment(enable + 1, profile)]

    def second_pass(self, run):
        if self.placed == len(self.targets) or self.targets[self.placed].kind != "reset":
            return super().second_pass(run)

        # a damaged record that fills its payload to the end has its marker chosen at the
        # next enable, which the core reset takes first
        target = self.targets[self.placed]
        rng = np.random.default_rng([run.seed, 17, self.placed])
        used = {(n, channel) for n, channel, _ in self.bursts}
        for grant, allocation in zip(run.uplink.grants, run.uplink.allocations):
            n, channel = grant[:2]
            end = run.uplink.ring.ends.get((n, channel))
            if n < target.after or (n, channel) in used or end is None or end[1] != PAYLOAD_BYTES:
                continue
            flips = self._ring_flips(run, target, rng, grant, allocation)
            if flips is not None:
                self._done(run, target, grant, flips)
                self.reset_enable = end[0] + 1
                return True
        raise RuntimeError(f"no record after frame {target.after} that ends with its payload")

    def retry(self, run):
        if self.reset_enable is None:
            raise RuntimeError("the damaged record for the core reset was not placed")
        if self.reset is None:
            frame = self.reset_enable - 40
            while run.access_cycle(frame) < FRAME_CYCLES * (self.reset_enable - 1):
                frame += 1
            self.reset_frame = frame
            return REPLAN
        if run.uplink.core_resets != [self.reset_enable]:
            raise RuntimeError(f"core reset at {run.uplink.core_resets}, not at enable {self.reset_enable}")
        return None

    def summary(self, run):
        out = super().summary(run)
        out["measured"]["core_resets"] = run.uplink.core_resets
        return out


SCENARIOS[DedRing.name] = DedRing
SCENARIOS[DedRingBurst32.name] = DedRingBurst32
SCENARIOS[DedRingCoreReset.name] = DedRingCoreReset


# payload modes, downlink PRBS check and bank counters

class UpMode(Scenario):
    name = "up_mode"
    frames = 1200
    switches = ((200, 1), (300, 0), (400, 2), (480, 3), (580, 1), (640, 2), (700, 1), (760, 0))

    def profile(self, run, channel):
        return ("backlogged", "light", "random", "quiet")[channel % 4]

    def setup(self, run):
        # Downlink frames then end six cycles before an enable, so the looped-back
        # frame is the same wherever the payload takes it within the frame.
        run.drop = 40 + run.drop % 8
        run.read(100, ADDR_ID)
        for frame, mode in self.switches:
            run.write(frame, ADDR_UP_MODE, mode, f"payload mode {mode}")
        run.read(230, ADDR_UP_MODE)
        run.read(240, ADDR_BUILD)
        run.read(430, ADDR_UP_MODE)

        # more replies than the queue holds while the stream is paused
        for frame in range(590, 620, 6):
            run.read(frame, ADDR_VERSION)
        run.read(800, counter_address("SC_LOST"))
        run.read(806, ADDR_UP_MODE)

    def summary(self, run):
        modes = run.uplink.payload_modes
        changes = [(n, mode) for n, mode in enumerate(modes) if n and mode != modes[n - 1]]
        return {"measured": {"mode_changes": changes, "sc_lost": len(run.uplink.queue.lost_cycles)}}


class SchedStatus(Scenario):
    name = "sched_status"
    frames = 1600
    window = (300, 1400)

    def __init__(self):
        self.candidates = None
        self.pause = None
        self.confirmed = False

    def profile(self, run, channel):
        return "backlogged"

    def setup(self, run):
        frame = 30
        for channel in range(run.build.channels):
            run.write(frame, channel_address(channel, CH_COUNT_SHADOW), 3)
            frame += 6
        run.write(frame, ADDR_STATUS_INTERVAL, 64, "frequent status messages")
        rng = np.random.default_rng([run.seed, 6])
        frame += 20
        start = run.frames if self.pause is None else self._request_frame(run, self.pause)
        while frame <= min(start - 5, run.frames - 60):
            run.read(frame, ADDR_ID)
            frame += int(rng.integers(10, 30))
        if self.pause is None:
            return

        # a priority record started in the last record payload stays cut for the whole pause
        run.write(start, ADDR_UP_MODE, 1, "pause the record stream")
        if self.confirmed:
            run.read(start + 10, ADDR_SCHED_STATUS)
            run.read(start + 16, ADDR_SCHED_STATUS)
        run.write(start + 30, ADDR_UP_MODE, 0, "resume the record stream")
        frame = start + 40
        while frame < run.frames - 60:
            run.read(frame, ADDR_ID)
            frame += int(rng.integers(10, 30))

    def _request_frame(self, run, enable):
        # the mode write loads at the enable after the payload of the cut record
        frame = enable - 8
        while run.access_cycle(frame) < FRAME_CYCLES * enable:
            frame += 1
        return frame

    def retry(self, run):
        if self.candidates is None:
            accesses = [access.cycle for access in run.accesses]
            self.candidates = []
            for n, offset, waiting, queued, kind, length in run.uplink.boundaries:
                if not (self.window[0] <= n < self.window[1] and waiting and kind == KIND_PRIORITY
                        and offset + length > PAYLOAD_BYTES):
                    continue
                written = run.access_cycle(self._request_frame(run, n))
                if not any(written - 5 * FRAME_CYCLES < cycle <= written for cycle in accesses):
                    self.candidates.append(n)
        elif self.confirmed:
            return None
        elif self._frozen(run):
            self.confirmed = True
            return REPLAN
        if not self.candidates:
            raise RuntimeError("no priority record to cut with a pause")
        self.pause = self.candidates.pop(0)
        return REPLAN

    def _frozen(self, run):
        trace = {n: (mode, state) for n, mode, state in run.uplink.sched_trace}
        mode, state = trace[self.pause]
        if mode != 0 or trace[self.pause + 1][0] != 1:
            return False
        saved = state[2]
        if saved is None or saved[0] != 1:
            return False
        reads = [trace[n] for n in range(self.pause + 12, self.pause + 24)]
        return all(mode == 1 and state[0] is not None and state[2] == saved for mode, state in reads)

    def summary(self, run):
        return {"measured": {"pause_enable": self.pause, "preemptions": run.uplink.preemptions}}


class DlPrbs(Scenario):
    name = "dl_prbs"
    frames = 1200
    # transmitted frame and user bit (0 is dl_user_o[23]) sent inverted
    pattern_errors = ((300, 23), (420, 0), (421, 12), (600, 5), (601, 5))
    # transmitted frame and frame bit inverted on the line, each corrected by the decoder
    line_flips = ((350, 9), (360, 30), (370, 70), (380, 3))

    def profile(self, run, channel):
        return "light" if channel == 0 else "quiet"

    def setup(self, run):
        self.enable = run.write(40, ADDR_DL_CONTROL, 1, "PRBS check on")
        run.read(200, counter_address("DL_PRBS"))
        run.read(206, ADDR_DL_CONTROL)
        run.read(500, counter_address("DL_PRBS"))
        run.read(506, counter_address("DL_CORRECTED"))
        run.write(520, counter_address("DL_PRBS"), 0, "clear DL_PRBS")
        run.read(560, counter_address("DL_PRBS"))
        run.read(700, counter_address("DL_PRBS"))

    def user_bits(self, run, user):
        state = int(np.random.default_rng([run.seed, 12]).integers(1, 1 << 23))
        words = prbs23_words(len(user), state)
        for frame, bit in self.pattern_errors:
            words[frame] ^= 1 << (23 - bit)
        return np.array(words, dtype=np.int64)

    def line_errors(self, run, bits):
        for frame, bit in self.line_flips:
            bits[run.bit_of_frame(frame) + bit] ^= 1

    def summary(self, run):
        events = run.registers.prbs_check.events(run.registers.dl_writes, run.cycles)
        return {"measured": {"dl_prbs_events": len(events)}}


class DlPrbsGap(DlPrbs):
    name = "dl_prbs_gap"
    frames = 1400
    # an uncorrectable codeword and a rejected header, each a gap in the checked stream
    gap_flips = ((800, 10), (800, 20), (900, 0), (900, 1))

    def setup(self, run):
        super().setup(run)
        run.read(860, counter_address("DL_PRBS"))
        run.read(960, counter_address("DL_PRBS"))
        run.write(1000, ADDR_DL_CONTROL, 0, "PRBS check off")
        self.resume = run.write(1060, ADDR_DL_CONTROL, 1, "PRBS check on again")
        run.read(1120, counter_address("DL_PRBS"))
        run.read(1126, counter_address("DL_UNCORRECTABLE"))

    def user_bits(self, run, user):
        words = super().user_bits(run, user)

        # the last user bit of the first frame checked after the gap is checked
        written = run.access_cycle(self.resume.frame)
        frame = self.resume.frame
        while (run.bit_of_frame(frame) + 71) // 8 + 3 <= written:
            frame += 1
        words[frame] ^= 1
        return words

    def line_errors(self, run, bits):
        super().line_errors(run, bits)
        for frame, bit in self.gap_flips:
            bits[run.bit_of_frame(frame) + bit] ^= 1

    def retry(self, run):
        bad = [frame for frame in run.delivered if not frame.good]
        if len(bad) != 2:
            raise RuntimeError(f"{len(bad)} bad downlink frames, expected the two gaps")
        return None


class Sbe(Scenario):
    name = "sbe"
    frames = 3400
    source = 0
    blank = 5
    quiet_from = 300

    def profile(self, run, channel):
        return "light" if channel < 4 and channel != self.source else "quiet"

    def segments(self, run, channel):
        if channel == self.source:
            return [Segment(0, "light"), Segment(FRAME_CYCLES * self.quiet_from, "quiet")]
        return [Segment(0, self.profile(run, channel))]

    def setup(self, run):
        for frame in (200, 1850, 3300):
            run.read(frame, counter_address("SRAM_SBE"))
            run.read(frame + 6, counter_address("SRAM_DED"))
        run.write(3320, counter_address("SRAM_SBE"), 0, "clear SRAM_SBE")
        run.read(3340, counter_address("SRAM_SBE"))

    def second_pass(self, run):
        if run.flips:
            return False
        words = run.build.region // 8
        source = run.uplink.channel_states[self.source]
        consumed = source.read // 8
        if source.read >= run.build.region or consumed < 8:
            raise RuntimeError("the source channel must end its first lap read out")
        rng = np.random.default_rng([run.seed, 13])
        picked = rng.choice(np.arange(1, consumed - 1), 3, replace=False)
        bits = rng.choice(72, 4, replace=False)
        first = FRAME_CYCLES * 450 + 5
        again = FRAME_CYCLES * 1900 + 5

        # single errors in read-out words, one of them twice after its correction
        for word, bit in zip(picked, bits):
            run.flips.append((first, self.source * words + int(word), int(bit)))
        run.flips.append((again, self.source * words + int(picked[0]), int(bits[3])))

        # words never written since reset are not counted
        run.flips.append((first, self.blank * words + 3, int(bits[0])))
        run.flips.append((first, self.blank * words + 7, int(bits[1])))
        run.flips.append((first, self.blank * words + 7, int(bits[2])))
        return True


# poisoned ingest words and priority-queue entries

def flip_pair(rng, poison=False):
    while True:
        bits = sorted(int(bit) for bit in rng.choice(72, 2, replace=False))
        if (syndrome(bits) == POISON) == poison:
            return bits


class DedIngest(Scenario):
    name = "ded_ingest"
    frames = 3000
    # channel, first frame, whether the pair reads as poisoned without being counted, and the
    # bursts that the word must cut (none for a flip between words, which the next byte cleans)
    open_flips = ((2, 500, False, 1), (9, 1000, True, 1), (10, 1050, False, 0), (17, 1100, False, 2))
    rollback_flip = (5, 1400)
    # channel, kind and frame of flips of one bit
    single_flips = ((13, ACT_OPEN, 1700), (13, ACT_ROLLBACK, 1760), (20, ACT_OPEN, 1820),
                    (6, ACT_ROLLBACK, 1880), (2, ACT_ROLLBACK, 1940))
    candidates = 40

    def profile(self, run, channel):
        if channel in (flip[0] for flip in self.open_flips):
            # packets of a few bytes leave a word open across several commits
            return "tiny" if channel == self.open_flips[-1][0] else "light"
        if channel == self.rollback_flip[0]:
            return "light_bad"
        return ("random", "backlogged", "light", "dirty")[channel % 4]

    def setup(self, run):
        run.read(100, ADDR_SEU_BASE + INGEST_UNIT, "read SEU_INGEST before the flips")
        run.read(run.frames - 60, ADDR_SEU_BASE + INGEST_UNIT, "read SEU_INGEST after the flips")
        run.read(run.frames - 54, ADDR_SEU_STATUS)

    def _quiet(self, run, channel, first):
        """Cycles from cycle first with no byte of the channel nearby and no burst of it staging."""
        arrivals = np.asarray(run.front_end[channel][0], dtype=np.int64)
        staging = [FRAME_CYCLES * n for n, index, *_ in run.uplink.grants if index == channel]
        cycle = first
        found = 0
        while cycle < run.cycles - FRAME_CYCLES * 200 and found < self.candidates:
            near = np.abs(arrivals - cycle) <= BYTE_GUARD + 1
            busy = any(start - 2 <= cycle <= start + FRAME_CYCLES * STAGE_FRAMES + 2 for start in staging)
            if not near.any() and not busy:
                yield cycle
                found += 1
                cycle += 4 * FRAME_CYCLES
            else:
                cycle += 1

    def _try(self, run, flips):
        run.word_flips = flips
        try:
            run.simulate_uplink()
        except ModelError:
            return False
        return True

    def _cuts_after(self, run, channel, cycle):
        return sum(1 for n, index, _ in run.uplink.word_poison.cuts if index == channel and FRAME_CYCLES * n > cycle)

    def _open_works(self, run, channel, cycle, cuts):
        outcome = (cycle, channel, ACT_OPEN, "poisoned" if cuts else "empty")
        found = self._cuts_after(run, channel, cycle)
        return (outcome in [entry[:4] for entry in run.uplink.word_poison.log]
                and (found >= cuts if cuts else found == 0))

    def _rollback_works(self, run, channel, cycle):
        copied = [entry for entry in run.uplink.word_poison.log
                  if entry[1:4] == (channel, ACT_ROLLBACK, "rolled back") and entry[0] > cycle]
        return bool(copied) and copied[0][4] % 8 != 0 and self._cuts_after(run, channel, copied[0][0]) > 0

    def second_pass(self, run):
        if run.word_flips:
            return False
        rng = np.random.default_rng([run.seed, 14])
        placed = []
        self.placed = []
        for channel, first, poison, cuts in self.open_flips:
            bits = flip_pair(rng, poison)
            for cycle in self._quiet(run, channel, FRAME_CYCLES * first):
                flips = placed + [(cycle, ACT_OPEN, channel, bit) for bit in bits]
                if self._try(run, flips) and self._open_works(run, channel, cycle, cuts):
                    placed = flips
                    self.placed.append((cycle, ACT_OPEN, channel, cuts))
                    break
            else:
                raise RuntimeError(f"no cycle to poison the open word of channel {channel}")

        # the roll-back word is poisoned between a packet end and a bad packet
        channel, first = self.rollback_flip
        bits = flip_pair(rng)
        state = run.uplink.channel_states[channel]
        ends = sorted(state.commit_cycles + state.bad_events)
        tried = 0
        for bad in state.bad_events:
            if bad < FRAME_CYCLES * first or tried >= self.candidates:
                continue
            before = [end for end in ends if end < bad]
            if not before:
                continue
            cycle = next(self._quiet(run, channel, before[-1] + 1), None)
            if cycle is None or not before[-1] < cycle < bad:
                continue
            tried += 1
            flips = placed + [(cycle, ACT_ROLLBACK, channel, bit) for bit in bits]
            if self._try(run, flips) and self._rollback_works(run, channel, cycle):
                placed = flips
                self.placed.append((cycle, ACT_ROLLBACK, channel, 1))
                break
        else:
            raise RuntimeError(f"no bad packet to copy a poisoned roll-back word of channel {channel}")

        for channel, kind, frame in self.single_flips:
            placed.append((FRAME_CYCLES * frame + int(rng.integers(0, FRAME_CYCLES)), kind, channel,
                           int(rng.integers(0, 72))))
        run.word_flips = sorted(placed)
        run.simulate_uplink()
        for cycle, kind, channel, cuts in self.placed:
            works = self._open_works(run, channel, cycle, cuts) if kind == ACT_OPEN else \
                self._rollback_works(run, channel, cycle)
            if not works:
                raise RuntimeError(f"the flip of channel {channel} in cycle {cycle} no longer cuts a burst")
        return False

    def summary(self, run):
        poison = run.uplink.word_poison
        return {"measured": {"flips": [list(flip) for flip in self.placed],
                             "poison_log": [list(entry) for entry in poison.log],
                             "poison_cuts": [list(cut) for cut in poison.cuts],
                             "ded_cuts": len(run.uplink.ded_cuts)}}


class DedPrio(Scenario):
    name = "ded_prio"
    frames = 1600
    # the record stream pauses around the status message of enable 1023
    pause_frame = 1005
    held_frame = 1011
    resume_frame = 1030
    single_flips = ((400, 1), (700, 3))

    def profile(self, run, channel):
        return ("random", "backlogged", "light", "quiet")[channel % 4]

    def setup(self, run):
        run.read(100, ADDR_SEU_BASE + SC_UNIT, "read SEU_SC before the flips")
        run.write(self.pause_frame, ADDR_UP_MODE, 1, "pause the record stream")
        run.read(self.held_frame, ADDR_ID, "reply held in the pause")
        self.resume = run.write(self.resume_frame, ADDR_UP_MODE, 0, "resume the record stream")
        run.read(self.resume_frame + 20, counter_address("SC_LOST"))
        run.read(run.frames - 60, ADDR_SEU_BASE + SC_UNIT, "read SEU_SC after the flips")

    def second_pass(self, run):
        if run.word_flips:
            return False
        rng = np.random.default_rng([run.seed, 15])
        flips = []
        for frame, entry in self.single_flips:
            flips.append((FRAME_CYCLES * frame + int(rng.integers(0, FRAME_CYCLES)), ACT_PRIO, entry,
                          int(rng.integers(0, 72))))

        # the double flip of every entry goes halfway between the last push before the resume and the resume
        resume = next(access.cycle for access in run.accesses if access.sequence == self.resume.sequence)
        pushes = [cycle for cycle, _ in run.uplink.replies if cycle < resume]
        pushes += [FRAME_CYCLES * n for n, _ in run.uplink.statuses if FRAME_CYCLES * n < resume]
        cycle = (max(pushes) + resume) // 2
        bits = flip_pair(rng)
        while not any(bit < 64 for bit in bits):
            bits = flip_pair(rng)
        flips += [(cycle, ACT_PRIO, entry, bit) for entry in range(4) for bit in bits]
        self.double = (cycle, bits)
        run.word_flips = sorted(flips)
        return True

    def retry(self, run):
        damaged = run.uplink.queue.damaged
        if damaged != [(self.double[0], 3)]:
            raise RuntimeError(f"the double flip damaged {damaged}, not a reply, a status message and a reply")
        return None

    def summary(self, run):
        return {"measured": {"double_flip": list(self.double), "damaged": run.uplink.queue.damaged,
                             "sc_lost": len(run.uplink.queue.lost_cycles)}}


SCENARIOS.update({scenario.name: scenario for scenario in (DedIngest, DedPrio)})


class StatusWrap(Scenario):
    name = "status_wrap"
    frames = 64 * 260 + 200

    def profile(self, run, channel):
        return "light" if channel == 0 else "quiet"

    def setup(self, run):
        run.write(30, ADDR_STATUS_INTERVAL, 64, "shortest status interval")
        run.read(run.frames - 60, counter_address("SC_LOST"))

    def summary(self, run):
        return {"measured": {"status_messages": run.uplink.status_sequence}}


SCENARIOS.update({scenario.name: scenario for scenario in (
    UpMode, SchedStatus, DlPrbs, DlPrbsGap, Sbe, StatusWrap)})


class LoopbackPhase(UpMode):
    frames = 700
    switches = ((200, 2), (300, 0), (400, 2), (500, 0))
    phase = 7

    def setup(self, run):
        super().setup(run)

        # every downlink frame then has t_last mod 9 equal to the phase
        run.drop = 64 - 8 * self.phase + run.drop % 8


for phase in range(9):
    SCENARIOS[f"loopback_phase{phase}"] = type(f"LoopbackPhase{phase}", (LoopbackPhase,),
                                                {"name": f"loopback_phase{phase}", "phase": phase})


class CodeScenario(Scenario):
    """Code changes under traffic, with the checks every such run must meet."""
    lead_reads = ()

    def profile(self, run, channel):
        return "backlogged"

    def check(self, run):
        codes = run.uplink.codes
        if len(codes.sent) != len(codes.loads) or len(codes.switches) != len(codes.loads):
            raise RuntimeError(f"{len(codes.loads)} changes, {len(codes.sent)} announcements and "
                               f"{len(codes.switches)} switches")
        if run.uplink.queue.lost_cycles:
            raise RuntimeError(f"{len(run.uplink.queue.lost_cycles)} priority messages lost")

    def preempted_switches(self, run):
        switches = [n for n, _ in run.uplink.codes.switches]
        return [n for n in switches if any(boundary[0] == n and boundary[2] and boundary[4] == KIND_PRIORITY
                                           for boundary in run.uplink.boundaries)]

    def spanned_switches(self, run):
        out = []
        for n, _ in run.uplink.codes.switches:
            before = [boundary for boundary in run.uplink.boundaries if boundary[0] < n]
            if (before and before[-1][4] == KIND_DATA
                    and not any(boundary[0] == n and boundary[1] == 0 for boundary in run.uplink.boundaries)):
                out.append(n)
        return out

    def retry(self, run):
        # Each switch of lead_reads needs a record boundary in its own payload, so the
        # write that sets it moves a frame later until one comes, and then the read timed
        # for it moves a frame at a time until its reply takes that boundary.
        switches = [n for n, _ in run.uplink.codes.switches]
        preempted = self.preempted_switches(run)
        for number in self.lead_reads:
            if number >= len(switches):
                raise RuntimeError(f"switch {number} did not take place")
            switch = switches[number]
            if switch in preempted:
                continue
            labels = [request.label for request in run.requests]
            boundary = any(entry[0] == switch and entry[2] for entry in run.uplink.boundaries)
            if not boundary:
                return labels.index(f"sets switch {number}")
            index = labels.index(f"read at switch {number}")
            request = run.requests[index]
            access = next(access for access in run.accesses if access.sequence == request.sequence)
            if access.cycle >= FRAME_CYCLES * switch:
                raise RuntimeError(f"no priority record could preempt at switch {number}")
            return index
        self.check(run)
        return None

    def summary(self, run):
        codes = run.uplink.codes
        return {"measured": {"switches": codes.switches, "announcements": len(codes.sent),
                             "held_modes": len(codes.held_modes),
                             "preempted_switches": self.preempted_switches(run),
                             "spanned_switches": self.spanned_switches(run)}}


class Fec8Switch(CodeScenario):
    name = "fec8_switch"
    frames = 560
    lead_reads = (2, 3)

    def setup(self, run):
        run.read(30, ADDR_ID)

        # to FEC8, with prbs written and taken back while pending
        run.write_code(40, FEC8, "to FEC8")
        run.write(46, ADDR_UP_MODE, 1, "prbs while pending")
        run.write(52, ADDR_UP_MODE, 0, "record mode while pending")
        run.read(70, ADDR_UP_CODE)

        # back, with a write back to FEC8 before the switch
        run.write_code(150, STANDARD, "sets switch 2")
        run.read(156, ADDR_UP_SWITCH)
        run.write_code(162, FEC8, "back to FEC8 before the switch")
        run.read(176, ADDR_ID, "read at switch 2")

        # to the standard code, the pending code written again
        run.write_code(300, STANDARD, "sets switch 3")
        run.write_code(306, STANDARD, "the pending code again")
        run.read(312, ADDR_ID, "read at switch 3")
        run.read(420, ADDR_UP_CODE)
        run.read(430, counter_address("SC_LOST"))

    def check(self, run):
        super().check(run)
        codes = run.uplink.codes
        if [code for _, code in codes.switches] != [FEC8, STANDARD, FEC8, STANDARD]:
            raise RuntimeError(f"switches {codes.switches}")
        if any(run.uplink.payload_modes) or not codes.held_modes:
            raise RuntimeError("the mode written while pending was not held")
        switches = [n for n, _ in codes.switches]
        if not {switches[2], switches[3]} <= set(self.preempted_switches(run)):
            raise RuntimeError("no preemption at the switch frames")
        if not self.spanned_switches(run):
            raise RuntimeError("no record spans a switch")


class Fec8SecondWrite(CodeScenario):
    name = "fec8_second_write"
    offsets = (5, 8, 11, 15, 16)
    spacing = 56

    def __init__(self):
        self.frames = 80 + self.spacing * (len(self.offsets) + 1) + 40

    def setup(self, run):
        frame = 40
        for offset in self.offsets:
            run.write_code(frame, FEC8, "to FEC8")
            run.write_code(frame + offset, STANDARD, f"back after {offset} frames")
            frame += self.spacing

        # from FEC8 and back to it
        run.write_code(frame, FEC8, "to FEC8")
        frame += 24
        run.write_code(frame, STANDARD, "to the standard code")
        run.write_code(frame + 9, FEC8, "back after 9 frames")
        run.read(frame + 60, counter_address("SC_LOST"))

    def check(self, run):
        super().check(run)
        if len(run.uplink.codes.switches) != 2 * len(self.offsets) + 3:
            raise RuntimeError(f"switches {run.uplink.codes.switches}")


class Fec8SwitchResets(CodeScenario):
    name = "fec8_switch_resets"
    frames = 700

    def profile(self, run, channel):
        return ("random", "backlogged", "light", "dirty")[channel % 4]

    def setup(self, run):
        run.write_code(40, FEC8, "to FEC8")
        self.resets = [run.write(46, ADDR_CONTROL, 0x0001, "uplink core reset while pending")]
        run.read(52, ADDR_UP_CODE)
        run.write(58, ADDR_CONTROL, 0x0002, "priority reset while pending")
        run.read(64, ADDR_UP_SWITCH)

        run.write_code(200, STANDARD, "to the standard code")
        run.write(206, ADDR_CONTROL, 0x0002, "priority reset while pending")
        run.read(212, ADDR_UP_CODE)
        self.resets.append(run.write(218, ADDR_CONTROL, 0x0001, "uplink core reset while pending"))
        run.read(224, ADDR_UP_CODE)
        run.write(230, channel_address(2, CH_CONTROL), 0x0003, "channel reset while pending")

        run.write_code(400, FEC8, "to FEC8 with a core reset right behind")
        self.resets.append(run.write(405, ADDR_CONTROL, 0x0001, "uplink core reset"))
        run.read(500, counter_address("SC_LOST"))

    def segments(self, run, channel):
        return core_reset_segments(run, self.profile(run, channel))

    def check(self, run):
        super().check(run)
        if len(run.uplink.core_resets) != 3 or len(run.uplink.priority_resets) != 2:
            raise RuntimeError("the resets did not land while changes were pending")


class Fec8ModeHold(CodeScenario):
    name = "fec8_mode_hold"
    frames = 500

    def profile(self, run, channel):
        return ("backlogged", "light", "random", "quiet")[channel % 4]

    def setup(self, run):
        run.drop = 40 + run.drop % 8
        run.write_code(40, FEC8, "to FEC8")
        run.write(46, ADDR_UP_MODE, 1, "prbs while pending")
        run.read(52, ADDR_UP_MODE)
        run.write_code(90, STANDARD, "to the standard code in prbs mode")
        run.read(96, ADDR_UP_CODE)
        run.write(150, ADDR_UP_MODE, 0, "record mode")
        run.write(156, ADDR_UP_MODE, 1, "prbs while pending")
        run.write(162, ADDR_UP_MODE, 2, "loopback while pending")
        run.write(230, ADDR_UP_MODE, 0, "record mode")
        run.read(240, counter_address("SC_LOST"))

    def check(self, run):
        super().check(run)
        modes = run.uplink.payload_modes
        changes = [(n, mode) for n, mode in enumerate(modes) if n and mode != modes[n - 1]]
        switches = [n for n, _ in run.uplink.codes.switches]
        if len(switches) != 2 or len(changes) != 4:
            raise RuntimeError(f"mode changes {changes}, switches {switches}")
        if changes[0][0] != switches[0] or changes[2][0] != switches[1] or changes[2][1] != 2:
            raise RuntimeError(f"mode changes {changes}, switches {switches}")


class Fec8Prbs(UpMode):
    name = "fec8_prbs"
    frames = 700
    switches = ((200, 1), (300, 0), (400, 1), (500, 0))


class Fec8Loopback(UpMode):
    name = "fec8_loopback"
    frames = 700
    switches = ((200, 2), (300, 0), (400, 2), (500, 0))


class Fec8CoreResetSc(CoreReset):
    name = "fec8_core_reset_sc"
    frames = 600
    peak = 5

    def __init__(self):
        self.start = 300

    def profile(self, run, channel):
        return "backlogged"

    def setup(self, run):
        run.write(60, ADDR_STATUS_INTERVAL, 64, "status interval at its minimum")
        frame = self.start
        run.read(frame, ADDR_ID)
        self.reset = run.write(frame + 5, ADDR_CONTROL, 0x0001, "uplink core reset")
        frame += 10
        for index in range(8):
            run.read(frame, (ADDR_ID, ADDR_VERSION, ADDR_UP_CODE)[index % 3])
            frame += 5
        run.read(frame + 100, counter_address("SC_LOST"))

    def retry(self, run):
        # the requests move a frame at a time until the queue holds five messages
        if run.fec == 8 and run.uplink.codes.payload_codes[self.start] != FEC8:
            raise RuntimeError("the requests are not sent in FEC8")
        if run.uplink.queue.lost_cycles:
            raise RuntimeError(f"{len(run.uplink.queue.lost_cycles)} replies lost")
        if run.uplink.queue.peak < self.peak:
            self.start += 1
            return REPLAN
        return None

    def summary(self, run):
        return {"measured": {"queue_peak": run.uplink.queue.peak, "first_request": self.start,
                             "core_resets": run.uplink.core_resets}}


class CoreResetRun(CoreReset):
    name = "core_reset_run_sc"
    frames = 300
    resets = 10
    first = 90

    def profile(self, run, channel):
        return "backlogged"

    def segments(self, run, channel):
        return core_reset_segments(run, self.profile(run, channel))

    def setup(self, run):
        run.write(60, ADDR_STATUS_INTERVAL, 64, "status interval at its minimum")
        frame = self.first
        run.read(frame, ADDR_ID)
        self.writes = []
        for index in range(self.resets):
            frame += REQUEST_FRAMES
            self.writes.append(run.write(frame, ADDR_CONTROL, 0x0001, f"uplink core reset {index + 1}"))
        self.last = self.writes[-1]

        # the retry comes once the queue has drained, and is answered from the stored reply
        # without a further core reset
        frame += 30
        run.raw(frame, self.last.words, "retry of the last core reset")
        run.read(frame + REQUEST_FRAMES, counter_address("SC_LOST"), "SC_LOST")
        run.read(frame + 2 * REQUEST_FRAMES, counter_address("SC_DUPLICATE"), "SC_DUPLICATE")
        run.read(frame + 3 * REQUEST_FRAMES, ADDR_ID, "ID after the run")

    def messages(self, run):
        """Replies and status messages in the order queued, each with its queue cycle and
        whether it was dropped."""
        uplink = run.uplink
        queued = [(cycle, 0, message) for cycle, message in uplink.replies]
        queued += [(FRAME_CYCLES * n, 1, message) for n, message in uplink.statuses]
        lost = {(cycle, message) for cycle, message in uplink.queue.lost}
        return [(cycle, message, (cycle, message) in lost) for cycle, _, message in sorted(queued)]

    def retry(self, run):
        uplink = run.uplink
        if run.fec == 8 and uplink.codes.payload_codes[self.first] != FEC8:
            raise RuntimeError("the requests are not sent in FEC8")
        found = uplink.core_reset_found
        if len(found) != self.resets:
            raise RuntimeError(f"{len(found)} uplink core resets for {self.resets} writes")
        if any(pending == 0 for _, pending, _, _ in found[1:]):
            raise RuntimeError(f"a core reset found no marker of the one before it pending: {found}")
        if uplink.queue.peak != QUEUE_DEPTH or not uplink.queue.lost:
            raise RuntimeError(f"queue peak {uplink.queue.peak} with {len(uplink.queue.lost)} messages lost")

        # a core-reset marker in flight at T with its reason byte still to come is sent with
        # reason 0x00, and the decode takes it as a loss on its channel ahead of the new markers;
        # the run moves a frame at a time until one core reset meets such a marker
        if not uplink.cleared_markers:
            self.first += 1
            return REPLAN
        report = decode_uplink(run.uplink_frames())
        cleared = [channel for channel, reason, _ in report["markers"] if reason == MARK_CLEARED]
        if cleared != [channel for _, channel in uplink.cleared_markers]:
            raise RuntimeError(f"markers with reason 0x00 on channels {cleared}, core resets that cleared "
                               f"a marker {uplink.cleared_markers}")

        # every message is either sent whole, once, in queue order, or dropped and counted
        if report["stream_errors"] or report["uncorrectable"]:
            raise RuntimeError("the model's frames do not decode cleanly")
        expected = [message for _, message, dropped in self.messages(run) if not dropped]
        sent = [message for message in report["messages"] if message in expected]
        if sent != expected:
            raise RuntimeError(f"{len(sent)} messages sent of the {len(expected)} not dropped")
        if len(report["messages"]) != len(expected) + len(uplink.codes.sent):
            raise RuntimeError("a priority record that the model did not queue")

        values = read_values(run)
        lost_before = sum(1 for cycle in uplink.queue.lost_cycles if cycle < self._access(run, "SC_LOST"))
        if values.get("SC_LOST") != lost_before or values.get("SC_DUPLICATE") != 1:
            raise RuntimeError(f"SC_LOST {values.get('SC_LOST')} for {lost_before} lost, "
                               f"SC_DUPLICATE {values.get('SC_DUPLICATE')}")
        replayed = [reply for cycle, reply in uplink.replies if reply[1] == self.last.sequence]
        if len(replayed) != 2 or replayed[0] != replayed[1] or sent.count(replayed[1]) != 1:
            raise RuntimeError("the retry was not answered with the stored reply")
        if not any(message == replayed[0] for _, message in uplink.queue.lost):
            raise RuntimeError("the reply of the last core reset was not lost, so the retry recovers nothing")
        if values.get("ID after the run") is None or not any(reply[1] == run.requests[-1].sequence
                                                             for reply in sent):
            raise RuntimeError("no reply after the run of core resets")
        return None

    def _access(self, run, label):
        request = next(request for request in run.requests if request.label == label)
        return next(access.cycle for access in run.accesses if access.sequence == request.sequence
                    and not access.duplicate)

    def summary(self, run):
        messages = self.messages(run)
        replies = {cycle for cycle, _ in run.uplink.replies}
        return {"measured": {
            "replies": sum(1 for cycle, _, _ in messages if cycle in replies),
            "replies_lost": sum(1 for cycle, _, dropped in messages if dropped and cycle in replies),
            "statuses": len(run.uplink.statuses),
            "statuses_lost": sum(1 for cycle, _, dropped in messages if dropped and cycle not in replies),
            "queue_peak": run.uplink.queue.peak,
            "core_resets": [{"enable": n, "markers_pending": pending, "queued": queued}
                            for n, pending, _, queued in run.uplink.core_reset_found]}}


class Fec8Seu(SeuReads):
    name = "fec8_seu"
    frames = 3000

    def setup(self, run):
        super().setup(run)
        for index, frame in enumerate(range(175, run.frames - 200, 600)):
            run.write_code(frame, (STANDARD, FEC8)[index % 2] if run.fec == 8 else (FEC8, STANDARD)[index % 2])

    def retry(self, run):
        if len(run.uplink.codes.switches) < 3:
            raise RuntimeError("fewer than three code switches in the run")
        return None


SCENARIOS.update({scenario.name: scenario for scenario in (
    Fec8Switch, Fec8SecondWrite, Fec8SwitchResets, Fec8ModeHold, Fec8Prbs, Fec8Loopback, Fec8CoreResetSc,
    CoreResetRun, Fec8Seu)})


# uplink check unit

REQUEST_FRAMES = 5
CHECK_UNIT = 12


def check_counter(name):
    return ADDR_CHECK_COUNTER_BASE + CHECK_COUNTERS.index(name)


def read_values(run):
    """Values of the reads, by label, as the model predicts them."""
    replies = {cycle: (reply[5] << 8) | reply[6] for cycle, reply in run.uplink.replies if reply[2] == CMD_READ}
    values = {}
    for request in run.requests:
        if request.words[0] >> 8 & 0xF == CMD_READ:
            access = run.access_of(request) if request.sequence is not None else None
            values[request.label] = replies.get(access.cycle) if access is not None else None
    return values


class CheckScenario(Scenario):
    frames = 800

    def profile(self, run, channel):
        return ("backlogged", "light", "random", "quiet")[channel % 4]

    def control(self, run, frame, value, label):
        return run.write(frame, ADDR_CHECK_CONTROL, value, label)

    def counters(self, run, frame, names, tag):
        for name in names:
            run.read(frame, check_counter(name), f"{name} {tag}")
            frame += REQUEST_FRAMES
        return frame

    def status(self, run, frame, tag):
        run.read(frame, ADDR_CHECK_STATUS, f"CHECK_STATUS {tag}")
        return frame + REQUEST_FRAMES

    def enable_of(self, run, frame):
        """The frame enable that loads a write sent from downlink frame."""
        return run.access_cycle(frame) // FRAME_CYCLES + 1

    def expect(self, run, rules):
        # each rule names a read and what the stimulus is meant to make of it
        values = read_values(run)
        for label, test, meaning in rules:
            if values.get(label) is None or not test(values[label]):
                raise RuntimeError(f"{label} reads {values.get(label)}, not {meaning}")

    def summary(self, run):
        return {"measured": {"check_reads": read_values(run)}}


class CheckInternal(CheckScenario):
    name = "check_internal"
    frames = 760

    def setup(self, run):
        # downlink frames end six cycles before an enable, as in up_mode, for the loopback payloads
        run.drop = 40 + run.drop % 8
        frame = self.status(run, 30, "before the enable")
        self.control(run, frame, CHECK_ENABLE, "enable on the internal source")
        frame = self.status(run, frame + 25, "records")
        frame = self.counters(run, frame, ("CHECK_FRAMES", "CHECK_COMPARE", "CHECK_HEADER"), "records")

        # PRBS payloads, checked; the queue does not drain outside record mode, so each
        # such window holds at most six replies
        run.write(100, ADDR_UP_MODE, 1, "prbs payloads")
        self.control(run, 105, CHECK_ENABLE | CHECK_PRBS, "PRBS check on")
        self.counters(run, 150, ("CHECK_PRBS", "CHECK_COMPARE"), "prbs")
        run.write(180, ADDR_UP_MODE, 0, "record payloads")
        run.read(190, ADDR_CHECK_CONTROL, "CHECK_CONTROL with the PRBS check")

        # loopback payloads, still PRBS-checked for a while
        run.write(200, ADDR_UP_MODE, 2, "loopback payloads")
        self.counters(run, 240, ("CHECK_PRBS",), "loopback")
        self.control(run, 245, CHECK_ENABLE, "PRBS check off")
        self.counters(run, 270, ("CHECK_COMPARE",), "loopback")
        run.write(300, ADDR_UP_MODE, 0, "record payloads")
        run.write(320, check_counter("CHECK_PRBS"), 0, "clear CHECK_PRBS")
        self.counters(run, 325, ("CHECK_PRBS",), "cleared")

        # FEC8, and PRBS in FEC8
        run.write_code(340, FEC8, "to FEC8")
        frame = self.status(run, 400, "fec8")
        self.counters(run, frame, ("CHECK_COMPARE", "CHECK_HEADER"), "fec8")
        run.write(440, ADDR_UP_MODE, 1, "prbs payloads in FEC8")
        self.control(run, 445, CHECK_ENABLE | CHECK_PRBS, "PRBS check on in FEC8")
        self.counters(run, 485, ("CHECK_PRBS",), "prbs in fec8")
        run.write(490, ADDR_UP_MODE, 2, "loopback payloads in FEC8")
        self.control(run, 495, CHECK_ENABLE, "PRBS check off in FEC8")
        run.write(530, ADDR_UP_MODE, 0, "record payloads in FEC8")
        self.counters(run, 545, ("CHECK_COMPARE",), "loopback in fec8")

        # back to the standard code
        run.write_code(560, STANDARD, "to the standard code")
        frame = self.status(run, 620, "end")
        self.counters(run, frame, CHECK_COUNTERS, "end")

    def retry(self, run):
        codes = [code for _, code in run.uplink.codes.switches]
        if codes != [FEC8, STANDARD]:
            raise RuntimeError(f"code switches {run.uplink.codes.switches}")
        self.expect(run, (
            ("CHECK_STATUS before the enable", lambda value: value == 0, "zero"),
            ("CHECK_STATUS records", lambda value: value & 0x5 == 0x5, "locked and active"),
            ("CHECK_STATUS fec8", lambda value: value & 0x7 == 0x7, "locked and active in FEC8"),
            ("CHECK_FRAMES records", lambda value: value > 0, "counting"),
            ("CHECK_PRBS loopback", lambda value: value > 0, "errors on a payload that is no PRBS"),
            ("CHECK_FRAMES end", lambda value: value > 500, "over 500 frames"),
        ))
        self.expect(run, [(label, lambda value: value == 0, "zero") for label in read_values(run)
                          if label.startswith("CHECK_COMPARE")])
        return None


class CheckInject(CheckScenario):
    name = "check_inject"
    frames = 1240
    # one symbol of each codeword per masked word, bytes 2 and 3 of the word
    pattern = 0x0000FFFF

    def setup(self, run):
        run.write(30, ADDR_CHECK_PATTERN_HI, self.pattern >> 16, "pattern high")
        run.write(35, ADDR_CHECK_PATTERN_LO, self.pattern & 0xFFFF, "pattern low")
        run.write(40, ADDR_CHECK_MASK, 0x006, "two words, t symbols")
        self.control(run, 45, CHECK_ENABLE, "enable")
        run.read(50, ADDR_CHECK_PATTERN_LO, "CHECK_PATTERN_LO")
        run.read(55, ADDR_CHECK_MASK, "CHECK_MASK")

        # standard code: t, then t + 1 symbols per codeword in one frame
        self.control(run, 80, CHECK_ENABLE | CHECK_INJECT_ONCE, "inject t once")
        self.counters(run, 100, ("CHECK_CORRECTED", "CHECK_SYMBOLS", "CHECK_UNCORRECTABLE", "CHECK_COMPARE"),
                      "t once")
        run.write(125, ADDR_CHECK_MASK, 0x00E, "three words, t + 1 symbols")
        self.control(run, 130, CHECK_ENABLE | CHECK_INJECT_ONCE, "inject t + 1 once")
        run.read(135, ADDR_CHECK_CONTROL, "CHECK_CONTROL after an inject once")
        self.counters(run, 150, ("CHECK_CORRECTED", "CHECK_UNCORRECTABLE", "CHECK_COMPARE"), "t + 1 once")

        # every frame, t symbols
        run.write(170, ADDR_CHECK_MASK, 0x006, "two words, t symbols")
        self.control(run, 175, CHECK_ENABLE | CHECK_INJECT_EVERY, "inject t every frame")
        self.control(run, 215, CHECK_ENABLE, "injection off")
        self.counters(run, 230, ("CHECK_FRAMES", "CHECK_CORRECTED", "CHECK_SYMBOLS", "CHECK_COMPARE"), "t every")

        # the header and word 0
        run.write(260, ADDR_CHECK_PATTERN_HI, 0x0101, "pattern on the header")
        run.write(265, ADDR_CHECK_MASK, 0x001, "word 0")
        self.control(run, 270, CHECK_ENABLE | CHECK_INJECT_ONCE, "inject the header once")
        self.counters(run, 290, ("CHECK_HEADER", "CHECK_CORRECTED"), "header once")

        # every frame beyond correction, long enough for CHECK_COMPARE to saturate
        run.write(310, ADDR_CHECK_PATTERN_HI, 0xFFFF, "whole-word pattern")
        run.write(315, ADDR_CHECK_PATTERN_LO, 0xFFFF, "whole-word pattern")
        run.write(320, ADDR_CHECK_MASK, 0x1FE, "words 1 to 8")
        self.control(run, 325, CHECK_ENABLE | CHECK_INJECT_EVERY, "inject beyond t every frame")
        self.counters(run, 400, ("CHECK_COMPARE", "CHECK_UNCORRECTABLE"), "beyond t every, early")
        self.control(run, 800, CHECK_ENABLE, "injection off again")
        self.counters(run, 820, ("CHECK_COMPARE", "CHECK_UNCORRECTABLE", "CHECK_HEADER"), "beyond t every")
        run.write(835, check_counter("CHECK_COMPARE"), 0, "clear CHECK_COMPARE")
        self.counters(run, 860, ("CHECK_COMPARE",), "cleared")

        # FEC8: t and t + 1 symbols per codeword, once and every frame
        run.write_code(880, FEC8, "to FEC8")
        run.write(885, ADDR_CHECK_PATTERN_HI, self.pattern >> 16, "pattern high")
        run.write(890, ADDR_CHECK_PATTERN_LO, self.pattern & 0xFFFF, "pattern low")
        run.write(895, ADDR_CHECK_MASK, 0x01E, "four words, t symbols")
        self.control(run, 940, CHECK_ENABLE | CHECK_INJECT_ONCE, "inject t once in FEC8")
        self.counters(run, 960, ("CHECK_CORRECTED", "CHECK_SYMBOLS", "CHECK_UNCORRECTABLE"), "fec8 t once")
        run.write(975, ADDR_CHECK_MASK, 0x03E, "five words, t + 1 symbols")
        self.control(run, 980, CHECK_ENABLE | CHECK_INJECT_ONCE, "inject t + 1 once in FEC8")
        self.counters(run, 1000, ("CHECK_CORRECTED", "CHECK_UNCORRECTABLE", "CHECK_COMPARE"), "fec8 t + 1 once")
        run.write(1015, ADDR_CHECK_MASK, 0x01E, "four words, t symbols")
        self.control(run, 1020, CHECK_ENABLE | CHECK_INJECT_EVERY, "inject t every frame in FEC8")
        self.control(run, 1060, CHECK_ENABLE, "injection off in FEC8")
        frame = self.status(run, 1080, "fec8 end")
        self.counters(run, frame, CHECK_COUNTERS, "fec8 end")

    def retry(self, run):
        if [code for _, code in run.uplink.codes.switches] != [FEC8]:
            raise RuntimeError(f"code switches {run.uplink.codes.switches}")
        self.expect(run, (
            ("CHECK_CORRECTED t once", lambda value: value == 2, "both codewords corrected"),
            ("CHECK_SYMBOLS t once", lambda value: value == 4, "two symbols in each codeword"),
            ("CHECK_UNCORRECTABLE t + 1 once", lambda value: value > 0, "an uncorrectable codeword"),
            ("CHECK_HEADER header once", lambda value: value == 1, "one damaged header"),
            ("CHECK_COMPARE beyond t every", lambda value: value == 0xFFFF, "saturated"),
            ("CHECK_CORRECTED fec8 t once", lambda value: value > 0, "corrected codewords"),
            ("CHECK_UNCORRECTABLE fec8 t + 1 once", lambda value: value > 0, "an uncorrectable codeword"),
        ))
        return None


class CheckLoop(CheckScenario):
    name = "check_loop"
    frames = 1160
    # loopback latency of each run, in words, and the downlink frame that starts it
    runs = ((0, 30), (7, 300), (20, 700))

    def _header(self, run, frame, latency, dropped=0):
        return FRAME_CYCLES * frame + FRAME_CYCLES + latency - dropped

    def _error(self, run, cycle, mask):
        run.loop_events.append((cycle, LOOP_ERROR, mask))

    def setup(self, run):
        events = run.loop_events
        events.append((0, LOOP_ON, self.runs[0][0]))

        # latency 0: corrected symbols, near and missed headers, a lock loss
        self.control(run, 30, CHECK_ENABLE | CHECK_LOOPBACK, "enable on the loopback source")
        first = self.enable_of(run, 30) + 10
        self._error(run, self._header(run, first, 0) + 3, 0x00010000)
        self._error(run, self._header(run, first + 1, 0) + 2, 0x80000000)
        self._error(run, self._header(run, first + 1, 0) + 5, 0x00000080)
        self._error(run, self._header(run, first + 3, 0), 0x00030000)
        for frame in range(first + 5, first + 8):
            self._error(run, self._header(run, frame, 0), 0xFF000000)
        for frame in range(first + 10, first + 14):
            self._error(run, self._header(run, frame, 0), 0x00FF0000)
        self.status(run, first - 5, "latency 0")
        self.counters(run, first + 30, CHECK_COUNTERS, "latency 0")

        # latency 7 from mid-frame, then a dropped word
        latency, start = self.runs[1]
        switch = self.enable_of(run, start)
        events.append((FRAME_CYCLES * switch + 4, LOOP_ON, latency))
        self.status(run, start + 20, "latency 7")
        drop = switch + 20
        events.append((FRAME_CYCLES * drop + 2, LOOP_DROP, 0))
        self._error(run, self._header(run, drop + 12, latency, 1) + 6, 0x00800000)
        frame = self.status(run, start + 40, "after the drop")
        self.counters(run, frame, ("CHECK_LOCK_LOSS", "CHECK_CORRECTED", "CHECK_FRAMES"), "after the drop")

        # PRBS payloads on the loopback source, with one frame beyond correction
        run.write(420, ADDR_UP_MODE, 1, "prbs payloads")
        self.control(run, 425, CHECK_ENABLE | CHECK_LOOPBACK | CHECK_PRBS, "PRBS check on the loopback source")
        damaged = self.enable_of(run, 425) + 15
        for word in (2, 3, 4):
            self._error(run, self._header(run, damaged, latency, 1) + word, 0xFFFFFFFF)
        self.counters(run, 470, ("CHECK_PRBS", "CHECK_UNCORRECTABLE"), "prbs")
        run.write(500, ADDR_UP_MODE, 0, "record payloads")
        self.control(run, 505, CHECK_ENABLE | CHECK_LOOPBACK, "PRBS check off")

        # latency 20 after the source was off, then a code switch found from the headers
        latency, start = self.runs[2]
        off = self.enable_of(run, start - 40)
        events.append((FRAME_CYCLES * off, LOOP_OFF, 0))
        events.append((FRAME_CYCLES * (off + 12), LOOP_ON, latency))
        self.status(run, start - 30, "off")
        frame = self.status(run, start, "latency 20")
        run.write_code(frame, FEC8, "to FEC8")
        frame = self.status(run, frame + 40, "fec8")
        self.counters(run, frame, CHECK_COUNTERS, "end")

    def retry(self, run):
        if [code for _, code in run.uplink.codes.switches] != [FEC8]:
            raise RuntimeError(f"code switches {run.uplink.codes.switches}")
        self.expect(run, (
            ("CHECK_STATUS latency 0", lambda value: value & 0xF5 == 0x05, "locked at phase 0"),
            ("CHECK_LOCK_LOSS latency 0", lambda value: value == 1, "one lock loss"),
            ("CHECK_CORRECTED latency 0", lambda value: value >= 2, "corrected codewords"),
            ("CHECK_HEADER latency 0", lambda value: value >= 4, "the near and missed headers"),
            ("CHECK_STATUS latency 7", lambda value: value & 0xF5 == 0x75, "locked at phase 7"),
            ("CHECK_STATUS after the drop", lambda value: value & 0xF5 == 0x65, "locked at phase 6"),
            ("CHECK_LOCK_LOSS after the drop", lambda value: value >= 3, "lock losses at the switch and the drop"),
            ("CHECK_PRBS prbs", lambda value: value > 0, "errors after an uncorrectable frame"),
            ("CHECK_STATUS off", lambda value: value & 1 == 0, "unlocked"),
            ("CHECK_STATUS latency 20", lambda value: value & 0xF5 == 0x25, "locked at phase 2"),
            ("CHECK_STATUS fec8", lambda value: value & 0xF7 == 0x27, "locked in FEC8"),
        ))
        return None


class CheckEnable(CheckScenario):
    name = "check_enable"
    frames = 760

    def _reset_cycles(self, run):
        return sorted(access.cycle for access in run.accesses
                      if access.address == ADDR_CONTROL and access.data == 0x0001)

    def segments(self, run, channel):
        # the front ends pause over the core reset, as in the core_reset scenario
        profile = self.profile(run, channel)
        out = []
        start = 0
        for written in self._reset_cycles(run):
            enable = (written // FRAME_CYCLES + 1) * FRAME_CYCLES
            out.append(Segment(start, profile, thin_from=written - FRAME_CYCLES))
            start = enable + 1
        return out + [Segment(start, profile)]

    def setup(self, run):
        # Every access then falls in a cycle 9n, where counted frames add, so the clear
        # while counting meets an addition.
        run.drop = 48 + run.drop % 8
        run.loop_events.append((0, LOOP_ON, 3))
        run.write(30, ADDR_CHECK_PATTERN_LO, 0x0001, "pattern low")
        run.write(35, ADDR_CHECK_MASK, 0x004, "word 2")
        self.control(run, 40, CHECK_ENABLE | CHECK_INJECT_ONCE, "enable and inject once")
        frame = self.counters(run, 60, ("CHECK_FRAMES", "CHECK_CORRECTED", "CHECK_SYMBOLS"), "first")
        self.counters(run, frame, ("CHECK_FRAMES",), "while counting")

        # source switches in mid-traffic
        self.control(run, 100, CHECK_ENABLE | CHECK_LOOPBACK, "to the loopback source")
        frame = self.status(run, 125, "loopback")
        self.control(run, frame, CHECK_ENABLE, "back to the internal source")
        self.status(run, frame + 20, "internal")

        # disable, counters still
        self.control(run, 200, 0, "disable")
        frame = self.status(run, 210, "disabled")
        frame = self.counters(run, frame, ("CHECK_FRAMES",), "after the disable")
        self.counters(run, frame + 20, ("CHECK_FRAMES",), "later after the disable")
        run.write(260, check_counter("CHECK_FRAMES"), 0, "clear CHECK_FRAMES")
        self.counters(run, 265, ("CHECK_FRAMES",), "cleared")

        # a disable with injected frames in flight
        run.write(280, ADDR_CHECK_PATTERN_HI, 0x0100, "pattern on the header")
        run.write(285, ADDR_CHECK_MASK, 0x001, "word 0")
        self.control(run, 290, CHECK_ENABLE | CHECK_INJECT_EVERY, "enable, inject every frame")
        self.control(run, 320, 0, "disable with frames in flight")
        self.counters(run, 330, ("CHECK_FRAMES", "CHECK_HEADER", "CHECK_CORRECTED"), "in flight")

        # a clear while counting, and soft resets of the rest of the block
        self.control(run, 360, CHECK_ENABLE, "enable again")
        run.write(390, check_counter("CHECK_FRAMES"), 0, "clear CHECK_FRAMES while counting")
        self.counters(run, 395, ("CHECK_FRAMES",), "after the clear")
        run.write(420, ADDR_CONTROL, 0x0001, "uplink core reset")
        run.write(440, ADDR_CONTROL, 0x0002, "priority reset")
        run.write(450, channel_address(1, CH_CONTROL), 0x0003, "channel reset")
        frame = self.status(run, 480, "after the resets")
        frame = self.counters(run, frame, CHECK_COUNTERS, "after the resets")
        self.control(run, frame, 0, "disable at the end")
        run.read(frame + 30, ADDR_SEU_BASE + CHECK_UNIT, "SEU_CHECK")

    def retry(self, run):
        self.expect(run, (
            ("CHECK_CORRECTED first", lambda value: value == 1, "the first frame injected"),
            ("CHECK_STATUS loopback", lambda value: value & 0xF5 == 0x35, "locked at phase 3"),
            ("CHECK_STATUS internal", lambda value: value & 0xF5 == 0x05, "locked at phase 0"),
            ("CHECK_STATUS disabled", lambda value: value & 0x5 == 0, "inactive"),
            ("CHECK_FRAMES cleared", lambda value: value == 0, "cleared"),
            ("CHECK_FRAMES after the disable", lambda value: value > 0, "frames counted"),
            ("CHECK_HEADER in flight", lambda value: value > 0, "damaged headers"),
            ("CHECK_COMPARE after the resets", lambda value: value == 0, "no difference"),
        ))
        values = read_values(run)
        if values["CHECK_FRAMES after the disable"] != values["CHECK_FRAMES later after the disable"]:
            raise RuntimeError("CHECK_FRAMES moves after the disable")
        if len(run.uplink.core_resets) != 1 or len(run.uplink.priority_resets) != 1:
            raise RuntimeError("the soft resets did not land")
        return None


class RequestGap:
    """Places the reads of an upset scenario at least five frames from every request."""

    def free_frame(self, run, frame):
        while any(request.frame - 5 < frame < request.frame + 5 for request in run.requests):
            frame += 1
        return frame


class CheckSeu(RequestGap, SeuAlarm):
    name = "check_seu"
    broadcast = False

    quiet = ("CHECK_HEADER", "CHECK_CORRECTED", "CHECK_UNCORRECTABLE", "CHECK_COMPARE", "CHECK_PRBS",
             "CHECK_LOCK_LOSS")

    def setup(self, run):
        run.write(30, ADDR_CHECK_CONTROL, CHECK_ENABLE, "check on the internal source")
        super().setup(run)
        frame = run.frames - 120
        for address, label in self.check_reads():
            frame = self.free_frame(run, frame)
            run.read(frame, address, label)
            frame += REQUEST_FRAMES

    def check_reads(self):
        return [(ADDR_CHECK_STATUS, "CHECK_STATUS end")] + [
            (check_counter(name), f"{name} end") for name in CHECK_COUNTERS] + [
            (ADDR_SEU_BASE + CHECK_UNIT, "SEU_CHECK")]

    def check_results(self, run, frames_at_least):
        values = read_values(run)
        for name in self.quiet:
            if values[f"{name} end"] != 0:
                raise RuntimeError(f"{name} is {values[name + ' end']} on a clean uplink")
        if values["CHECK_FRAMES end"] < frames_at_least:
            raise RuntimeError(f"CHECK_FRAMES is {values['CHECK_FRAMES end']}")
        return values

    def retry(self, run):
        late = super().retry(run)
        if late is not None:
            return late
        self.check_results(run, run.frames - 200)
        return None


SCENARIOS.update({scenario.name: scenario for scenario in (
    CheckInternal, CheckInject, CheckLoop, CheckEnable, CheckSeu)})


# zero suppression

SUPPRESS_ON = 0x0005
SUPPRESS_OFF = 0x0001
RESET_SUPPRESS_ON = 0x0007
# a failed CRC can leave a skip count of up to seven, so nine idles always reach sync
RESYNC_IDLES = 9


@dataclass
class SentPacket:
    channel: int
    payload: bytes
    good: bool
    first: int
    last: int


def packet_bytes(payload, good=True):
    body = bytes([len(payload)]) + bytes(payload)
    crc = crc16(body) ^ (0 if good else 0x0101)
    return body + bytes([crc >> 8, crc & 0xFF])


class StreamBuilder:
    """Bytes of one front end, at most one a cycle and four in a frame of its own timing."""

    def __init__(self, channel, phase, cycles, rng):
        self.channel = channel
        self.phase = phase
        self.end = cycles
        self.rng = rng
        self.cycles = []
        self.data = []
        self.used = {}
        self.packets = []

    def frame(self, cycle):
        return (cycle - self.phase) // FRAME_CYCLES

    def frame_start(self, frame):
        return self.phase + FRAME_CYCLES * frame

    @property
    def position(self):
        return self.cycles[-1] + 1 if self.cycles else 0

    def _room(self, cycle, taken=()):
        frame = self.frame(cycle)
        return self.used.get(frame, 0) + sum(1 for other in taken if self.frame(other) == frame) < PEAK_BYTES

    def _put(self, cycles, data):
        for cycle, byte in zip(cycles, data):
            if cycle < self.position or not self._room(cycle):
                raise ValueError(f"channel {self.channel}: no room for a byte in cycle {cycle}")
            if cycle >= self.end:
                return
            self.cycles.append(cycle)
            self.data.append(byte)
            frame = self.frame(cycle)
            self.used[frame] = self.used.get(frame, 0) + 1

    def _forward(self, first, count):
        cycles = []
        cycle = max(first, self.position)
        while len(cycles) < count:
            if self._room(cycle, cycles):
                cycles.append(cycle)
            cycle += 1
        return cycles

    def _backward(self, last, count):
        cycles = []
        cycle = last
        while len(cycles) < count:
            if cycle < self.position:
                raise ValueError(f"channel {self.channel}: no room for a packet ending in cycle {last}")
            if self._room(cycle, cycles):
                cycles.append(cycle)
            cycle -= 1
        return cycles[::-1]

    def idle(self, count=1, first=0):
        self._put(self._forward(first, count), bytes(count))

    def place(self, payload, good=True, first=None, last=None, cut=None):
        """One packet from cycle first or up to cycle last; bytes after cut are not sent."""
        count = len(payload) + 3
        cycles = self._backward(last, count) if last is not None else self._forward(first, count)
        sent = SentPacket(self.channel, bytes(payload), good, cycles[0], cycles[-1])
        self.packets.append(sent)
        data = packet_bytes(payload, good)
        if cut is not None:
            cycles = [cycle for cycle in cycles if cycle <= cut]
        self._put(cycles, data)
        if not good and cut is None:
            self.idle(RESYNC_IDLES)
        return sent

    def fill(self, until, rate, draw):
        """Random events at rate bytes a frame before cycle until, whole events only."""
        start = self.position
        if until <= start:
            return
        slots = []
        for frame in range(self.frame(start), self.frame(until - 1) + 1):
            base = self.frame_start(frame)
            free = [cycle for cycle in range(base, base + FRAME_CYCLES) if start <= cycle < until]
            if rate >= PEAK_BYTES:
                count = PEAK_BYTES
            else:
                count = int(self.rng.binomial(PEAK_BYTES, rate / PEAK_BYTES))
            count = min(count, PEAK_BYTES - self.used.get(frame, 0), len(free))
            if count > 0:
                slots += sorted(int(cycle) for cycle in self.rng.choice(free, count, replace=False))
        index = 0
        while True:
            payload, good, gap = draw(self.rng)
            size = gap + len(payload) + 3 + (0 if good else RESYNC_IDLES)
            if index + size > len(slots):
                return
            taken = slots[index:index + size]
            index += size
            self._put(taken[:gap], bytes(gap))
            cycles = taken[gap:gap + len(payload) + 3]
            self._put(cycles, packet_bytes(payload, good))
            self._put(taken[gap + len(payload) + 3:], bytes(size))
            self.packets.append(SentPacket(self.channel, bytes(payload), good, cycles[0], cycles[-1]))

    def arrays(self):
        return np.array(self.cycles, dtype=np.int64), np.array(self.data, dtype=np.uint8)


def event_draw(long_share, giant_share=0.0, bad_share=0.08, data_share=0.22):
    """Events of a front end: empty ones with a short header, lone bytes, data and bad packets."""

    def draw(rng):
        if rng.random() < giant_share:
            length = 255
        elif rng.random() < long_share:
            length = int(rng.integers(6, 41))
        else:
            length = int(rng.integers(1, 6))
        payload = np.zeros(length, dtype=np.int64)
        kind = rng.random()
        good = True
        if kind < bad_share:
            good = False
            if rng.random() < 0.25:
                payload[:] = rng.integers(0, 256, length)
        elif kind < bad_share + data_share:
            payload[:] = rng.integers(0, 256, length)
        elif kind < bad_share + data_share + 0.2:
            payload[int(rng.integers(0, length))] = int(rng.integers(1, 256))
        else:
            header = min(length, int(rng.integers(0, 4)))
            payload[:header] = rng.integers(1, 256, header)
        return bytes(payload.astype(np.uint8)), good, int(rng.integers(0, 4))

    return draw


def register_writes(run, address, decode):
    """Executed writes to one register, in access order, as (cycle, decoded value)."""
    return [(access.cycle, decode(access.data)) for access in run.accesses
            if access.command == CMD_WRITE and access.address == address and not access.duplicate]


def value_at(writes, cycle, reset):
    value = reset
    for written, data in writes:
        if written <= cycle:
            value = data
    return value


def access_of(run, request):
    return next((access.cycle for access in run.accesses if access.sequence == request.sequence
                 and access.address == request.words[1]), None)


def reset_written(run, request):
    """Cycle t_w in which a write-one reset reaches the uplink, one after its register access."""
    access = access_of(run, request)
    return None if access is None else access + 1


def expected_outcome(packet, enable, keep):
    """Independent statement of the suppression rule: the outcome and the payload delivered."""
    if not packet.good:
        return "bad", None
    payload = packet.payload
    if enable and len(payload) > keep and not any(payload[keep:]):
        return ("removed", None) if keep == 0 else ("shortened", payload[:keep])
    return "whole", payload


class SuppressScenario(Scenario):
    traffic_end = 700

    def setup(self, run):
        self.sent = {}
        self.restart = {}
        self.first_after = {}

    def suppression_writes(self, run):
        keep = register_writes(run, ADDR_SUPPRESS_KEEP, lambda data: data & 3)
        enables = {channel: register_writes(run, channel_address(channel, CH_CONTROL), lambda data: bool(data & 4))
                   for channel in range(run.build.channels)}
        return keep, enables

    def outcomes(self, run, channel, lost=()):
        """Each sent packet with its latched pair and outcome; packets cut by a reset are lost."""
        keep_writes, enables = self.suppression_writes(run)
        out = []
        for packet in self.sent.get(channel, []):
            enable = value_at(enables[channel], packet.first, False)
            keep = value_at(keep_writes, packet.first, 0)
            if any(packet.last > start and packet.first <= end for start, end in lost):
                out.append((packet, enable, keep, "lost", None))
                continue
            out.append((packet, enable, keep) + expected_outcome(packet, enable, keep))
        return out

    def counts(self, outcomes):
        return {kind: sum(1 for outcome in outcomes if outcome[3] == kind)
                for kind in ("bad", "removed", "shortened", "whole", "lost")}

    def check_counters(self, run, channels, lost=lambda channel: ()):
        values = read_values(run)
        for channel in channels:
            counts = self.counts(self.outcomes(run, channel, lost(channel)))
            wanted = {f"SUPPRESSED {channel}": counts["removed"] + counts["shortened"],
                      f"BAD_PACKETS {channel}": counts["bad"]}
            for label, value in wanted.items():
                if values.get(label) != value:
                    raise RuntimeError(f"{label} reads {values.get(label)} in the model, "
                                       f"{value} by the suppression rule")

    def read_counters(self, run, frame, channels):
        for channel in channels:
            run.read(frame, channel_address(channel, CH_SUPPRESSED), f"SUPPRESSED {channel}")
            run.read(frame + 5, channel_address(channel, CH_BAD_PACKETS), f"BAD_PACKETS {channel}")
            frame += 10
        return frame

    def no_drops(self, run):
        dropped = [channel.index for channel in run.uplink.channel_states if channel.drop_events]
        if dropped:
            raise RuntimeError(f"channels {dropped} dropped packets, so the traffic is too heavy")


class SuppressMix(SuppressScenario):
    name = "suppress_mix"
    frames = 1360
    traffic_end = 1000
    keep_frames = (280, 520, 760)
    toggle_frames = (400, 640)
    fast_channels = (0, 8, 19)
    pair_frame = 200

    def suppressing(self, channel):
        return channel % 4 != 3

    def rate(self, run, channel):
        scale = 0.7 if run.fec == 8 else 1.0
        if channel in self.fast_channels:
            return 4.0 if self.suppressing(channel) else 1.5 * scale
        return 0.5 * scale

    def draw(self, channel):
        if channel in self.fast_channels:
            return event_draw(0.7, 0.03, bad_share=0.05, data_share=0.1)
        return event_draw(0.4)

    def setup(self, run):
        super().setup(run)
        if run.build.channels <= max(self.fast_channels):
            raise ValueError("suppress_mix needs at least 20 channels")
        frame = 30
        for channel in range(run.build.channels):
            if self.suppressing(channel):
                run.write(frame, channel_address(channel, CH_CONTROL), SUPPRESS_ON, f"suppression on {channel}")
                frame += 6
        self.keep_requests = [run.write(start, ADDR_SUPPRESS_KEEP, keep, f"KEEP {keep}")
                              for keep, start in enumerate(self.keep_frames, 1)]
        run.read(self.keep_frames[0] + 10, ADDR_SUPPRESS_KEEP, "SUPPRESS_KEEP 1")
        self.toggles = [run.write(self.toggle_frames[0], channel_address(1, CH_CONTROL), SUPPRESS_OFF,
                                  "suppression off in flight"),
                        run.write(self.toggle_frames[1], channel_address(1, CH_CONTROL), SUPPRESS_ON,
                                  "suppression on at a length byte")]
        run.read(self.toggle_frames[0] + 10, channel_address(1, CH_CONTROL), "CH_CONTROL 1 off")
        run.read(self.toggle_frames[1] + 10, channel_address(1, CH_CONTROL), "CH_CONTROL 1 on")

        frame = self.traffic_end + 40
        run.read(frame, ADDR_VERSION, "VERSION")
        frame = self.read_counters(run, frame + 5, range(run.build.channels))
        run.write(frame, channel_address(0, CH_SUPPRESSED), 0, "clear SUPPRESSED 0")
        run.read(frame + 5, channel_address(0, CH_SUPPRESSED), "SUPPRESSED 0 cleared")
        run.write(frame + 10, ADDR_SUPPRESS_KEEP, 0, "KEEP 0")
        run.read(frame + 15, ADDR_SUPPRESS_KEEP, "SUPPRESS_KEEP 0")
        if frame + 25 > run.frames:
            raise ValueError(f"suppress_mix needs {frame + 25} frames")

    def anchors(self, run, channel):
        """Packets placed at the cycles of register writes, as (earliest cycle, action)."""
        out = []
        for keep, request in enumerate(self.keep_requests, 1):
            written = access_of(run, request)
            if written is None:
                continue
            # payload byte KEEP - 1 is non-zero, so the old KEEP keeps the packet and the new one shortens it
            payload = bytes([0x3C] * (keep - 1) + [0x5A] + [0] * 3)
            if channel == 2:
                out.append((written - 40, lambda builder, w=written, p=payload: self.spanning(builder, w, p)))
            elif channel == 5:
                out.append((written - 40, lambda builder, w=written, p=payload: self.exact(builder, w, p)))
            elif channel == 6:
                out.append((written - 40, lambda builder, w=written, p=payload: self.exact(builder, w - 1, p)))
            elif channel == 0:
                out.append((written + 40 * FRAME_CYCLES, lambda builder, k=keep: self.pair(builder, k)))
        if channel == 0:
            out.append((self.pair_frame * FRAME_CYCLES, lambda builder: self.pair(builder, 0)))
        if channel == 1:
            off, on = (access_of(run, request) for request in self.toggles)
            if off is not None:
                out.append((off - 40, lambda builder: self.spanning(builder, off, bytes(12))))
            if on is not None:
                out.append((on - 40, lambda builder: self.exact(builder, on, bytes(12))))
        return sorted(out, key=lambda item: item[0])

    @staticmethod
    def spanning(builder, written, payload):
        sent = builder.place(payload, first=written - 6)
        if not sent.first < written <= sent.last:
            raise ValueError(f"channel {builder.channel}: packet does not span the write in cycle {written}")

    @staticmethod
    def exact(builder, first, payload):
        if builder.place(payload, first=first).first != first:
            raise ValueError(f"channel {builder.channel}: no length byte in cycle {first}")

    @staticmethod
    def pair(builder, keep):
        # the second CRC byte of a suppressed packet, then a length byte in the next cycle
        frame = builder.frame(builder.position) + 4
        header = bytes(range(1, keep + 1))
        first = builder.place(header + bytes(6), last=builder.frame_start(frame) + 1)
        if builder.place(header + bytes(3), first=first.last + 1).first != first.last + 1:
            raise ValueError(f"channel {builder.channel}: the pair of packets is not back to back")

    def channel_stream(self, run, channel, phase, segments):
        builder = StreamBuilder(channel, phase, run.cycles, np.random.default_rng([run.seed, channel, 31]))
        builder.idle(1)
        rate = self.rate(run, channel)
        draw = self.draw(channel)
        for earliest, action in self.anchors(run, channel):
            builder.fill(builder.frame_start(builder.frame(earliest) - 4), rate, draw)
            action(builder)
        builder.fill(FRAME_CYCLES * self.traffic_end, rate, draw)
        self.sent[channel] = builder.packets
        return builder.arrays()

    def retry(self, run):
        self.no_drops(run)
        channels = range(run.build.channels)
        self.check_counters(run, channels)
        report = decode_uplink(run.uplink_frames())
        per_keep = {keep: {"suppressed": 0, "short_whole": 0, "bad_zero": 0} for keep in range(4)}
        self.delivery = {}
        for channel in channels:
            outcomes = self.outcomes(run, channel)
            wanted = [outcome[4] for outcome in outcomes if outcome[4] is not None]
            seen = report["packets"].get(channel, [])
            if seen != wanted:
                first = next((index for index, (a, b) in enumerate(zip(seen, wanted)) if a != b),
                             min(len(seen), len(wanted)))
                raise RuntimeError(f"channel {channel}: model delivers {len(seen)} packets, the suppression "
                                   f"rule {len(wanted)}, first difference at packet {first}")
            counts = self.counts(outcomes)
            sent = len(outcomes)
            # the back end keeps its count of events unless KEEP is 0
            if len(seen) != sent - counts["bad"] - counts["removed"]:
                raise RuntimeError(f"channel {channel}: {len(seen)} packets delivered of {sent} sent")
            self.delivery[channel] = {"sent": sent, "delivered": len(seen), **counts}
            for packet, enable, keep, kind, _ in outcomes:
                if not enable:
                    continue
                tally = per_keep[keep]
                tally["suppressed"] += kind in ("removed", "shortened")
                tally["short_whole"] += kind == "whole" and len(packet.payload) <= keep and not any(packet.payload)
                tally["bad_zero"] += kind == "bad" and not any(packet.payload)
        self.per_keep = per_keep
        for keep, tally in per_keep.items():
            needed = dict(tally)
            if keep == 0:
                needed.pop("short_whole")
            if not all(needed.values()):
                raise RuntimeError(f"KEEP {keep} lacks a case: {tally}")
        values = read_values(run)
        if (values["SUPPRESS_KEEP 1"], values["CH_CONTROL 1 off"], values["CH_CONTROL 1 on"],
                values["SUPPRESSED 0 cleared"], values["SUPPRESS_KEEP 0"], values["VERSION"]) != (
                1, SUPPRESS_OFF, SUPPRESS_ON, 0, 0, VERSION_VALUE):
            raise RuntimeError(f"register reads {values}")
        return None

    def summary(self, run):
        return {"measured": {"per_keep": getattr(self, "per_keep", None),
                             "delivery": getattr(self, "delivery", None)}}


class SuppressResets(SuppressScenario):
    name = "suppress_resets"
    frames = 880
    traffic_end = 700
    channels_on = range(8)
    rate_on = 1.2

    def setup(self, run):
        super().setup(run)
        frame = 30
        for channel in self.channels_on:
            run.write(frame, channel_address(channel, CH_CONTROL), SUPPRESS_ON, f"suppression on {channel}")
            frame += 6
        self.resets = [run.write(200, channel_address(2, CH_CONTROL), RESET_SUPPRESS_ON,
                                 "channel reset at a second CRC byte"),
                       run.write(260, channel_address(3, CH_CONTROL), RESET_SUPPRESS_ON,
                                 "channel reset mid-packet")]
        run.write(320, ADDR_SUPPRESS_KEEP, 2, "KEEP 2")
        self.core = run.write(420, ADDR_CONTROL, 0x0001, "uplink core reset")
        frame = self.traffic_end + 40
        frame = self.read_counters(run, frame, self.channels_on)
        run.read(frame, channel_address(2, CH_CONTROL), "CH_CONTROL 2")
        run.read(frame + 5, channel_address(3, CH_CONTROL), "CH_CONTROL 3")
        run.read(frame + 10, ADDR_SUPPRESS_KEEP, "SUPPRESS_KEEP")
        if frame + 20 > run.frames:
            raise ValueError(f"suppress_resets needs {frame + 20} frames")

    def windows(self, run, channel):
        """Cycles from each reset write to the clear that ends its discard, as (write, clear)."""
        out = []
        core = reset_written(run, self.core)
        if core is not None:
            out.append((core, (core // FRAME_CYCLES + 1) * FRAME_CYCLES))
        for index, request in zip((2, 3), self.resets):
            written = reset_written(run, request)
            if channel == index and written is not None:
                out.append((written, self.restart.get(channel, run.cycles)))
        return sorted(out)

    def channel_stream(self, run, channel, phase, segments):
        builder = StreamBuilder(channel, phase, run.cycles, np.random.default_rng([run.seed, channel, 37]))
        builder.idle(1)
        rate = self.rate_on if channel in self.channels_on else 0.4
        draw = event_draw(0.4) if channel in self.channels_on else event_draw(0.8, data_share=0.9)
        core = reset_written(run, self.core)
        for written, clear in self.windows(run, channel):
            builder.fill(builder.frame_start(builder.frame(written) - 12), rate, draw)
            self.at_reset(builder, written, clear, written == core)
            if clear >= run.cycles:
                break
            builder.idle(1, first=clear + 1)
            self.first_after[(channel, written == core)] = (clear, builder.position - 1)
            self.after_reset(builder, written == core)
        builder.fill(FRAME_CYCLES * self.traffic_end, rate, draw)
        self.sent[channel] = builder.packets
        return builder.arrays()

    def at_reset(self, builder, written, clear, core):
        channel = builder.channel
        if core:
            if channel == 4:
                builder.place(bytes(10), good=False, last=written, cut=clear)
            elif channel == 5:
                builder.place(bytes([0x11, 0x22]) + bytes(6), last=written)
            elif channel == 6:
                builder.place(bytes([0x11, 0x22]) + bytes(6), last=written + 1)
            elif channel in self.channels_on:
                builder.place(bytes(30), first=written - 10, cut=clear)
            else:
                builder.place(bytes(builder.rng.integers(1, 256, 20).astype(np.uint8)), first=written - 10, cut=clear)
        elif channel == 2:
            builder.place(bytes(6), last=written)
        elif channel == 3:
            builder.place(bytes(6), last=written + 1)

    def after_reset(self, builder, core):
        # the first packet after the clear latches the pair that the register file kept
        if builder.channel in (2, 5):
            builder.place(bytes([0x33, 0x44]) + bytes(5), first=builder.position)

    def second_pass(self, run):
        pending = [channel for channel in (2, 3) if channel not in self.restart]
        cleared = {channel: n for n, channel, _ in run.uplink.channel_resets}
        if not pending or not all(channel in cleared for channel in pending):
            return False
        for channel in pending:
            self.restart[channel] = FRAME_CYCLES * cleared[channel]
        return True

    def retry(self, run):
        self.no_drops(run)
        core = reset_written(run, self.core)
        self.check_counters(run, self.channels_on, lambda channel: self.windows(run, channel))
        for channel, written in ((2, reset_written(run, self.resets[0])), (5, core)):
            if not any(packet.last == written for packet in self.sent[channel]):
                raise RuntimeError(f"no packet of channel {channel} ends at the write in cycle {written}")
        exact = ((2, False), (3, False), (5, True))
        late = {key: self.first_after.get(key) for key in exact
                if key not in self.first_after or self.first_after[key][1] != self.first_after[key][0] + 1}
        if late:
            raise RuntimeError(f"idle bytes after a clear later than its next cycle: {late}")
        if len(run.uplink.core_resets) != 1 or len(run.uplink.channel_resets) != 2:
            raise RuntimeError("the resets did not land")
        values = read_values(run)
        if (values["CH_CONTROL 2"], values["CH_CONTROL 3"], values["SUPPRESS_KEEP"]) != (SUPPRESS_ON, SUPPRESS_ON, 2):
            raise RuntimeError(f"register reads {values}")
        return None

    def summary(self, run):
        lost = lambda channel: self.windows(run, channel)
        return {"measured": {"outcomes": {channel: self.counts(self.outcomes(run, channel, lost(channel)))
                                          for channel in self.channels_on},
                             "channel_resets": run.uplink.channel_resets,
                             "core_resets": run.uplink.core_resets}}


class SuppressCoreWindow(SuppressScenario):
    name = "suppress_core_window"
    frames = 1110
    traffic_end = 830
    first_round = 190
    round_frames = 160
    offsets = range(-4, 5)
    swept = range(9)
    bad = range(9, 18)
    busy = range(18, 24)

    def offset(self, channel, round_index):
        return (channel % len(self.offsets) + 2 * round_index) % len(self.offsets) + self.offsets[0]

    def setup(self, run):
        super().setup(run)
        if run.build.channels < 24:
            raise ValueError(f"{self.name} needs 24 channels")

        # a downlink phase that puts every register access in the cycle of a frame enable
        run.drop = 48 + run.drop % 8
        frame = 30
        for channel in range(24):
            run.write(frame, channel_address(channel, CH_CONTROL), SUPPRESS_ON, f"suppression on {channel}")
            frame += 6

        # one core reset under each KEEP, counters read after each
        self.cores = []
        for keep in range(4):
            base = self.first_round + keep * self.round_frames
            run.write(base, ADDR_SUPPRESS_KEEP, keep, f"KEEP {keep}")
            self.place_reset(run, keep, base)
            frame = base + 60
            for channel in self.swept:
                run.read(frame, channel_address(channel, CH_SUPPRESSED), f"SUPPRESSED {channel} round {keep}")
                frame += REQUEST_FRAMES
            for channel in self.bad:
                run.read(frame, channel_address(channel, CH_BAD_PACKETS), f"BAD_PACKETS {channel} round {keep}")
                frame += REQUEST_FRAMES

        frame = self.read_counters(run, self.traffic_end, range(24))
        for channel in (0, 9, 18):
            run.read(frame, channel_address(channel, CH_DROPPED), f"DROPPED {channel}")
            frame += REQUEST_FRAMES
        run.read(frame, counter_address("WATCHDOG"), "WATCHDOG")
        run.read(frame + 5, ADDR_SEU_STATUS, "SEU_STATUS")
        run.read(frame + 10, ADDR_SUPPRESS_KEEP, "SUPPRESS_KEEP")
        if frame + 20 > run.frames:
            raise ValueError(f"{self.name} needs {frame + 20} frames")

    def place_reset(self, run, keep, base):
        self.cores.append(run.write(base + 40, ADDR_CONTROL, 0x0001, f"uplink core reset {keep}"))

    def windows(self, run):
        """Each core reset as (t_w, T), with the input discarded in cycles t_w + 1 to T."""
        out = []
        for request in self.cores:
            written = reset_written(run, request)
            if written is not None:
                out.append((written, (written // FRAME_CYCLES + 1) * FRAME_CYCLES))
        return out

    def channel_stream(self, run, channel, phase, segments):
        builder = StreamBuilder(channel, phase, run.cycles, np.random.default_rng([run.seed, channel, 43]))
        builder.idle(1)
        draw = event_draw(0.4)
        for round_index, (written, clear) in enumerate(self.windows(run)):
            if clear >= run.cycles:
                break
            keep = round_index
            last = written + self.offset(channel, round_index)
            if channel in self.busy:
                builder.fill(builder.frame_start(builder.frame(written) - 12), 1.2, draw)
                builder.place(bytes(30), first=written - 10, cut=clear)
            elif channel in self.swept:
                sent = builder.place(bytes(range(1, keep + 1)) + bytes(6), last=last)
            else:
                sent = builder.place(bytes(8), good=False, last=last)
            if channel not in self.busy and sent.last != last:
                raise ValueError(f"channel {channel}: packet ends in cycle {sent.last}, not {last}")
            builder.idle(1, first=clear + 1)
        if channel in self.busy:
            builder.fill(FRAME_CYCLES * self.traffic_end, 1.2, draw)
        self.sent[channel] = builder.packets
        return builder.arrays()

    def retry(self, run):
        self.no_drops(run)
        self.check_resets(run)
        self.check_counters(run, range(24), lambda channel: self.windows(run))

        # a packet is counted if and only if its second CRC byte is no later than t_w
        values = read_values(run)
        for round_index in range(4):
            for channel in list(self.swept) + list(self.bad):
                name = "SUPPRESSED" if channel in self.swept else "BAD_PACKETS"
                count = sum(1 for index in range(round_index + 1) if self.offset(channel, index) <= 0)
                label = f"{name} {channel} round {round_index}"
                if values.get(label) != count:
                    raise RuntimeError(f"{label} reads {values.get(label)} in the model, {count} by the window")
        if any(values.get(label) != value for label, value in self.final_values().items()):
            raise RuntimeError(f"register reads {values}")
        return None

    def check_resets(self, run):
        accesses = [access_of(run, request) for request in self.cores]
        if None in accesses or any(access % FRAME_CYCLES for access in accesses):
            raise RuntimeError(f"core reset accesses {accesses} are not all in the cycle of a frame enable")
        wanted = [access // FRAME_CYCLES + 1 for access in accesses]
        if run.uplink.core_resets != wanted:
            raise RuntimeError(f"core resets at enables {run.uplink.core_resets}, not {wanted}")

    def final_values(self):
        return {"DROPPED 0": 0, "DROPPED 9": 0, "DROPPED 18": 0, "WATCHDOG": 0, "SEU_STATUS": 0,
                "SUPPRESS_KEEP": 3}

    def summary(self, run):
        # the model's counter events of each packet placed at a window
        table = {}
        for round_index, (written, _) in enumerate(self.windows(run)):
            for channel in list(self.swept) + list(self.bad):
                state = run.uplink.channel_states[channel]
                events = state.suppress_events if channel in self.swept else state.bad_events
                last = written + self.offset(channel, round_index)
                kind = "suppressed" if channel in self.swept else "bad"
                key = f"KEEP {round_index} {kind} t_w{last - written:+d}"
                table[key] = "counted" if last + 1 in events else "discarded"
        return {"measured": {"windows": self.windows(run), "core_resets": run.uplink.core_resets,
                             "outcomes": table}}


class SuppressWatchdogWindow(SuppressCoreWindow):
    name = "suppress_watchdog_window"
    event_frame = 45
    clear_frame = 152
    # furthest move of an event, in frames
    most_earlier = 20

    def __init__(self):
        self.earlier = [0] * 4

    def setup(self, run):
        self.events = []
        run.write(20, ADDR_STATUS_INTERVAL, 64, "status interval 64")
        super().setup(run)

    def place_reset(self, run, keep, base):
        # The testbench holds the watchdog's boundary input low from enable e - 15 to enable e.
        # Enable e - 16 takes the boundaries of payload e - 17 and restarts the count, so e is
        # the 16th enable without one.
        event = base + self.event_frame - self.earlier[keep]
        self.events.append(event)
        first = FRAME_CYCLES * (event - WATCHDOG_FRAMES + 1)
        run.holds.append((first, FRAME_CYCLES * event + 1 - first))
        run.read(event + 5, counter_address("WATCHDOG"), f"WATCHDOG round {keep}")
        run.read(event + 10, ADDR_SEU_STATUS, f"SEU_STATUS round {keep}")
        run.write(base + self.clear_frame, ADDR_CONTROL, 0x0004, f"alarm clear {keep}")

    def windows(self, run):
        return [(FRAME_CYCLES * event + 1, FRAME_CYCLES * (event + 1)) for event in self.events]

    def retry(self, run):
        # Payload e - 17 must begin a record, or the round's event moves one enable earlier.
        # The move changes no traffic that reaches the new payload e - 17.
        for keep, event in enumerate(self.events):
            if not run.uplink.record_starts[event - WATCHDOG_FRAMES - 1]:
                if self.earlier[keep] == self.most_earlier:
                    first = event - WATCHDOG_FRAMES - 1
                    raise RuntimeError(f"round {keep}: payloads {first} to {first + self.most_earlier} "
                                       "begin no record")
                self.earlier[keep] += 1
                return REPLAN
        return super().retry(run)

    def check_resets(self, run):
        uplink = run.uplink
        if uplink.watchdog_events != self.events:
            raise RuntimeError(f"watchdog events at enables {uplink.watchdog_events}, not {self.events}")
        wanted = [event + 1 for event in self.events]
        if uplink.core_resets != wanted:
            raise RuntimeError(f"core resets at enables {uplink.core_resets}, not {wanted}")

        values = read_values(run)
        for keep in range(4):
            wanted = {f"WATCHDOG round {keep}": keep + 1, f"SEU_STATUS round {keep}": 1}
            if any(values.get(label) != value for label, value in wanted.items()):
                raise RuntimeError(f"round {keep} reads {values}")

    def final_values(self):
        return dict(super().final_values(), WATCHDOG=4)


def early_record(uplink, payload):
    """Whether a record begins in the first half of the payload."""
    return any(start < PAYLOAD_BYTES // 2 for start in uplink.record_starts[payload])


class WatchdogBoundary(Scenario):
    name = "watchdog_boundary"
    frames = 320
    latest = 150
    earliest = 60

    def __init__(self):
        self.last_seen = self.latest

    def profile(self, run, channel):
        return ("random", "backlogged", "light", "dirty")[channel % 4]

    def setup(self, run):
        # The hold starts one cycle after enable m + 1, which takes the boundaries of payload m,
        # and covers the enables that take payloads m + 1 to m + 16, so the event is at m + 17.
        # A report of payload m in any earlier cycle would move the event to m + 16.
        self.event = self.last_seen + WATCHDOG_FRAMES + 1
        first = FRAME_CYCLES * (self.last_seen + 1) + 1
        run.holds.append((first, FRAME_CYCLES * self.event + 1 - first))
        run.read(self.event + 5, counter_address("WATCHDOG"), "WATCHDOG")
        run.read(self.event + 10, ADDR_SEU_STATUS, "SEU_STATUS")
        run.write(self.event + 40, ADDR_CONTROL, 0x0004, "alarm clear")
        run.read(self.event + 50, ADDR_SEU_STATUS, "SEU_STATUS after the clear")

    def segments(self, run, channel):
        written = FRAME_CYCLES * self.event + 1
        profile = self.profile(run, channel)
        return [Segment(0, profile, thin_from=written - FRAME_CYCLES),
                Segment(written + FRAME_CYCLES, profile)]

    def retry(self, run):
        # m is the latest payload up to 150 with a record in its first half. Such a record is
        # chosen well before enable m + 1, so a report made as the payload is built comes early.
        # The traffic up to payload m does not depend on m, so one new plan settles it.
        uplink = run.uplink
        if not early_record(uplink, self.last_seen):
            found = [n for n in range(self.earliest, self.last_seen) if early_record(uplink, n)]
            if not found:
                raise RuntimeError(f"no payload from {self.earliest} to {self.last_seen} begins a record "
                                   "in its first half")
            self.last_seen = found[-1]
            return REPLAN

        if uplink.watchdog_events != [self.event] or uplink.core_resets != [self.event + 1]:
            raise RuntimeError(f"watchdog events at enables {uplink.watchdog_events} and core resets at "
                               f"{uplink.core_resets}, not {self.event} and {self.event + 1}")
        values = read_values(run)
        wanted = {"WATCHDOG": 1, "SEU_STATUS": 1, "SEU_STATUS after the clear": 0}
        if any(values.get(label) != value for label, value in wanted.items()):
            raise RuntimeError(f"register reads {values}")
        return None

    def summary(self, run):
        starts = run.uplink.record_starts[self.last_seen]
        return {"measured": {"last_payload": self.last_seen, "watchdog_events": run.uplink.watchdog_events,
                             "last_payload_starts": starts}}


class EfficiencySuppress(Efficiency):
    name = "efficiency_suppress"
    frames = 3000

    def setup(self, run):
        frame = 30
        for channel in range(run.build.channels):
            run.write(frame, channel_address(channel, CH_CONTROL), SUPPRESS_ON, f"suppression on {channel}")
            frame += 6
        run.write(frame, ADDR_SUPPRESS_KEEP, 2, "KEEP 2")
        frame = run.frames - 40
        run.read(frame, channel_address(run.build.channels - 1, CH_CONTROL), "CH_CONTROL last")
        run.read(frame + 5, ADDR_SUPPRESS_KEEP, "SUPPRESS_KEEP")
        run.read(frame + 10, channel_address(0, CH_SUPPRESSED), "SUPPRESSED 0")

    def retry(self, run):
        suppressed = sum(len(channel.suppress_events) for channel in run.uplink.channel_states)
        values = read_values(run)
        if suppressed or (values["CH_CONTROL last"], values["SUPPRESS_KEEP"], values["SUPPRESSED 0"]) != (
                SUPPRESS_ON, 2, 0):
            raise RuntimeError(f"{suppressed} packets suppressed, register reads {values}")
        return None


def event_stream(run, channel, phase):
    """Empty events among the packets of a front end, sent through the whole run."""
    builder = StreamBuilder(channel, phase, run.cycles, np.random.default_rng([run.seed, channel, 41]))
    builder.idle(1)
    builder.fill(run.cycles, 1.0, event_draw(0.5))
    return builder.arrays()


class SeuSuppress(SeuAlarm):
    name = "seu_suppress"
    broadcast = False
    interval_frame = 200

    def setup(self, run):
        if run.upsets:
            frame = 30
            for address, value, label in self.suppression_settings(range(run.build.channels)):
                run.write(frame, address, value, label)
                frame += 6
        super().setup(run)

    def suppression_settings(self, channels):
        return [(channel_address(channel, CH_CONTROL), SUPPRESS_ON, f"suppression on {channel}")
                for channel in channels] + [(ADDR_SUPPRESS_KEEP, 1, "KEEP 1")]

    def sends_events(self, run, channel):
        return channel % 2 == 0

    def channel_stream(self, run, channel, phase, segments):
        if not self.sends_events(run, channel):
            return super().channel_stream(run, channel, phase, segments)
        return event_stream(run, channel, phase)

    def suppressed_enough(self, run, least=100):
        if sum(len(channel.suppress_events) for channel in run.uplink.channel_states) < least:
            raise RuntimeError("too few packets suppressed under upsets")

    def retry(self, run):
        late = super().retry(run)
        if late is None:
            self.suppressed_enough(run)
        return late


SCENARIOS.update({scenario.name: scenario for scenario in (
    SuppressMix, SuppressResets, SuppressCoreWindow, SuppressWatchdogWindow, WatchdogBoundary,
    EfficiencySuppress, SeuSuppress)})


# clock-phase monitor

CLKMON_EDGE = 0x0001
CLKMON_OFFSET = 0x0002
CLKMON_RELEASE = 0x0001
CLKMON_ALARM_CLEAR = 0x0002
# uniform jitter of a dithering clock, in cycles: its edges span just under one cycle
DITHER_JITTER = 0.49
# largest phase step of a drift between settings of clkmon_dither, in cycles
DITHER_STEP = 0.45


def clkmon_counter(name):
    return CLKMON_COUNTER_BASE + CLKMON_COUNTERS.index(name)


class ClkmonScenario(Scenario):
    """Requests placed one after another from a cursor, and a clock wave built alongside."""
    frames = 600
    first_frame = 30
    drop = None

    def profile(self, run, channel):
        return "light" if channel == 0 else "quiet"

    def setup(self, run):
        if self.drop is not None:
            run.drop = self.drop
        run.clock = ClockWave(run.seed)
        self.cursor = self.first_frame
        self.flag_rule = None
        self.phase_reads = []
        self.stimulus(run)
        if self.cursor > run.frames - 10:
            raise ValueError(f"{self.name} needs {self.cursor + 10} frames, not {run.frames}")

    def stimulus(self, run):
        pass

    def write(self, run, address, data, label=None, frame=None):
        frame = self.cursor if frame is None else max(frame, self.cursor)
        request = run.write(frame, address, data, label)
        self.cursor = frame + REQUEST_FRAMES
        return request

    def read(self, run, address, label, frame=None):
        frame = self.cursor if frame is None else max(frame, self.cursor)
        request = run.read(frame, address, label)
        self.cursor = frame + REQUEST_FRAMES
        return request

    def reads(self, run, addresses, tag, frame=None):
        for address in addresses:
            self.read(run, address, f"{CLKMON_NAMES[address]} {tag}", frame)
            frame = None

    def applies(self, run, request):
        """First frame whose settings hold a write: the load is at the next enable."""
        return self.applies_from(run, request.frame)

    def applies_from(self, run, frame):
        return run.access_cycle(frame) // FRAME_CYCLES + 2

    def after(self, run, cycle, frame=None):
        """First free request frame whose access lies after cycle."""
        frame = self.cursor if frame is None else max(frame, self.cursor)
        while run.access_cycle(frame) <= cycle:
            frame += 1
        return frame

    def expect(self, run, rules):
        values = read_values(run)
        for label, wanted in rules:
            test = wanted if callable(wanted) else (lambda value, wanted=wanted: value == wanted)
            if values.get(label) is None or not test(values[label]):
                raise RuntimeError(f"{self.name}: {label} reads {values.get(label)}, not as the stimulus intends")

    def clock_check(self, run):
        """What the captured frames must show: every monitor read and the clock-alarm flags."""
        reads = []
        values = read_values(run)
        for request in run.requests:
            address = request.words[1]
            if request.words[0] >> 8 & 0xF == CMD_READ and address in CLKMON_ADDRESSES:
                reads.append([address, values[request.label], request.label])
        flags = [[(message[2] << 8) | message[3], message[4] >> 5 & 1] for _, message in run.uplink.statuses]
        return {"reads": reads, "flags": flags, "flag_rule": self.flag_rule, "phases": self.phase_reads,
                "window": getattr(self, "exponent", None)}

    def summary(self, run):
        monitor = run.clock_monitor
        return {"measured": {"clkmon_reads": {label: value for label, value in read_values(run).items()
                                              if label and label.startswith("CLKMON")},
                             "clkmon_windows": len(monitor.windows),
                             "clkmon_records": len(monitor.records)}}


class ClkmonDither(ClkmonScenario):
    name = "clkmon_dither"
    frames = 1320
    exponent = 6
    # one setting in each edge cycle, at fractions of a cycle; the first and last dither
    # between cycle 8 and cycle 0 of the next frame
    settings = (0.1, 1.35, 2.5, 3.8, 4.62, 5.2, 6.45, 7.7, 8.95)

    def stimulus(self, run):
        self.write(run, ADDR_STATUS_INTERVAL, 64, "status interval at its minimum")
        start = self.applies(run, self.write(run, CLKMON_ADDR_CONTROL, CLKMON_EDGE | self.exponent << 4,
                                             "edge monitor on"))
        length = 1 << self.exponent
        clock = run.clock
        phase = self.settings[0]
        clock.run(0, start, phase, DITHER_JITTER)
        for index, target in enumerate(self.settings):
            # a drift without jitter opens the first of two windows, and the second is read
            first = start + 2 * length * index
            steps = int(np.ceil(abs(target - phase) / DITHER_STEP))
            if steps:
                step = (target - phase) / steps
                clock.run(first, first + steps, phase + step, 0.0, step)
            clock.run(first + steps, first + 2 * length, target, DITHER_JITTER)
            phase = target
            self.write(run, CLKMON_ADDR_COMMAND, CLKMON_RELEASE, f"release of mixed window {index}",
                       self.after(run, FRAME_CYCLES * (first + length) + 2))
            if index == len(self.settings) - 1:
                self.write(run, CLKMON_ADDR_EDGE_REF, 8, "edge reference 8")
                self.write(run, CLKMON_ADDR_EDGE_LIMIT, 1, "edge limit 1")
                self.write(run, CLKMON_ADDR_EDGE_RANGE, 0, "edge range clear")
            frame = self.after(run, FRAME_CYCLES * (first + 2 * length) + 2)
            labels = [f"CLKMON_BIN{p} setting {index}" for p in range(9)]
            self.read(run, CLKMON_ADDR_HELD_WINDOW, f"CLKMON_HELD_WINDOW setting {index}", frame)
            for p, label in enumerate(labels):
                self.read(run, CLKMON_ADDR_BIN_BASE + p, label)
            self.write(run, CLKMON_ADDR_COMMAND, CLKMON_RELEASE, f"release of setting {index}")
            self.phase_reads.append({"phase": target, "labels": labels})
        clock.run(start + 2 * length * len(self.settings), run.frames + 2, phase, DITHER_JITTER)
        self.reads(run, [CLKMON_ADDR_STATUS, CLKMON_ADDR_EDGE_RANGE, CLKMON_ADDR_EDGE_PHASE]
                   + [clkmon_counter(name) for name in CLKMON_COUNTERS[:4]], "end")
        self.flag_rule = "clear"

    def retry(self, run):
        self.expect(run, [("CLKMON_MISSING end", 0), ("CLKMON_DOUBLED end", 0), ("CLKMON_EARLY end", 0),
                          ("CLKMON_STATUS end", lambda value: value & 0x7 == 0),
                          ("CLKMON_EDGE_RANGE end", 0x0100),
                          ("CLKMON_EDGE_CHANGES end", lambda value: value > 0)])
        values = read_values(run)
        for index, reads in enumerate(self.phase_reads):
            bins = [values[label] for label in reads["labels"]]
            if abs(sum(bins) - (1 << self.exponent)) > 1 or sum(1 for count in bins if count) > 2:
                raise RuntimeError(f"setting {index} holds bins {bins}")
        return None


class ClkmonDrift(ClkmonScenario):
    name = "clkmon_drift"
    frames = 540

    def stimulus(self, run):
        clock = run.clock
        self.write(run, ADDR_STATUS_INTERVAL, 64, "status interval at its minimum")
        self.write(run, CLKMON_ADDR_EDGE_REF, 3, "edge reference 3")
        self.write(run, CLKMON_ADDR_EDGE_LIMIT, 1, "edge limit 1")
        self.write(run, CLKMON_ADDR_CONTROL, CLKMON_EDGE | 4 << 4, "edge monitor on")

        # out to cycle 6 and back, then down across the frame boundary to cycle 8 and back
        phase = clock.run(0, 120, 3.5, 0.3)
        phase = clock.run(120, 132, phase + 0.25, 0.0, 0.25)
        clock.run(132, 180, 6.5, 0.3)
        phase = clock.run(180, 192, 6.25, 0.0, -0.25)
        clock.run(192, 230, 3.5, 0.3)
        clock.run(230, 246, 3.25, 0.0, -0.25)
        clock.run(246, 280, -0.5, 0.3)
        clock.run(280, 296, -0.25, 0.0, 0.25)
        clock.run(296, 400, 3.5, 0.3)
        self.reads(run, [CLKMON_ADDR_EDGE_PHASE, CLKMON_ADDR_STATUS], "at cycle 6", 150)
        self.reads(run, [CLKMON_ADDR_EDGE_PHASE], "at cycle 8", 262)
        self.reads(run, [CLKMON_ADDR_STATUS, CLKMON_ADDR_EDGE_RANGE, CLKMON_ADDR_EDGE_PHASE,
                         clkmon_counter("CLKMON_EDGE_CHANGES")], "after the drift", 305)

        # only the monitor's own command clears its alarms
        self.write(run, ADDR_CONTROL, 0x0004, "global alarm clear")
        self.reads(run, [CLKMON_ADDR_STATUS], "after the global clear")
        self.write(run, CLKMON_ADDR_EDGE_RANGE, 0, "edge range clear")
        self.write(run, clkmon_counter("CLKMON_EDGE_CHANGES"), 0, "edge change clear")
        self.reads(run, [CLKMON_ADDR_STATUS, CLKMON_ADDR_EDGE_RANGE, clkmon_counter("CLKMON_EDGE_CHANGES")],
                   "after the clears")
        self.write(run, CLKMON_ADDR_COMMAND, CLKMON_ALARM_CLEAR, "alarm clear")
        self.reads(run, [CLKMON_ADDR_STATUS], "after the alarm clear")

        # a restart with the clock stopped clears the settled cycle and keeps the current value
        self.write(run, CLKMON_ADDR_CONTROL, 0, "edge monitor off", 405)
        restart = self.write(run, CLKMON_ADDR_CONTROL, CLKMON_EDGE | 4 << 4, "edge monitor on again")
        self.reads(run, [CLKMON_ADDR_EDGE_PHASE, CLKMON_ADDR_STATUS], "after the restart",
                   self.applies(run, restart))
        resume = self.cursor + 2
        clock.run(resume, run.frames + 2, 3.5, 0.3)
        self.reads(run, [CLKMON_ADDR_EDGE_PHASE, clkmon_counter("CLKMON_MISSING")], "after the resume",
                   resume + 6)
        self.write(run, CLKMON_ADDR_COMMAND, CLKMON_ALARM_CLEAR, "second alarm clear")
        self.reads(run, [CLKMON_ADDR_STATUS], "at the end")
        self.flag_rule = "set and cleared"

    def retry(self, run):
        self.expect(run, [
            ("CLKMON_EDGE_PHASE at cycle 6", lambda value: value & 0xFF == 0x63),
            ("CLKMON_STATUS at cycle 6", lambda value: value & 0x7 == 0x1),
            ("CLKMON_EDGE_PHASE at cycle 8", lambda value: value & 0xFF == 0x8C),
            ("CLKMON_EDGE_RANGE after the drift", 0x030C),
            ("CLKMON_STATUS after the global clear", lambda value: value & 0x7 == 0x1),
            ("CLKMON_STATUS after the clears", lambda value: value & 0x7 == 0x1),
            ("CLKMON_EDGE_CHANGES after the clears", 0),
            ("CLKMON_STATUS after the alarm clear", lambda value: value & 0x7 == 0),
            ("CLKMON_EDGE_PHASE after the restart", lambda value: value >> 8 == 0 and value & 0xFF == 0x30),
            ("CLKMON_STATUS after the restart", lambda value: value & 0x10 == 0),
            ("CLKMON_EDGE_PHASE after the resume", 0x330),
            ("CLKMON_MISSING after the resume", lambda value: value > 0),
            ("CLKMON_STATUS at the end", lambda value: value & 0x7 == 0)])
        values = read_values(run)
        if values["CLKMON_EDGE_CHANGES after the drift"] < 4:
            raise RuntimeError("the drift counted fewer than four changes")
        return None


class ClkmonFaults(ClkmonScenario):
    name = "clkmon_faults"
    frames = 600
    # every access is in cycle 9m + 6, and every edge at sample 9k + 2
    drop = 0

    def at_access(self, run, cycle):
        frame = self.after(run, cycle - 1)
        if run.access_cycle(frame) != cycle:
            raise ValueError(f"no access of clkmon_faults in cycle {cycle}")
        return frame

    def stimulus(self, run):
        clock = run.clock
        self.write(run, ADDR_STATUS_INTERVAL, 64, "status interval at its minimum")
        self.write(run, CLKMON_ADDR_EDGE_REF, 2, "edge reference 2")
        self.write(run, CLKMON_ADDR_EDGE_LIMIT, 0, "edge limit 0")
        self.write(run, CLKMON_ADDR_CONTROL, CLKMON_EDGE | 5 << 4, "edge monitor on")

        # a lost edge, then whole-cycle glitches at every spacing from 2 to 7
        clock.run(0, 330, 2.5)
        clock.drop(100)
        for index, spacing in enumerate(range(2, 8)):
            clock.extra(120 + 20 * index, spacing)

        # The missing edge of sample 9 * 99 + 12 is counted at the edge that ends cycle t + 3, and
        # the early edge of sample 9 * 121 + 2 after the glitch of spacing 2 is read from t + 4.
        self.reads(run, [clkmon_counter("CLKMON_MISSING")], "in cycle t + 3",
                   self.at_access(run, FRAME_CYCLES * 99 + 12 + 3))
        self.reads(run, [clkmon_counter("CLKMON_EARLY")], "in cycle t + 4",
                   self.at_access(run, FRAME_CYCLES * 121 + 2 + 4))
        self.reads(run, [clkmon_counter(name) for name in ("CLKMON_MISSING", "CLKMON_DOUBLED", "CLKMON_EARLY",
                                                           "CLKMON_EDGE_CHANGES")]
                   + [CLKMON_ADDR_STATUS, CLKMON_ADDR_EDGE_RANGE, CLKMON_ADDR_EDGE_PHASE], "after the glitches", 245)

        # the global alarm clear and the counter and range clears leave the fault alarm set
        self.write(run, ADDR_CONTROL, 0x0004, "global alarm clear")
        self.write(run, clkmon_counter("CLKMON_DOUBLED"), 0, "doubled clear")
        self.write(run, CLKMON_ADDR_EDGE_RANGE, 0, "edge range clear")
        self.reads(run, [CLKMON_ADDR_STATUS, clkmon_counter("CLKMON_DOUBLED")], "after the clears")
        self.write(run, CLKMON_ADDR_COMMAND, CLKMON_ALARM_CLEAR, "alarm clear")
        self.reads(run, [CLKMON_ADDR_STATUS], "after the alarm clear")

        # a doubled edge just before the clock stops leaves the phase of the edge before it
        glitch = FRAME_CYCLES * 329 + 2.5
        clock.pulses[-1] = (int(glitch * CLKMON_CYCLE_PS), int((glitch + 2) * CLKMON_CYCLE_PS))
        clock.pulses.append((int((glitch + 4) * CLKMON_CYCLE_PS), int((glitch + 6) * CLKMON_CYCLE_PS)))
        frame = self.after(run, FRAME_CYCLES * 329 + 6 + 3)
        if run.access_cycle(frame) >= FRAME_CYCLES * 340:
            raise ValueError("the read of clkmon_faults misses the stopped clock")
        self.reads(run, [CLKMON_ADDR_EDGE_PHASE], "after a glitch", frame)

        # a stopped clock, then phase jumps: later by 3, earlier by 3, earlier by 6, later by 2
        clock.run(340, 380, 2.5)
        clock.run(380, 420, 5.5)
        clock.run(420, 459, 2.5)
        clock.run(459, 460, 2.5, high=1.5)
        clock.run(460, 500, -3.5)
        clock.run(500, run.frames + 2, -1.5)
        self.reads(run, [clkmon_counter(name) for name in ("CLKMON_MISSING", "CLKMON_DOUBLED", "CLKMON_EARLY",
                                                           "CLKMON_EDGE_CHANGES")]
                   + [CLKMON_ADDR_STATUS, CLKMON_ADDR_EDGE_RANGE, CLKMON_ADDR_EDGE_PHASE], "at the end", 530)
        self.flag_rule = "set and cleared"

    def retry(self, run):
        self.expect(run, [
            ("CLKMON_MISSING after the glitches", 1), ("CLKMON_DOUBLED after the glitches", 6),
            ("CLKMON_EARLY after the glitches", 6), ("CLKMON_EDGE_CHANGES after the glitches", 0),
            ("CLKMON_STATUS after the glitches", lambda value: value & 0x7 == 0x4),
            ("CLKMON_EDGE_RANGE after the glitches", 0),
            ("CLKMON_STATUS after the clears", lambda value: value & 0x7 == 0x4),
            ("CLKMON_DOUBLED after the clears", 0),
            ("CLKMON_STATUS after the alarm clear", lambda value: value & 0x7 == 0),
            ("CLKMON_EDGE_PHASE after a glitch", 0x220),
            ("CLKMON_MISSING in cycle t + 3", 0), ("CLKMON_EARLY in cycle t + 4", 1),
            ("CLKMON_DOUBLED at the end", 2), ("CLKMON_EARLY at the end", 7),
            ("CLKMON_EDGE_CHANGES at the end", 4),
            ("CLKMON_STATUS at the end", lambda value: value & 0x7 == 0x5)])
        values = read_values(run)
        if values["CLKMON_MISSING at the end"] < values["CLKMON_MISSING after the glitches"] + 5:
            raise RuntimeError("the stopped clock and the late jumps counted too few missing edges")
        return None


class ClkmonOffset(ClkmonScenario):
    name = "clkmon_offset"
    frames = 540
    # the aligner locks at offset 71
    drop = 1

    def stimulus(self, run):
        run.clock.run(0, run.frames + 2, 2.5, 0.3)
        self.write(run, ADDR_STATUS_INTERVAL, 64, "status interval at its minimum")
        self.write(run, CLKMON_ADDR_OFFSET_REF, 70, "offset reference 70")
        self.write(run, CLKMON_ADDR_OFFSET_LIMIT, 2, "offset limit 2")
        self.write(run, CLKMON_ADDR_CONTROL, CLKMON_OFFSET, "offset monitor on")
        self.reads(run, [CLKMON_ADDR_OFFSET, CLKMON_ADDR_STATUS], "at 71", 60)

        # one bit gained moves the lock from 71 to 0, five lost move it to 67, and a burst unlocks
        run.slips.append((run.bit_of_frame(90) + 30, -1))
        self.reads(run, [CLKMON_ADDR_OFFSET, CLKMON_ADDR_OFFSET_RANGE, CLKMON_ADDR_STATUS,
                         clkmon_counter("CLKMON_OFFSET_CHANGES")], "at 0", 150)
        run.slips.append((run.bit_of_frame(200) + 1 + 30, 5))
        self.reads(run, [CLKMON_ADDR_OFFSET, CLKMON_ADDR_STATUS, clkmon_counter("CLKMON_OFFSET_CHANGES")],
                   "at 67", 260)
        self.write(run, CLKMON_ADDR_OFFSET_LIMIT, 3, "offset limit 3")
        self.write(run, CLKMON_ADDR_OFFSET_RANGE, 0, "offset range clear")
        self.write(run, CLKMON_ADDR_COMMAND, CLKMON_ALARM_CLEAR, "alarm clear")
        self.reads(run, [CLKMON_ADDR_STATUS], "after the clears")
        run.bursts.append((run.bit_of_frame(330) - 4 + 30, 12 * FRAME_BITS))
        self.reads(run, [CLKMON_ADDR_OFFSET, CLKMON_ADDR_OFFSET_RANGE, CLKMON_ADDR_STATUS,
                         clkmon_counter("CLKMON_OFFSET_CHANGES")], "after the unlock", 400)

        # references 32, 31 and 30 put the relock at 67 at D_o = 35, -36 and -35
        self.write(run, CLKMON_ADDR_OFFSET_LIMIT, 35, "offset limit 35")
        self.write(run, CLKMON_ADDR_OFFSET_REF, 32, "offset reference 32")
        self.write(run, CLKMON_ADDR_OFFSET_RANGE, 0, "offset range clear at 35")
        self.reads(run, [CLKMON_ADDR_OFFSET, CLKMON_ADDR_OFFSET_RANGE, CLKMON_ADDR_STATUS], "at 35")
        self.write(run, CLKMON_ADDR_OFFSET_REF, 31, "offset reference 31")
        self.reads(run, [CLKMON_ADDR_OFFSET, CLKMON_ADDR_OFFSET_RANGE, CLKMON_ADDR_STATUS], "at -36")
        self.write(run, CLKMON_ADDR_OFFSET_LIMIT, 36, "offset limit 36")
        self.write(run, CLKMON_ADDR_COMMAND, CLKMON_ALARM_CLEAR, "alarm clear at limit 36")
        self.write(run, CLKMON_ADDR_OFFSET_RANGE, 0, "offset range clear at -36")
        self.reads(run, [CLKMON_ADDR_OFFSET_RANGE, CLKMON_ADDR_STATUS], "at -36 with limit 36")

        # the reference moves before the limit drops, so that -36 never meets limit 35 again
        self.write(run, CLKMON_ADDR_OFFSET_REF, 30, "offset reference 30")
        self.write(run, CLKMON_ADDR_OFFSET_LIMIT, 35, "offset limit 35 at -35")
        self.reads(run, [CLKMON_ADDR_OFFSET, CLKMON_ADDR_OFFSET_RANGE, CLKMON_ADDR_STATUS], "at -35")
        self.flag_rule = "set and cleared"

    def retry(self, run):
        offsets = [period.offset for period in run.receiver.periods]
        if offsets != [71, 0, 67, 67] or not run.receiver.periods[2].unlocked:
            raise RuntimeError(f"the aligner locked at {offsets}")
        self.expect(run, [
            ("CLKMON_OFFSET at 71", 71 << 8 | 1), ("CLKMON_STATUS at 71", lambda value: value & 0xC7 == 0xC0),
            ("CLKMON_OFFSET at 0", 2), ("CLKMON_OFFSET_RANGE at 0", 0x0201),
            ("CLKMON_STATUS at 0", lambda value: value & 0x7 == 0), ("CLKMON_OFFSET_CHANGES at 0", 1),
            ("CLKMON_OFFSET at 67", 67 << 8 | 0x7D), ("CLKMON_STATUS at 67", lambda value: value & 0x7 == 0x2),
            ("CLKMON_OFFSET_CHANGES at 67", 2), ("CLKMON_STATUS after the clears", lambda value: value & 0x7 == 0),
            ("CLKMON_OFFSET after the unlock", 67 << 8 | 0x7D), ("CLKMON_OFFSET_RANGE after the unlock", 0x7D7D),
            ("CLKMON_STATUS after the unlock", lambda value: value & 0x7 == 0),
            ("CLKMON_OFFSET_CHANGES after the unlock", 2),
            ("CLKMON_OFFSET at 35", 67 << 8 | 0x23), ("CLKMON_OFFSET_RANGE at 35", 0x2323),
            ("CLKMON_STATUS at 35", lambda value: value & 0x7 == 0),
            ("CLKMON_OFFSET at -36", 67 << 8 | 0x5C), ("CLKMON_OFFSET_RANGE at -36", 0x235C),
            ("CLKMON_STATUS at -36", lambda value: value & 0x7 == 0x2),
            ("CLKMON_OFFSET_RANGE at -36 with limit 36", 0x5C5C),
            ("CLKMON_STATUS at -36 with limit 36", lambda value: value & 0x7 == 0),
            ("CLKMON_OFFSET at -35", 67 << 8 | 0x5D), ("CLKMON_OFFSET_RANGE at -35", 0x5D5C),
            ("CLKMON_STATUS at -35", lambda value: value & 0x7 == 0)])
        return None


class ClkmonWindows(ClkmonScenario):
    name = "clkmon_windows"
    frames = 560
    # every access is in cycle 9m + 2, in which a one-frame window finishes
    drop = 36

    def stimulus(self, run):
        run.clock.run(0, run.frames + 2, 8.5)
        self.write(run, ADDR_STATUS_INTERVAL, 64, "status interval at its minimum")

        # one-frame windows: the first is held while the next ones fill and are lost
        self.reads(run, [CLKMON_ADDR_STATUS], "after reset")
        self.write(run, CLKMON_ADDR_COMMAND, CLKMON_RELEASE, "release with nothing held")
        self.write(run, CLKMON_ADDR_CONTROL, CLKMON_EDGE, "edge monitor on, W 0")
        self.reads(run, [CLKMON_ADDR_STATUS, CLKMON_ADDR_HELD_WINDOW, CLKMON_ADDR_BIN_BASE + 8,
                         CLKMON_ADDR_BIN_BASE, clkmon_counter("CLKMON_WINDOWS_LOST")], "W 0")
        self.write(run, CLKMON_ADDR_COMMAND, CLKMON_RELEASE, "release at a finish")
        self.reads(run, [CLKMON_ADDR_HELD_WINDOW, CLKMON_ADDR_STATUS], "after the release")
        self.write(run, clkmon_counter("CLKMON_WINDOWS_LOST"), 0, "lost clear at a finish")
        self.reads(run, [clkmon_counter("CLKMON_WINDOWS_LOST")], "after the clear")

        # eight-frame windows from a change of W, then the enable cleared after a window's last
        # frame, with a release during that window
        change = self.write(run, CLKMON_ADDR_CONTROL, CLKMON_EDGE | 3 << 4, "W 3")
        start = self.applies(run, change)
        frame = self.cursor + REQUEST_FRAMES
        while (self.applies_from(run, frame) - start) % 8:
            frame += 1
        release = self.write(run, CLKMON_ADDR_COMMAND, CLKMON_RELEASE, "release in the last window",
                             frame - REQUEST_FRAMES)
        boundary = self.write(run, CLKMON_ADDR_CONTROL, 0, "edge monitor off after a window", frame)
        self.stopped = self.applies(run, boundary)
        if run.access_cycle(release.frame) <= FRAME_CYCLES * (self.stopped - 8) + 2:
            raise ValueError("the release of clkmon_windows is not in the last window")
        self.reads(run, [CLKMON_ADDR_STATUS, CLKMON_ADDR_HELD_WINDOW, CLKMON_ADDR_BIN_BASE + 8],
                   "after the stop", self.after(run, FRAME_CYCLES * self.stopped + 2))
        self.write(run, CLKMON_ADDR_COMMAND, CLKMON_RELEASE, "release after the stop")

        # a window abandoned by a new W and one abandoned by the enable take no number
        again = self.write(run, CLKMON_ADDR_CONTROL, CLKMON_EDGE | 3 << 4, "W 3 after the stop")
        change = self.write(run, CLKMON_ADDR_CONTROL, CLKMON_EDGE | 4 << 4, "W 4 in mid-window")
        stop = self.write(run, CLKMON_ADDR_CONTROL, 0, "edge monitor off in mid-window", self.cursor + 4)
        first, second, third = (self.applies(run, request) for request in (again, change, stop))
        if not (0 < second - first < 8 and 0 < third - second < 16):
            raise ValueError("the window changes of clkmon_windows are not in mid-window")
        self.reads(run, [CLKMON_ADDR_STATUS, CLKMON_ADDR_HELD_WINDOW, clkmon_counter("CLKMON_WINDOWS_LOST")],
                   "after the abandoned windows", self.cursor + 30)
        self.write(run, CLKMON_ADDR_COMMAND, CLKMON_RELEASE, "release while empty")
        self.reads(run, [CLKMON_ADDR_STATUS, CLKMON_ADDR_HELD_WINDOW, CLKMON_ADDR_BIN_BASE + 8],
                   "after the empty release")
        self.write(run, CLKMON_ADDR_CONTROL, CLKMON_EDGE | 3 << 4, "W 3 again")
        self.reads(run, [CLKMON_ADDR_STATUS, CLKMON_ADDR_HELD_WINDOW, CLKMON_ADDR_BIN_BASE + 8],
                   "W 3 again", self.cursor + 12)
        self.flag_rule = "clear"

    def retry(self, run):
        values = read_values(run)
        self.expect(run, [
            ("CLKMON_STATUS after reset", 0),
            ("CLKMON_STATUS W 0", lambda value: value & 0xF008 == 0x0008), ("CLKMON_HELD_WINDOW W 0", 0),
            ("CLKMON_BIN8 W 0", 1), ("CLKMON_BIN0 W 0", 0), ("CLKMON_WINDOWS_LOST W 0", lambda value: value > 5),
            ("CLKMON_HELD_WINDOW after the release", lambda value: value > 5),
            ("CLKMON_WINDOWS_LOST after the clear", lambda value: 0 < value < 10),
            ("CLKMON_STATUS after the stop", lambda value: value & 0xF008 == 0x3008),
            ("CLKMON_BIN8 after the stop", 8),
            ("CLKMON_STATUS after the abandoned windows", lambda value: value & 0xF008 == 0x3000),
            ("CLKMON_STATUS after the empty release", lambda value: value & 0xF008 == 0x3000),
            ("CLKMON_BIN8 after the empty release", 8),
            ("CLKMON_STATUS W 3 again", lambda value: value & 0xF008 == 0x3008),
            ("CLKMON_BIN8 W 3 again", 8),
            ("CLKMON_HELD_WINDOW W 3 again", (values["CLKMON_HELD_WINDOW after the stop"] + 1) & 0xFFFF)])
        finishes = [window[4] for window in run.clock_monitor.windows]
        accesses = {access.cycle for access in run.accesses}
        if not accesses.intersection(finishes):
            raise RuntimeError("no access fell in the cycle of a window finish")
        return None


class ClkmonWindowMax(ClkmonScenario):
    name = "clkmon_window_max"
    frames = 32_900

    def stimulus(self, run):
        run.clock.run(0, run.frames + 2, 5.5)
        self.write(run, ADDR_STATUS_INTERVAL, 64, "status interval at its minimum")
        start = self.applies(run, self.write(run, CLKMON_ADDR_CONTROL, CLKMON_EDGE | 15 << 4, "W 15"))
        self.reads(run, [CLKMON_ADDR_STATUS, CLKMON_ADDR_BIN_BASE + 5], "while filling", 16_000)
        finish = FRAME_CYCLES * (start + (1 << 15)) + 2
        self.reads(run, [CLKMON_ADDR_STATUS, CLKMON_ADDR_HELD_WINDOW, CLKMON_ADDR_BIN_BASE + 5,
                         CLKMON_ADDR_BIN_BASE + 4, CLKMON_ADDR_BIN_BASE + 6], "held", self.after(run, finish))
        self.write(run, CLKMON_ADDR_COMMAND, CLKMON_RELEASE, "release")
        self.reads(run, [CLKMON_ADDR_STATUS], "released")
        self.flag_rule = "clear"

    def retry(self, run):
        self.expect(run, [("CLKMON_STATUS while filling", 0x0030), ("CLKMON_BIN5 while filling", 0),
                          ("CLKMON_STATUS held", lambda value: value & 0xF008 == 0xF008),
                          ("CLKMON_HELD_WINDOW held", 0), ("CLKMON_BIN5 held", 0x8000), ("CLKMON_BIN4 held", 0),
                          ("CLKMON_BIN6 held", 0), ("CLKMON_STATUS released", lambda value: value & 0xF008 == 0xF000)])
        return None


class ClkmonResets(ClkmonScenario):
    name = "clkmon_resets"
    frames = 520
    first_frame = 14
    # every access is in cycle 9m + 1, the first cycle after a frame enable
    drop = 40
    channel = 1

    def profile(self, run, channel):
        return ("backlogged", "random", "light", "quiet")[channel % 4]

    def stimulus(self, run):
        run.clock.run(0, run.frames + 2, 1.5, 0.3)
        every = [CLKMON_ADDR_STATUS, CLKMON_ADDR_EDGE_PHASE, CLKMON_ADDR_OFFSET, CLKMON_ADDR_HELD_WINDOW,
                 CLKMON_ADDR_BIN_BASE + 1, clkmon_counter("CLKMON_WINDOWS_LOST")]
        self.reads(run, every + [CLKMON_ADDR_EDGE_LIMIT, CLKMON_ADDR_OFFSET_LIMIT], "after rst_ni")
        self.write(run, ADDR_STATUS_INTERVAL, 64, "status interval at its minimum")
        self.write(run, CLKMON_ADDR_CONTROL, CLKMON_EDGE | CLKMON_OFFSET | 4 << 4, "monitor on")
        for address, data, name, frame in ((ADDR_CONTROL, 0x0001, "core reset", 120),
                                           (channel_address(self.channel, CH_CONTROL), 0x0003, "channel reset", 220),
                                           (ADDR_CONTROL, 0x0002, "priority reset", 320)):
            self.reads(run, every, f"before the {name}", frame - 6 * len(every))
            self.write(run, address, data, name, frame)
            self.reads(run, every, f"after the {name}")
            self.write(run, CLKMON_ADDR_COMMAND, CLKMON_RELEASE, f"release after the {name}")
        self.flag_rule = "clear"

    def retry(self, run):
        self.expect(run, [(f"{CLKMON_NAMES[address]} after rst_ni", value) for address, value in (
            (CLKMON_ADDR_STATUS, 0), (CLKMON_ADDR_EDGE_PHASE, 0), (CLKMON_ADDR_OFFSET, 0),
            (CLKMON_ADDR_HELD_WINDOW, 0), (CLKMON_ADDR_BIN_BASE + 1, 0),
            (clkmon_counter("CLKMON_WINDOWS_LOST"), 0), (CLKMON_ADDR_EDGE_LIMIT, 4),
            (CLKMON_ADDR_OFFSET_LIMIT, 36))])
        uplink = run.uplink
        if not (uplink.core_resets and uplink.channel_resets and uplink.priority_resets):
            raise RuntimeError("a reset of the stimulus did not take effect")
        values = read_values(run)
        for name in ("core reset", "channel reset", "priority reset"):
            if values[f"CLKMON_WINDOWS_LOST after the {name}"] <= values[f"CLKMON_WINDOWS_LOST before the {name}"]:
                raise RuntimeError(f"no window finished across the {name}")
        if len({values[f"CLKMON_HELD_WINDOW before the {name}"] for name in ("core reset", "channel reset",
                                                                               "priority reset")}) != 3:
            raise RuntimeError("the held window did not move between the resets")
        return None


class ClkmonSeu(RequestGap, SeuAlarm):
    name = "clkmon_seu"
    broadcast = False

    def setup(self, run):
        self.steady_clock(run)
        for frame, (address, value, label) in zip((25, 31), self.monitor_settings()):
            run.write(frame, address, value, label)
        super().setup(run)
        frame = run.frames - 150
        for address, label in self.monitor_reads():
            frame = self.free_frame(run, frame)
            run.read(frame, address, label)
            frame += REQUEST_FRAMES

    def steady_clock(self, run):
        # an edge dithering from cycle 8 to cycle 0 of the next frame, read with edge reference 8
        self.flag_rule = "clear"
        self.phase_reads = []
        run.clock = ClockWave(run.seed)
        run.clock.run(0, run.frames + 2, 8.95, DITHER_JITTER)

    def monitor_settings(self):
        return [(CLKMON_ADDR_CONTROL, CLKMON_EDGE | CLKMON_OFFSET | 4 << 4, "monitor on"),
                (CLKMON_ADDR_EDGE_REF, 8, "edge reference 8")]

    def monitor_reads(self):
        addresses = sorted(address for address in CLKMON_ADDRESSES if address != CLKMON_ADDR_COMMAND)
        return [(address, f"{CLKMON_NAMES.get(address, 'SEU_CLKMON')} end")
                for address in addresses + [ADDR_SEU_BASE + CLKMON_UNIT]]

    def steady_results(self, run):
        values = read_values(run)
        for name in ("CLKMON_MISSING", "CLKMON_DOUBLED", "CLKMON_EARLY", "CLKMON_EDGE_CHANGES",
                     "CLKMON_OFFSET_CHANGES"):
            if values[f"{name} end"] != 0:
                raise RuntimeError(f"{name} is {values[name + ' end']} with a steady clock")
        if values["CLKMON_STATUS end"] & 0x7:
            raise RuntimeError("a clock-phase alarm with a steady clock")

    def retry(self, run):
        late = super().retry(run)
        if late is not None:
            return late
        self.steady_results(run)
        return None

    def clock_check(self, run):
        return ClkmonScenario.clock_check(self, run)


SCENARIOS.update({scenario.name: scenario for scenario in (
    ClkmonDither, ClkmonDrift, ClkmonFaults, ClkmonOffset, ClkmonWindows, ClkmonWindowMax, ClkmonResets,
    ClkmonSeu)})


# configuration broadcast

from fel_bcast import ADDR_BUNCH as BCAST_ADDR_BUNCH
from fel_bcast import ADDR_CONTROL as BCAST_ADDR_CONTROL
from fel_bcast import ADDR_DATA_BASE as BCAST_ADDR_DATA_BASE
from fel_bcast import ADDR_LAUNCH as BCAST_ADDR_LAUNCH
from fel_bcast import ADDR_MASK_HIGH as BCAST_ADDR_MASK_HIGH
from fel_bcast import ADDR_MASK_LOW as BCAST_ADDR_MASK_LOW
from fel_bcast import ADDR_REFUSED as BCAST_ADDR_REFUSED
from fel_bcast import ADDR_SENT as BCAST_ADDR_SENT
from fel_bcast import ADDR_START as BCAST_ADDR_START
from fel_bcast import ADDR_STATUS as BCAST_ADDR_STATUS
from fel_bcast import NAMES as BCAST_NAMES
from fel_bcast import (BYTE_BITS, REPLY_BUSY, REPLY_OK, REPLY_RANGE, FrontEnd, control_value, data_words, launch_cycle,
                       receiver_samples)
from fel_bcast import CYCLE_PS as BCAST_CYCLE_PS


def bcast_mask_words(mask):
    return mask & 0xFFFF, mask >> 16


class BcastScenario(ClkmonScenario):
    """Broadcasts placed one request after another, with the clock of the front ends on clk_mon_i
    and receivers that sample the lines on it."""
    frames = 1200
    first_frame = 30
    phase = 4.5
    jitter = 0.0

    def profile(self, run, channel):
        return ("light", "quiet", "random", "quiet")[channel % 4]

    def setup(self, run):
        self.starts = []
        super().setup(run)

    def stimulus(self, run):
        run.clock.run(0, run.frames + 2, self.phase, self.jitter)
        self.broadcasts(run)

    def broadcasts(self, run):
        pass

    def bcast_reads(self, run, addresses, tag, frame=None):
        for address in addresses:
            self.read(run, address, f"{BCAST_NAMES[address]} {tag}", frame)
            frame = None

    def load(self, run, tag, data, mask, repeats=0, mode=0, launch=None, bunch=None, all_words=False):
        words = data_words(data)
        for k in range(16 if all_words else (len(data) + 1) // 2):
            self.write(run, BCAST_ADDR_DATA_BASE + k, words[k], f"data {k} of {tag}")
        self.write(run, BCAST_ADDR_CONTROL, control_value(len(data), repeats, mode), f"control of {tag}")
        low, high = bcast_mask_words(mask)
        self.write(run, BCAST_ADDR_MASK_LOW, low, f"mask low of {tag}")
        if run.build.channels > 16:
            self.write(run, BCAST_ADDR_MASK_HIGH, high, f"mask high of {tag}")
        if launch is not None:
            self.write(run, BCAST_ADDR_LAUNCH, launch, f"launch of {tag}")
        if bunch is not None:
            self.write(run, BCAST_ADDR_BUNCH, bunch, f"bunch of {tag}")

    def start(self, run, tag, data, mask, repeats=0, frame=None):
        request = self.write(run, BCAST_ADDR_START, 1, f"start {tag}", frame)
        self.starts.append({"tag": tag, "request": request, "data": list(data), "mask": mask, "repeats": repeats})
        return request

    def message_end(self, start_frame, length, repeats=0, wait=0):
        """A frame by which a message started at start_frame without a wait has surely ended."""
        return start_frame + 8 + wait + BYTE_BITS * ((length + 3) * (repeats + 1)) + 2

    # model results

    def access_of(self, run, request):
        access = run.access_of(request, duplicate=False)
        if access is None:
            raise RuntimeError(f"{self.name}: '{request.label}' has no access")
        return access.cycle

    def status_of(self, run, request):
        replies = dict(run.uplink.replies)
        access = run.access_of(request)
        if access is None or access.cycle not in replies:
            raise RuntimeError(f"{self.name}: '{request.label}' has no reply")
        return replies[access.cycle][7]

    def job_of(self, run, start):
        cycle = self.access_of(run, start["request"])
        for job in run.bcast.jobs:
            if job.accepted == cycle:
                return job
        return None

    def violations(self, run, receiver, index, first, last):
        rises = [rise for rise, _ in sorted(run.clock.pulses)]
        samples = receiver_samples(rises, run.bcast.lines.waveform(run.cycles), receiver, index, run.seed,
                                   run.cycles)
        return sum(1 for _, cycle, _, violated in samples if violated and first <= cycle <= last)

    def receiver_rules(self, run):
        """Messages that each receiver must find with a good CRC: every send on its line of a start that
        completes, where the model predicts no transition in the receiver's window."""
        rules = []
        for index, receiver in enumerate(run.receivers):
            messages = []
            for start in self.starts:
                job = self.job_of(run, start)
                if job is None or job.first is None or job.cut is not None or not start["mask"] >> receiver.line & 1:
                    continue
                for begin, end in job.sends:
                    if not self.violations(run, receiver, index, begin, end + FRAME_CYCLES):
                        messages.append([begin, begin + FRAME_CYCLES, start["data"]])
            rules.append({"receiver": index, "messages": messages})
        return rules

    def expect_statuses(self, run, rules):
        for label, wanted in rules:
            request = next(request for request in run.requests if request.label == label)
            status = self.status_of(run, request)
            if status != wanted:
                raise RuntimeError(f"{self.name}: '{label}' is answered with {status:#04x}, not {wanted:#04x}")

    def summary(self, run):
        jobs = [{"accepted": job.accepted, "earliest": job.earliest, "first": job.first, "sends": job.sends,
                 "cut": job.cut, "high": job.high, "mask": f"{job.mask:x}",
                 "bcnt_at_sample": run.timeline.bcnt(job.first + 4) if job.first is not None else None}
                for job in run.bcast.jobs]
        return {"measured": {"bcast_jobs": jobs, "bcast_log": run.bcast.log,
                             "bcast_reads": {label: value for label, value in read_values(run).items()
                                             if label and label.startswith("BCAST")}}}


class BcastPhases(BcastScenario):
    name = "bcast_phases"
    frames = 1300
    exponent = 5
    # edge phases in cycles, each with its jitter; the second and third dither across a cycle boundary
    settings = ((1.5, 0.1), (8.95, 0.3), (4.0, 0.3), (6.6, 0.1))
    masks = (0x800821, 0xFFFFFF, 0x000020, 0x000801)
    receivers = ((0, 0), (5, 350), (11, 800), (23, 1200))

    def __init__(self):
        self.launches = {}

    def stimulus(self, run):
        run.receivers = [FrontEnd(line, skew) for line, skew in self.receivers]
        length = 1 << self.exponent
        self.write(run, ADDR_STATUS_INTERVAL, 64, "status interval at its minimum")
        start = self.applies(run, self.write(run, CLKMON_ADDR_CONTROL, CLKMON_EDGE | self.exponent << 4,
                                             "edge monitor on"))
        clock = run.clock
        phase = self.settings[0][0]
        frame = 0
        self.windows = []
        for index, (target, jitter) in enumerate(self.settings):
            steps = int(np.ceil(abs(target - phase) / DITHER_STEP)) if index else 0
            if steps:
                step = (target - phase) / steps
                clock.run(frame, frame + steps, phase + step, 0.0, step)
            settled = frame + steps
            first = start + length * max(0, -(-(settled - start) // length))
            finish = FRAME_CYCLES * (first + length) + 2
            self.write(run, CLKMON_ADDR_COMMAND, CLKMON_RELEASE, f"release before setting {index}",
                       self.after(run, FRAME_CYCLES * first + 2))
            self.windows.append((index, first, finish))
            labels = [f"CLKMON_BIN{p} setting {index}" for p in range(9)]
            self.read(run, CLKMON_ADDR_HELD_WINDOW, f"CLKMON_HELD_WINDOW setting {index}",
                      self.after(run, finish))
            for p, label in enumerate(labels):
                self.read(run, CLKMON_ADDR_BIN_BASE + p, label)
            self.phase_reads.append({"phase": target, "labels": labels})

            data = [(0x3C + 29 * index + 7 * k) & 0xFF for k in range(6 + 2 * index)]
            self.load(run, f"setting {index}", data, self.masks[index], launch=self.launches.get(index, 0))
            begin = self.cursor
            self.start(run, f"setting {index}", data, self.masks[index])
            self.bcast_reads(run, [BCAST_ADDR_STATUS], f"during setting {index}")
            end = self.message_end(begin, len(data))
            clock.run(settled, end, target, jitter)
            phase = target
            frame = end
            self.cursor = max(self.cursor, end)
        clock.run(frame, run.frames + 2, phase, self.settings[-1][1])
        self.bcast_reads(run, [BCAST_ADDR_SENT, BCAST_ADDR_REFUSED, BCAST_ADDR_STATUS], "end")
        self.flag_rule = None

    def retry(self, run):
        values = read_values(run)
        changed = False
        for index, reads in enumerate(self.phase_reads):
            bins = [values[label] for label in reads["labels"]]
            if abs(sum(bins) - (1 << self.exponent)) > 1:
                raise RuntimeError(f"setting {index} holds bins {bins}")
            launch = launch_cycle(bins)
            if self.launches.get(index) != launch:
                self.launches[index] = launch
                changed = True
        if changed:
            return REPLAN
        for index, start in enumerate(self.starts):
            job = self.job_of(run, start)
            if job is None or job.cut is not None:
                raise RuntimeError(f"setting {index} did not send")
            if job.first % FRAME_CYCLES != self.launches[index]:
                raise RuntimeError(f"setting {index} starts in cycle {job.first}, not at launch cycle "
                                   f"{self.launches[index]}")
        for index, receiver in enumerate(run.receivers):
            count = self.violations(run, receiver, index, 0, run.cycles)
            if count:
                raise RuntimeError(f"receiver {index} sees {count} transitions in its window at the launch "
                                   "cycles that the rule gives")
        self.expect(run, [("BCAST_SENT end", len(self.settings)), ("BCAST_REFUSED end", 0),
                          ("BCAST_STATUS end", 0)] + [(f"BCAST_STATUS during setting {index}", 1)
                                                      for index in range(len(self.settings))])
        return None

    def summary(self, run):
        measured = super().summary(run)
        measured["measured"]["launches"] = self.launches
        return measured


class BcastLaunch(BcastScenario):
    name = "bcast_launch"
    frames = 820
    # the front-end clock rises 56 ps before the start of cycle 4 of the frame
    phase = 3.98
    receivers = ((0, 0), (1, 2914), (2, 1300), (3, 0))
    mask = 0x00000F
    # launch cycles at which the lines change inside the window of receivers 0 and 3, and of receiver 1
    failing = {3: (3,), 4: (0, 3), 5: (1,)}

    def broadcasts(self, run):
        run.receivers = [FrontEnd(line, skew) for line, skew in self.receivers]
        # one receiver with a window that reaches across the whole launch cycle before its edge
        run.receivers[3] = FrontEnd(3, 0, 2760, 100)
        for launch in range(FRAME_CYCLES):
            data = [0x5A ^ (17 * launch) & 0xFF]
            repeats = 1 if launch in (0, 4) else 0
            self.load(run, f"launch {launch}", data, self.mask, repeats, launch=launch)
            begin = self.cursor
            self.start(run, f"launch {launch}", data, self.mask, repeats)
            self.cursor = max(self.cursor, self.message_end(begin, len(data), repeats))
        self.bcast_reads(run, [BCAST_ADDR_SENT, BCAST_ADDR_LAUNCH], "end")

    def retry(self, run):
        for launch, start in enumerate(self.starts):
            job = self.job_of(run, start)
            if job is None or job.first % FRAME_CYCLES != launch:
                raise RuntimeError(f"launch {launch} did not go out as placed")
            last = job.sends[-1][1] + FRAME_CYCLES
            for index, receiver in enumerate(run.receivers):
                count = self.violations(run, receiver, index, job.first, last)
                if bool(count) != (index in self.failing.get(launch, ())):
                    raise RuntimeError(f"receiver {index} at launch {launch}: {count} transitions in its window")
        self.expect(run, [("BCAST_SENT end", FRAME_CYCLES + 2), ("BCAST_LAUNCH end", 8)])
        return None



class BcastStart(BcastScenario):
    name = "bcast_start"
    frames = 4900
    drop = 10
    orbit_wait = True
    bunch_ahead = 900
    # the counter steps one to four cycles after the first bit, so the count differs at s and s + 4
    launch_ahead = 5
    receivers = ((0, 0), (3, 500), (12, 900), (23, 200))
    early_bunch = None
    refusals = ((BCAST_ADDR_CONTROL, 0x0105), (BCAST_ADDR_BUNCH, 5), (BCAST_ADDR_LAUNCH, 2), (BCAST_ADDR_MASK_LOW, 0),
                (BCAST_ADDR_MASK_HIGH, 0), (BCAST_ADDR_START, 1), (BCAST_ADDR_DATA_BASE + 5, 0xDEAD))

    def __init__(self):
        self.values = {}

    def refused_kinds(self, run):
        return [(address, value) for address, value in self.refusals
                if address != BCAST_ADDR_MASK_HIGH or run.build.channels > 16]

    def broadcasts(self, run):
        full = (1 << run.build.channels) - 1
        some = 0x801009 & full
        run.receivers = [FrontEnd(line, skew) for line, skew in self.receivers]
        launch = 0
        if self.early_bunch is None:
            self.bcast_reads(run, [BCAST_ADDR_CONTROL, BCAST_ADDR_BUNCH, BCAST_ADDR_LAUNCH, BCAST_ADDR_MASK_LOW,
                                   BCAST_ADDR_MASK_HIGH, BCAST_ADDR_STATUS, BCAST_ADDR_SENT, BCAST_ADDR_REFUSED,
                                   BCAST_ADDR_DATA_BASE], "after rst_ni")
        else:
            # a count that the free-running counter passed before the first BC0 moves it back to zero
            self.write(run, BCAST_ADDR_CONTROL, control_value(1, 0, 1), "control of before the first BC0")
            self.write(run, BCAST_ADDR_MASK_LOW, some & 0xFFFF, "mask low of before the first BC0")
            self.write(run, BCAST_ADDR_BUNCH, self.early_bunch, "bunch of before the first BC0")
            begin = self.cursor
            self.start(run, "before the first BC0", [0x00], some & 0xFFFF)
            self.cursor = max(self.cursor, self.message_end(begin, 1, wait=40))

        # 32 bytes on every line, with each register that refuses writes written while they go out
        data = [(7 * k + 0xA1) & 0xFF for k in range(32)]
        self.load(run, "32 bytes", data, full, launch=launch, all_words=True)
        begin = self.cursor
        self.start(run, "32 bytes", data, full)
        for address, value in self.refused_kinds(run):
            self.write(run, address, value, f"busy {BCAST_NAMES[address]}")
        self.bcast_reads(run, [BCAST_ADDR_STATUS, BCAST_ADDR_REFUSED], "while busy")
        self.cursor = max(self.cursor, self.message_end(begin, len(data)))
        self.bcast_reads(run, [BCAST_ADDR_SENT, BCAST_ADDR_STATUS, BCAST_ADDR_CONTROL, BCAST_ADDR_BUNCH,
                               BCAST_ADDR_LAUNCH, BCAST_ADDR_MASK_LOW, BCAST_ADDR_DATA_BASE + 5], "after 32 bytes")
        self.write(run, BCAST_ADDR_SENT, 0, "BCAST_SENT clear")

        # one byte on one line, sent four times
        data = [0xC3]
        self.load(run, "repeats", data, 1 << 3, repeats=3)
        begin = self.cursor
        self.start(run, "repeats", data, 1 << 3, 3)
        self.cursor = max(self.cursor, self.message_end(begin, 1, 3))
        self.bcast_reads(run, [BCAST_ADDR_SENT], "after the repeats")

        # bunch counts past the orbit
        self.write(run, BCAST_ADDR_BUNCH, run.build.orbit, "bunch at the orbit length")
        self.write(run, BCAST_ADDR_BUNCH, 0x0FFF, "bunch 4095")
        self.bcast_reads(run, [BCAST_ADDR_BUNCH, BCAST_ADDR_REFUSED], "after the range refusals")

        # a count ahead, the same in every run, and a count whose launch cycle is the earliest cycle
        data = [0x11, 0x22, 0x33]
        self.load(run, "ahead", data, some, mode=1, launch=self.launch_ahead, bunch=self.bunch_ahead)
        begin = self.values.get("ahead frame", self.cursor)
        self.start(run, "ahead", data, some, frame=begin)
        self.cursor = max(self.cursor, self.message_end(begin, len(data), wait=40))
        data = [0x44, 0x55]
        self.load(run, "at the earliest cycle", data, full, mode=1, launch=self.values.get("launch earliest", 0),
                  bunch=self.values.get("bunch earliest", 0))
        begin = self.cursor
        self.start(run, "at the earliest cycle", data, full)
        self.cursor = max(self.cursor, self.message_end(begin, len(data)))

        # a count whose cycle at the launch phase has just passed waits for the next orbit
        if self.orbit_wait:
            data = [0x66]
            self.load(run, "just passed", data, some, mode=1, launch=self.values.get("launch passed", 0),
                      bunch=self.values.get("bunch passed", 0))
            begin = self.cursor
            self.start(run, "just passed", data, some)
            self.bcast_reads(run, [BCAST_ADDR_STATUS], "while waiting for the orbit", begin + 20)
            self.write(run, BCAST_ADDR_START, 1, "start while waiting")
            self.cursor = max(self.cursor, self.message_end(begin, len(data), wait=run.build.orbit + 2))
        self.bcast_reads(run, [BCAST_ADDR_SENT, BCAST_ADDR_REFUSED, BCAST_ADDR_STATUS], "after the bunch counts")

        # a retried start is answered from the stored reply and sends once
        data = [0x77, 0x88, 0x99, 0xAA]
        self.load(run, "retried", data, some, mode=0)
        begin = self.cursor
        request = self.start(run, "retried", data, some)
        run.raw(self.cursor, request.words, "retried start")
        self.cursor += REQUEST_FRAMES
        self.cursor = max(self.cursor, self.message_end(begin, len(data)))
        self.bcast_reads(run, [BCAST_ADDR_SENT, BCAST_ADDR_REFUSED, BCAST_ADDR_STATUS], "end")

    def _start_named(self, tag):
        return next(start for start in self.starts if start["tag"] == tag)

    def retry(self, run):
        timeline = run.timeline
        values = dict(self.values)

        # the ahead start is placed about 30 frames before its count comes
        target = next(cycle for cycle in range(0, run.cycles, FRAME_CYCLES)
                      if timeline.bcnt(cycle) == self.bunch_ahead - 30)
        values["ahead frame"] = max(self.values.get("ahead frame", 0), target // FRAME_CYCLES - 8)
        for tag, key, offset in (("at the earliest cycle", "earliest", 3), ("just passed", "passed", 2)):
            if tag == "just passed" and not self.orbit_wait:
                continue
            # the front end samples the first bit four cycles after it is launched
            cycle = self.access_of(run, self._start_named(tag)["request"]) + offset
            values[f"launch {key}"] = cycle % FRAME_CYCLES
            values[f"bunch {key}"] = timeline.bcnt(cycle + 4)
        if values != self.values:
            self.values = values
            return REPLAN

        for start in self.starts:
            job = self.job_of(run, start)
            if job is None or job.first is None or job.cut is not None:
                raise RuntimeError(f"start {start['tag']} did not send")
        ahead = self.job_of(run, self._start_named("ahead"))
        if (timeline.bcnt(ahead.first + 4) != self.bunch_ahead or timeline.bcnt(ahead.first) == self.bunch_ahead
                or ahead.first % FRAME_CYCLES != self.launch_ahead):
            raise RuntimeError("the ahead start is not at its count, or the count does not step after its first bit")
        earliest = self.job_of(run, self._start_named("at the earliest cycle"))
        if earliest.first != earliest.earliest:
            raise RuntimeError("the start at the earliest cycle waits")
        if self.orbit_wait:
            passed = self.job_of(run, self._start_named("just passed"))
            if passed.first - passed.earliest != FRAME_CYCLES * run.build.orbit - 1:
                raise RuntimeError(f"the start of a count just passed goes out {passed.first - passed.earliest} "
                                   "cycles after its earliest cycle")
        if self.job_of(run, self._start_named("retried")) is None or sum(
                1 for job in run.bcast.jobs if job.accepted > self.access_of(run, self._start_named("retried")[
                    "request"])):
            raise RuntimeError("the retried start is not one message")

        if self.early_bunch is not None:
            early = self.job_of(run, self._start_named("before the first BC0"))
            first_bc0 = timeline.bc0_cycles[0]
            if not (early.accepted < first_bc0 < early.first and timeline.bcnt(early.first + 4) == self.early_bunch
                    and timeline.bcnt(early.accepted) > self.early_bunch):
                raise RuntimeError("the start before the first BC0 is not placed across it")
        kinds = len(self.refused_kinds(run))
        sent = 1 + 4 + 2 + int(self.orbit_wait) + 1 + int(self.early_bunch is not None)
        refused = kinds + 2 + int(self.orbit_wait)
        self.expect_statuses(run, [(f"busy {BCAST_NAMES[address]}", REPLY_BUSY)
                                   for address, _ in self.refused_kinds(run)]
                             + [("bunch at the orbit length", REPLY_RANGE), ("bunch 4095", REPLY_RANGE)]
                             + ([("start while waiting", REPLY_BUSY)] if self.orbit_wait else []))
        self.expect(run, ([("BCAST_CONTROL after rst_ni", 1), ("BCAST_STATUS after rst_ni", 0)]
                          if self.early_bunch is None else []) + [
                          ("BCAST_STATUS while busy", 1), ("BCAST_REFUSED while busy", kinds),
                          ("BCAST_SENT after 32 bytes", 1 + int(self.early_bunch is not None)),
                          ("BCAST_SENT after the repeats", 4),
                          ("BCAST_CONTROL after 32 bytes", 32), ("BCAST_DATA5 after 32 bytes",
                                                           data_words([(7 * k + 0xA1) & 0xFF for k in range(32)])[5]),
                          ("BCAST_BUNCH after the range refusals", self.early_bunch or 0),
                          ("BCAST_REFUSED after the range refusals", kinds + 2),
                          ("BCAST_SENT end", sent - 1 - int(self.early_bunch is not None)), ("BCAST_REFUSED end", refused), ("BCAST_STATUS end", 0)]
                    + ([("BCAST_STATUS while waiting for the orbit", 3)] if self.orbit_wait else []))
        return None

class BcastStartOffset(BcastStart):
    name = "bcast_start_offset"
    frames = 1340
    drop = 50
    orbit_wait = False
    launch_ahead = 0
    first_frame = 14
    early_bunch = 5



class BcastResets(BcastScenario):
    name = "bcast_resets"
    frames = 1800
    # every register access is in cycle 9m + 1, the first cycle after a frame enable
    drop = 40
    # rst_ni in the middle of the last message, as the test's RESET_AT gives it
    reset_at = 13711
    channel = 1
    receivers = ((1, 0), (2, 700), (9, 1500))

    # furthest move of the watchdog's core reset, in frames
    most_earlier = 20

    def __init__(self):
        self.watchdog_frame = None
        self.exact_frame = None
        self.far_bunch = 0
        self.earlier = 0

    def profile(self, run, channel):
        return "random" if channel == 1 else "tiny"

    def broadcasts(self, run):
        run.receivers = [FrontEnd(line, skew) for line, skew in self.receivers]
        some = 0x000207
        long_data = [(13 * k + 0x5D) & 0xFF for k in range(32)]

        # channel and priority resets while a message goes out on the channel's line
        data = [0x21, 0x43, 0x65, 0x87, 0xA9, 0xCB, 0xED, 0x0F]
        self.load(run, "under soft resets", data, some, launch=2)
        begin = self.cursor
        self.start(run, "under soft resets", data, some)
        self.write(run, channel_address(self.channel, CH_CONTROL), 0x0003, "channel reset", begin + 20)
        self.write(run, ADDR_CONTROL, 0x0002, "priority reset", begin + 40)
        self.bcast_reads(run, [BCAST_ADDR_STATUS], "after the soft resets")
        self.cursor = max(self.cursor, self.message_end(begin, len(data)))
        self.bcast_reads(run, [BCAST_ADDR_SENT], "after the soft resets")

        # a written core reset in the second send, then at once a start of the same message, which waits
        # for the idle time and is aborted in its first send
        data = [0x3C, 0xC3, 0x5A, 0xA5, 0x0F, 0xF0, 0xFF, 0x00]
        self.load(run, "cut by a core reset", data, some, repeats=2, launch=6)
        begin = self.cursor
        self.start(run, "cut by a core reset", data, some, 2)
        self.write(run, ADDR_CONTROL, 0x0001, "core reset", begin + 150)
        self.start(run, "after the core reset", data, some, 2)
        self.bcast_reads(run, [BCAST_ADDR_STATUS], "after the start that waits")
        self.write(run, BCAST_ADDR_START, 0x0002, "abort", self.cursor + 30)
        self.bcast_reads(run, [BCAST_ADDR_STATUS, BCAST_ADDR_SENT, BCAST_ADDR_REFUSED], "after the abort")

        # an abort with a start in the same write
        begin = self.cursor
        self.start(run, "aborted with a start", data, some, 2)
        self.write(run, BCAST_ADDR_START, 0x0003, "abort and start", begin + 40)
        self.bcast_reads(run, [BCAST_ADDR_STATUS], "after the abort and start")

        # a start of mode 1 at a count half an orbit ahead, aborted while it waits
        self.write(run, BCAST_ADDR_CONTROL, control_value(len(data), 2, 1), "control of aborted while waiting")
        self.write(run, BCAST_ADDR_BUNCH, self.far_bunch, "bunch of aborted while waiting")
        self.start(run, "aborted while waiting", data, some, 2)
        self.bcast_reads(run, [BCAST_ADDR_STATUS], "while waiting for a distant count")
        self.write(run, BCAST_ADDR_START, 0x0002, "abort while waiting")
        self.bcast_reads(run, [BCAST_ADDR_STATUS], "after the abort while waiting")

        # a written core reset at the frame enable in which the first of two sends ends
        data = [0x81]
        self.load(run, "ended at the core reset", data, some, repeats=1, launch=1)
        begin = self.cursor
        self.start(run, "ended at the core reset", data, some, 1)
        self.write(run, ADDR_CONTROL, 0x0001, "core reset at the end of a send", self.exact_frame or begin + 25)
        self.bcast_reads(run, [BCAST_ADDR_STATUS, BCAST_ADDR_SENT], "after the core reset at the end of a send")

        # the watchdog's core reset, with a start in the first cycle after it
        self.load(run, "cut by the watchdog", long_data, some, launch=0)
        begin = self.cursor
        self.start(run, "cut by the watchdog", long_data, some)
        frame = self.watchdog_frame or begin + 200
        self.start(run, "in the cycle after the watchdog reset", long_data, some, frame=frame)
        self.cursor = max(self.cursor, self.message_end(frame, len(long_data), wait=12))
        self.bcast_reads(run, [BCAST_ADDR_SENT, BCAST_ADDR_STATUS], "after the watchdog")

        # a long message in which rst_ni is asserted
        self.load(run, "cut by rst_ni", long_data, 0xFFFFFF & ((1 << run.build.channels) - 1), launch=4)
        begin = self.cursor
        self.start(run, "cut by rst_ni", long_data, 0xFFFFFF & ((1 << run.build.channels) - 1))
        self.cursor = max(self.cursor, self.message_end(begin, len(long_data)))
        self.bcast_reads(run, [BCAST_ADDR_SENT, BCAST_ADDR_REFUSED, BCAST_ADDR_STATUS], "end")

    def _start_named(self, tag):
        return next(start for start in self.starts if start["tag"] == tag)

    def _hold(self, run, event):
        first = FRAME_CYCLES * (event - WATCHDOG_FRAMES + 1)
        run.holds.append((first, FRAME_CYCLES * event + 1 - first))

    def plan(self, run):
        super().plan(run)
        if self.watchdog_frame is not None:
            access = run.access_cycle(self.watchdog_frame)
            self._hold(run, (access - 1) // FRAME_CYCLES - 1)

    def retry(self, run):
        after = self._start_named("in the cycle after the watchdog reset")
        ended = self.job_of(run, self._start_named("ended at the core reset"))
        exact = next(request for request in run.requests if request.label == "core reset at the end of a send")
        wanted = exact.frame + (ended.sends[0][1] - FRAME_CYCLES + 1 - self.access_of(run, exact)) // FRAME_CYCLES
        waiting = self._start_named("aborted while waiting")
        far_bunch = (run.timeline.bcnt(self.access_of(run, waiting["request"])) + run.build.orbit // 2) % run.build.orbit
        if self.watchdog_frame is None or self.exact_frame != wanted or self.far_bunch != far_bunch:
            self.watchdog_frame = after["request"].frame
            self.exact_frame = wanted
            self.far_bunch = far_bunch
            return REPLAN

        # Payload e - 17 must begin a record in its first half, or the start after the watchdog reset and
        # the hold move one frame earlier. The move changes no traffic that reaches the new payload e - 17.
        uplink = run.uplink
        payload = run.holds[0][0] // FRAME_CYCLES - 2
        if not early_record(uplink, payload):
            if self.earlier == self.most_earlier:
                raise RuntimeError(f"payloads {payload} to {payload + self.most_earlier} begin no record in their "
                                   "first half")
            self.earlier += 1
            self.watchdog_frame -= 1
            return REPLAN

        access = self.access_of(run, after["request"])
        if access % FRAME_CYCLES != 1 or uplink.watchdog_events != [access // FRAME_CYCLES - 1]:
            raise RuntimeError(f"watchdog events {uplink.watchdog_events} for an access in cycle {access}")
        resets = [FRAME_CYCLES * n for n in uplink.core_resets]
        if access - 1 not in resets or ended.sends[0][1] not in resets or len(resets) != 3:
            raise RuntimeError(f"core resets in cycles {resets}, the start in cycle {access}")

        jobs = {start["tag"]: self.job_of(run, start) for start in self.starts}
        waveform = run.bcast.lines.waveform(run.cycles)
        if any(job is None for job in jobs.values()) or len(run.bcast.jobs) != len(self.starts):
            raise RuntimeError("a start was not accepted")
        for tag in ("cut by a core reset", "after the core reset", "aborted with a start", "aborted while waiting",
                    "ended at the core reset", "cut by the watchdog"):
            if jobs[tag].cut is None:
                raise RuntimeError(f"'{tag}' was not cut")
        cut = jobs["cut by a core reset"]
        if not cut.sends[1][0] < cut.cut < cut.sends[1][1]:
            raise RuntimeError("the core reset is not in the second send")
        waited = jobs["after the core reset"]
        if waited.earliest != cut.high + 10 * FRAME_CYCLES or not waited.first < waited.cut < waited.sends[0][1]:
            raise RuntimeError("the start after the core reset does not wait for the idle time or is not aborted "
                               "in its first send")
        aborted = jobs["aborted while waiting"]
        if aborted.first is not None and aborted.first <= aborted.high:
            raise RuntimeError("the start of a distant count is not aborted while it waits")
        if any(aborted.accepted <= cycle <= aborted.high + FRAME_CYCLES for cycle, _ in waveform):
            raise RuntimeError("the lines change around the abort of a waiting start")
        if jobs["ended at the core reset"].first is None:
            raise RuntimeError("the start after the abort of a waiting start does not go out")
        watched_job = jobs["cut by the watchdog"]
        if jobs["in the cycle after the watchdog reset"].first != watched_job.cut + 99:
            raise RuntimeError("the start after the watchdog reset is not in cycle T + 99")
        last = jobs["cut by rst_ni"]
        if [value for cycle, value in waveform if cycle <= self.reset_at][-1] != 0:
            raise RuntimeError(f"the lines are not low in cycle {self.reset_at}, where rst_ni is asserted")
        if not last.first + 90 < self.reset_at < last.end - 90:
            raise RuntimeError(f"rst_ni in cycle {self.reset_at} is not in the last message, cycles {last.first} "
                               f"to {last.end}")
        soft = jobs["under soft resets"]
        if not (soft.first < min(uplink.channel_resets[0][0], uplink.priority_resets[0]) * FRAME_CYCLES
                and max(uplink.channel_resets[0][0], uplink.priority_resets[0]) * FRAME_CYCLES < soft.end):
            raise RuntimeError("the soft resets are not inside the message")
        self.expect_statuses(run, [("abort", 0x00), ("abort and start", 0x00), ("abort while waiting", 0x00),
                                   ("channel reset", 0x00)])
        self.expect(run, [("BCAST_STATUS after the soft resets", 1), ("BCAST_SENT after the soft resets", 1),
                          ("BCAST_STATUS after the start that waits", 3), ("BCAST_STATUS after the abort", 4),
                          ("BCAST_SENT after the abort", 2), ("BCAST_REFUSED after the abort", 0),
                          ("BCAST_STATUS after the abort and start", 4),
                          ("BCAST_STATUS while waiting for a distant count", 3),
                          ("BCAST_STATUS after the abort while waiting", 4),
                          ("BCAST_STATUS after the core reset at the end of a send", 4),
                          ("BCAST_SENT after the core reset at the end of a send", 3),
                          ("BCAST_SENT after the watchdog", 4),
                          ("BCAST_SENT end", 5), ("BCAST_REFUSED end", 0), ("BCAST_STATUS end", 0)])
        return None



class BcastLarge(BcastScenario):
    name = "bcast_large"
    frames = 520
    receivers = ((0, 0), (16, 400), (31, 900), (30, 200))

    def broadcasts(self, run):
        if run.build.channels != 32:
            raise ValueError(f"{self.name} needs 32 channels")
        run.receivers = [FrontEnd(line, skew) for line, skew in self.receivers]
        data = [0xE1, 0x1E, 0xB4, 0x4B]
        self.load(run, "every line", data, 0xFFFFFFFF, repeats=1, launch=0)
        begin = self.cursor
        self.start(run, "every line", data, 0xFFFFFFFF, 1)
        self.cursor = max(self.cursor, self.message_end(begin, len(data), 1))
        self.bcast_reads(run, [BCAST_ADDR_MASK_LOW, BCAST_ADDR_MASK_HIGH], "every line")
        data = [0x96]
        self.load(run, "line 31", data, 1 << 31)
        begin = self.cursor
        self.start(run, "line 31", data, 1 << 31)
        self.cursor = max(self.cursor, self.message_end(begin, len(data)))
        self.bcast_reads(run, [BCAST_ADDR_MASK_LOW, BCAST_ADDR_MASK_HIGH, BCAST_ADDR_SENT], "line 31")

    def retry(self, run):
        self.expect(run, [("BCAST_MASK_LOW every line", 0xFFFF), ("BCAST_MASK_HIGH every line", 0xFFFF),
                          ("BCAST_MASK_LOW line 31", 0), ("BCAST_MASK_HIGH line 31", 0x8000),
                          ("BCAST_SENT line 31", 3)])
        return None


class BcastSeu(BcastScenario):
    name = "bcast_seu"
    frames = 900
    unit = 14
    receivers = ((0, 0), (13, 600))

    def setup(self, run):
        if not run.upsets:
            raise ValueError("the bcast_seu scenario needs an upset plan")
        super().setup(run)

    def broadcasts(self, run):
        run.receivers = [FrontEnd(line, skew) for line, skew in self.receivers]
        full = (1 << run.build.channels) - 1
        self.write(run, ADDR_SEU_BASE + self.unit, 0, "SEU_BCAST clear")

        # 32 bytes sent twice on every line, while the upsets fall on the unit
        data = [(11 * k + 0x2D) & 0xFF for k in range(32)]
        self.load(run, "under upsets", data, full, repeats=1, launch=3, all_words=True)
        begin = self.cursor
        self.start(run, "under upsets", data, full, 1)
        self.cursor = max(self.cursor, self.message_end(begin, len(data), 1))
        self.read(run, BCAST_ADDR_SENT, "BCAST_SENT end")
        self.read(run, ADDR_SEU_BASE + self.unit, "SEU_BCAST end")

    def retry(self, run):
        # a single upset of every site of the unit lands between the clear and the read
        clear = self.access_of(run, next(request for request in run.requests if request.label == "SEU_BCAST clear"))
        read = self.access_of(run, next(request for request in run.requests if request.label == "SEU_BCAST end"))
        sites = {upset.site for upset in run.upsets if upset.unit == self.unit}
        single = {upset.site for upset in run.upsets
                  if upset.unit == self.unit and not upset.pair and clear < upset.cycle < read - ALARM_LATENCY}
        if any(upset.unit != self.unit for upset in run.upsets) or single != sites:
            raise RuntimeError(f"the upsets of unit {self.unit} after the clear reach {len(single)} of its "
                               f"{len(sites)} sites, or other units are upset")
        job = self.job_of(run, self.starts[0])
        if job is None or job.cut is not None or job.end >= read:
            raise RuntimeError("the broadcast did not go out whole during the upsets")
        self.expect(run, [("BCAST_SENT end", 2), ("SEU_BCAST end", lambda value: value > 0)])
        return None


class BcastLengthenedCount(BcastScenario):
    name = "bcast_lengthened_count"
    frames = 3660
    # fast commands in cycle 9k + 7, so a BC0 just after the counter wraps keeps count 0 for 16 cycles
    drop = 20
    bc0_delay = 7
    # edge cycle 5, so launch cycle 1
    phase = 5.5
    launch = 1
    bunch = 0
    receivers = ((0, 0), (4, 600), (17, 1100))
    mask = 0x020011

    def bc0_cycle(self, run):
        return FRAME_CYCLES * run.build.orbit + self.bc0_delay

    def fast_commands(self, run, rng, count):
        # the only BC0 of the run, in the downlink frame whose command lands just after the wrap
        fc = super().fast_commands(run, rng, count)
        fc &= ~FC_BC0
        issue = (FRAME_BITS - 1 - run.drop) // 8 + FC_LATENCY
        frame, rest = divmod(self.bc0_cycle(run) - issue, FRAME_CYCLES)
        if rest or not 0 <= frame < count:
            raise ValueError(f"{self.name}: no downlink frame gives a BC0 in cycle {self.bc0_cycle(run)}")
        fc[frame] |= FC_BC0
        return fc

    def broadcasts(self, run):
        run.receivers = [FrontEnd(line, skew) for line, skew in self.receivers]
        data = [0x5C, 0xA3]
        self.load(run, "at the lengthened count", data, self.mask, mode=1, launch=self.launch, bunch=self.bunch)
        begin = run.build.orbit - 30
        self.start(run, "at the lengthened count", data, self.mask, frame=begin)
        self.bcast_reads(run, [BCAST_ADDR_STATUS], "while waiting")
        self.cursor = max(self.cursor, self.message_end(begin, len(data), wait=32))
        self.bcast_reads(run, [BCAST_ADDR_SENT, BCAST_ADDR_REFUSED, BCAST_ADDR_STATUS], "end")

    def retry(self, run):
        timeline = run.timeline
        bc0 = self.bc0_cycle(run)
        if timeline.bc0_cycles != [bc0]:
            raise RuntimeError(f"BC0 in cycles {timeline.bc0_cycles}, not only in cycle {bc0}")

        # the BC0 comes off the counter's step phase while it shows 0, so 0 is shown for more than a frame
        wrap = FRAME_CYCLES * run.build.orbit
        shown = [cycle for cycle in range(wrap - FRAME_CYCLES, wrap + 3 * FRAME_CYCLES)
                 if timeline.bcnt(cycle) == self.bunch]
        if timeline.bcnt(bc0 - 1) != self.bunch or shown != list(range(wrap, bc0 + FRAME_CYCLES)):
            raise RuntimeError(f"count {self.bunch} is shown in cycles {shown[:1]} to {shown[-1:]}, not lengthened "
                               f"by the BC0 in cycle {bc0}")

        job = self.job_of(run, self.starts[0])
        if job is None or job.first is None or job.cut is not None:
            raise RuntimeError("the start at the lengthened count did not send")
        predict = run.bcast.predicted
        meeting = [cycle for cycle in range(job.earliest, wrap + 4 * FRAME_CYCLES)
                   if cycle % FRAME_CYCLES == self.launch and predict(cycle) == self.bunch]
        if len(meeting) != 2 or meeting[1] - meeting[0] != FRAME_CYCLES:
            raise RuntimeError(f"cycles {meeting} at launch cycle {self.launch} meet the rule, not two in a row")
        if job.first != meeting[0]:
            raise RuntimeError(f"the message starts in cycle {job.first}, not at the first of {meeting}")
        if any(timeline.bcnt(cycle + 4) != self.bunch for cycle in meeting):
            raise RuntimeError(f"a front end samples the first bit of {meeting} at another count")
        if not (job.accepted < wrap < job.first < bc0):
            raise RuntimeError(f"the start in cycle {job.accepted} does not wait across the wrap in cycle {wrap}")

        self.expect(run, [("BCAST_STATUS while waiting", 3), ("BCAST_SENT end", 1), ("BCAST_REFUSED end", 0),
                          ("BCAST_STATUS end", 0)])
        return None


class BcastStartAtReset(BcastScenario):
    name = "bcast_start_at_reset"
    frames = 440
    # every register access is in cycle 9m, the cycle of a frame enable
    drop = 50
    receivers = ((2, 0), (6, 500), (21, 1000))
    mask = 0x200044
    # furthest move of both starts, in frames
    most_later = 20

    def __init__(self):
        self.second_frame = None
        self.later = 0

    def profile(self, run, channel):
        # short packets on most channels, so that the watchdog's count is zero when a hold begins
        return "random" if channel == 1 else "tiny"

    def broadcasts(self, run):
        run.receivers = [FrontEnd(line, skew) for line, skew in self.receivers]
        data = [0x3A, 0xC5, 0x69, 0x96]

        # a start in the cycle of the watchdog's core reset, long after rst_ni
        self.load(run, "at a core reset", data, self.mask, repeats=1, launch=0)
        first = self.cursor + 2 + self.later
        self.start(run, "at the first core reset", data, self.mask, 1, frame=first)
        self.bcast_reads(run, [BCAST_ADDR_STATUS], "after the first start")
        self.write(run, BCAST_ADDR_LAUNCH, 3, "launch while busy")
        self.write(run, ADDR_CONTROL, 0x0004, "alarm clear")

        # again at the core reset in the first cycle in which the unit is not busy
        second = self.second_frame or self.message_end(first, len(data), 1)
        self.start(run, "at the second core reset", data, self.mask, 1, frame=second)
        self.bcast_reads(run, [BCAST_ADDR_STATUS], "after the second start")
        self.cursor = max(self.cursor, self.message_end(second, len(data), 1, wait=12))
        self.bcast_reads(run, [BCAST_ADDR_SENT, BCAST_ADDR_REFUSED, BCAST_ADDR_STATUS], "end")

    def plan(self, run):
        super().plan(run)
        for start in self.starts:
            event = run.access_cycle(start["request"].frame) // FRAME_CYCLES - 1
            first = FRAME_CYCLES * (event - WATCHDOG_FRAMES + 1)
            run.holds.append((first, FRAME_CYCLES * event + 1 - first))

    def retry(self, run):
        jobs = [self.job_of(run, start) for start in self.starts]
        if jobs[0] is None:
            raise RuntimeError("the start at the first core reset was not accepted")
        wanted = (jobs[0].end + 1) // FRAME_CYCLES - (run.access_cycle(0) // FRAME_CYCLES)
        if self.second_frame != wanted:
            self.second_frame = wanted
            return REPLAN

        # Payload e - 17 of each hold must begin a record in its first half, or both starts move one frame
        # later. The second start follows the end of the first message, so it cannot move alone.
        for first, _ in run.holds:
            payload = first // FRAME_CYCLES - 2
            if not early_record(run.uplink, payload):
                if self.later == self.most_later:
                    raise RuntimeError(f"no placement of the starts up to {self.most_later} frames later finds "
                                       "a record in the first half of payload e - 17 of both holds")
                self.later += 1
                self.second_frame += 1
                return REPLAN

        accesses = [self.access_of(run, start["request"]) for start in self.starts]
        resets = [FRAME_CYCLES * n for n in run.uplink.core_resets]
        if accesses != resets:
            raise RuntimeError(f"starts in cycles {accesses}, core resets in cycles {resets}")
        if run.uplink.watchdog_events != [cycle // FRAME_CYCLES - 1 for cycle in accesses]:
            raise RuntimeError(f"watchdog events {run.uplink.watchdog_events} for starts in cycles {accesses}")
        if jobs[1] is None or jobs[0].end + 1 != accesses[1]:
            raise RuntimeError(f"the second start in cycle {accesses[1]} is not in the first cycle after the "
                               f"first message, which ends in cycle {jobs[0].end}")
        if run.bcast.aborts or len(run.bcast.jobs) != 2:
            raise RuntimeError(f"{len(run.bcast.jobs)} starts and aborts in cycles {run.bcast.aborts}")
        for job in jobs:
            if job.first is None or job.cut is not None or len(job.sends) != 2:
                raise RuntimeError(f"the start in cycle {job.accepted} did not send whole")
        if jobs[0].earliest != accesses[0] + 3 or jobs[1].earliest != accesses[1] + 10 * FRAME_CYCLES:
            raise RuntimeError(f"earliest cycles {jobs[0].earliest} and {jobs[1].earliest} for starts in cycles "
                               f"{accesses}")

        self.expect_statuses(run, [("start at the first core reset", REPLY_OK),
                                   ("start at the second core reset", REPLY_OK), ("launch while busy", REPLY_BUSY)])
        self.expect(run, [("BCAST_STATUS after the first start", 1), ("BCAST_STATUS after the second start", 3),
                          ("BCAST_SENT end", 4), ("BCAST_REFUSED end", 1), ("BCAST_STATUS end", 0)])
        return None


class BcastStepAtSample(BcastStartOffset):
    name = "bcast_step_at_sample"
    # after the first BC0 bcnt_o steps in cycles 9n + 3 at this bit offset, so launch cycle 8 puts the
    # step to count 900 in cycle s + 4, where a front end at edge cycle 3 samples the first bit
    launch_ahead = 8
    phase = 3.5

    def retry(self, run):
        timeline = run.timeline
        bunch = self.bunch_ahead
        steps = [cycle for cycle in range(1, run.cycles)
                 if timeline.bcnt(cycle) == bunch and timeline.bcnt(cycle - 1) != bunch]
        if not steps:
            raise RuntimeError(f"{self.name}: bcnt_o never steps to {bunch}")
        launch = (steps[0] - 4) % FRAME_CYCLES
        if launch != self.launch_ahead:
            self.launch_ahead = launch
            self.phase = (launch - 5) % FRAME_CYCLES + 0.5
            return REPLAN

        late = super().retry(run)
        if late is not None:
            return late

        # the start at count 900 must see the step in the cycle of the sample, not before it
        first = self.job_of(run, self._start_named("ahead")).first
        shown = [timeline.bcnt(cycle) for cycle in range(first - 2, first + 5)]
        if shown != [bunch - 1] * 6 + [bunch]:
            raise RuntimeError(f"{self.name}: bcnt_o shows {shown} in cycles s - 2 to s + 4 of the start at count "
                               f"{bunch} (s = {first}), not a single step in cycle s + 4")
        moves = [cycle for cycle in timeline.bc0_cycles if first - 2 <= cycle <= first + 4]
        if moves:
            raise RuntimeError(f"{self.name}: a BC0 in cycles {moves} moves bcnt_o around the start at count {bunch}")
        sampled = {rise // BCAST_CYCLE_PS for rise, _ in run.clock.pulses}
        if first + 4 not in sampled:
            raise RuntimeError(f"{self.name}: the front ends do not sample the first bit in cycle {first + 4}")
        return None


SCENARIOS.update({scenario.name: scenario for scenario in (BcastPhases, BcastLaunch, BcastStart, BcastStartOffset, BcastResets, BcastLarge, BcastSeu,
    BcastLengthenedCount, BcastStartAtReset, BcastStepAtSample)})




# the upset campaign under every feature's traffic

SEU_BCAST_UNIT = 14


class SeuCampaign(RequestGap, SeuAlarm, BcastScenario):
    """Upsets under backlogged channels, fast commands, register reads and writes, status messages,
    a broadcast on every line started at once and at a bunch count in turn, the clock-phase
    monitor, the check unit on the loopback source, suppression on every third channel and code
    switches to FEC8 and back."""
    name = "seu_campaign"
    frames = 9000
    broadcast = False
    first_frame = 25
    receivers = ((0, 0), (3, 300), (7, 600), (10, 150), (13, 900), (17, 450), (20, 750), (23, 200))
    message = [(0x35 * k + 0x0B) & 0xFF for k in range(16)]
    repeats = 1
    launch = 4
    # a start at a bunch count asks for the count of the cycle this many frames after its access
    bunch_lead = 15
    loop_latency = 7
    loop_error_every = 100
    switch_every = 1000
    traffic_every = 40
    quiet = ("CHECK_HEADER", "CHECK_UNCORRECTABLE", "CHECK_COMPARE", "CHECK_PRBS", "CHECK_LOCK_LOSS")

    def __init__(self):
        super().__init__()
        self.bunches = {}

    def sends_events(self, run, channel):
        return channel % 3 == 0

    def channel_stream(self, run, channel, phase, segments):
        if self.sends_events(run, channel):
            return event_stream(run, channel, phase)
        return super().channel_stream(run, channel, phase, segments)

    def setup(self, run):
        if not run.upsets:
            raise ValueError("the seu_campaign scenario needs an upset plan")
        self.cursor = self.first_frame
        self.starts = []
        self.modes = []
        self.busy_writes = []
        full = (1 << run.build.channels) - 1
        ClkmonSeu.steady_clock(self, run)
        run.receivers = [FrontEnd(line, skew) for line, skew in self.receivers if line < run.build.channels]
        suppressed = [channel for channel in range(run.build.channels) if self.sends_events(run, channel)]

        # settings
        settings = ClkmonSeu.monitor_settings(self) + [
            (ADDR_CHECK_CONTROL, CHECK_ENABLE | CHECK_LOOPBACK, "check on the loopback source"),
            (ADDR_STATUS_INTERVAL, 64, "status interval at its minimum")]
        settings += SeuSuppress.suppression_settings(self, suppressed)
        for address, value, label in settings:
            request = self.write(run, address, value, label)
            if address == ADDR_CHECK_CONTROL:
                self.check_enable = request
        self.loopback(run)
        self.load(run, "the campaign", self.message, full, repeats=self.repeats, launch=self.launch)
        self.first_free = self.cursor

        # broadcasts, code switches and other requests until the closing reads
        closing = (CheckSeu.check_reads(self) + ClkmonSeu.monitor_reads(self)
                   + [(BCAST_ADDR_SENT, "BCAST_SENT end"), (BCAST_ADDR_REFUSED, "BCAST_REFUSED end"),
                      (ADDR_SEU_BASE + SEU_BCAST_UNIT, "SEU_BCAST end")])
        closing_from = run.frames - 20 - self.traffic_every - REQUEST_FRAMES * len(closing)
        spacing = min(self.switch_every, (closing_from - self.cursor) // 3)
        switches = [(frame, (FEC8, STANDARD)[index % 2]) for index, frame in enumerate(
            range(self.cursor + spacing, closing_from - 50, spacing))]
        switches = switches[:len(switches) // 2 * 2]
        if not switches:
            raise ValueError(f"{self.name} needs room for a switch to FEC8 and back in {run.frames} frames")
        job_end = self.cursor
        busy_at = None
        more_jobs = True
        count = 0
        while True:
            if self.cursor >= closing_from and closing:
                address, label = closing.pop(0)
                self.read(run, address, label)
            elif more_jobs and self.cursor >= job_end:
                job_end, more_jobs = self.broadcast_job(run, full)
                busy_at = self.cursor + 2 * REQUEST_FRAMES if more_jobs else None
            elif busy_at is not None and self.cursor >= busy_at:
                # a write while the unit is busy is refused and leaves the message as started
                label = f"busy launch {len(self.starts)}"
                self.busy_writes.append(self.write(run, BCAST_ADDR_LAUNCH, 2, label))
                busy_at = None
            elif switches and self.cursor >= switches[0][0]:
                _, code = switches.pop(0)
                self.write(run, ADDR_UP_CODE, code, f"code {CODE_NAMES[code]} at {self.cursor}")
            elif closing:
                self.traffic(run, count, self.cursor + self.traffic_every - REQUEST_FRAMES)
                count += 1
            else:
                break
        if switches or self.cursor > run.frames - 20:
            raise ValueError(f"{self.name}: the requests do not fit in {run.frames} frames")
        self.alarm_clears(run)

    def loopback(self, run):
        # up_loop_i follows up_data_o, with one corrected symbol of codeword A every so many frames
        run.loop_events.append((0, LOOP_ON, self.loop_latency))
        first = self.check_enable.frame + 2 * self.loop_error_every
        for frame in range(first, run.frames - 10, self.loop_error_every):
            header = CheckLoop._header(self, run, frame, self.loop_latency)
            run.loop_events.append((header + 2, LOOP_ERROR, 0x00000100))
        self.loop_errors = len(run.loop_events) - 1

    def broadcast_job(self, run, full):
        """Control, bunch and start of the next message, or nothing when it would not end in time.
        Returns the frame from which the unit is surely idle again and whether more fit."""
        number = len(self.starts)
        mode = number % 2
        writes = (number > 0) + mode
        begin = self.cursor + REQUEST_FRAMES * writes
        wait = self.bunch_lead + 10 if mode else 0
        end = self.message_end(begin, len(self.message), self.repeats, wait)
        if end > run.frames - 20:
            return self.cursor, False
        if number:
            self.write(run, BCAST_ADDR_CONTROL, control_value(len(self.message), self.repeats, mode),
                       f"control of start {number}")
        if mode:
            self.write(run, BCAST_ADDR_BUNCH, self.bunches.get(number, 0), f"bunch of start {number}")
        self.start(run, f"{number}", self.message, full, self.repeats)
        self.modes.append(mode)
        return end, True

    def traffic(self, run, count, frame):
        # no counter of a channel is read, because a read near one of its events is ambiguous in the model
        kind = count % 6
        step = count // 6
        channel = (5 * step) % run.build.channels
        if kind == 0:
            address = (ADDR_ID, ADDR_VERSION, ADDR_BUILD)[step % 3]
            self.read(run, address, f"read {address:#06x} at {frame}", frame)
        elif kind == 1:
            size = (32, 64, 96, 128)[step % 4]
            self.write(run, channel_address(channel, CH_BURST_SHADOW), size, f"burst {size} on {channel}", frame)
        elif kind == 2:
            self.read(run, check_counter("CHECK_CORRECTED"), f"CHECK_CORRECTED {step}", frame)
        elif kind == 3:
            self.read(run, channel_address(channel, CH_BURST_SHADOW), f"BURST_SHADOW {channel} at {frame}", frame)
        elif kind == 4:
            self.read(run, CLKMON_ADDR_EDGE_PHASE, f"CLKMON_EDGE_PHASE {step}", frame)
        else:
            self.read(run, BCAST_ADDR_STATUS, f"BCAST_STATUS {step}", frame)

    def _frame_at(self, run, cycle):
        # the clears and the SEU_STATUS read eight frames after the first keep clear of other requests
        frame = super()._frame_at(run, cycle)
        if frame is None or self.free_frame(run, frame) != frame or self.free_frame(run, frame + 8) != frame + 8:
            return None
        return frame

    def _bunch_counts(self, run):
        counts = {}
        for number, (start, mode) in enumerate(zip(self.starts, self.modes)):
            if mode:
                access = self.access_of(run, start["request"])
                counts[number] = run.bcast.predicted(access + FRAME_CYCLES * self.bunch_lead)
        return counts

    def retry(self, run):
        counts = self._bunch_counts(run)
        moved = counts != self.bunches
        self.bunches = counts
        if moved and self.clean_clear is not None:
            return REPLAN
        late = super().retry(run)
        if late is not None:
            return late
        self.broadcast_results(run)
        switched = [code for _, code in run.uplink.codes.switches]
        if len(switched) < 2 or switched != [(FEC8, STANDARD)[index % 2] for index in range(len(switched))]:
            raise RuntimeError(f"code switches {run.uplink.codes.switches}, not to FEC8 and back")
        enable = self.access_of(run, self.check_enable) // FRAME_CYCLES
        read = self.access_of(run, next(request for request in run.requests if request.label == "CHECK_FRAMES end"))
        values = CheckSeu.check_results(self, run, read // FRAME_CYCLES - enable - 20)
        corrected, symbols = values["CHECK_CORRECTED end"], values["CHECK_SYMBOLS end"]
        if not 0 < corrected == symbols <= self.loop_errors:
            raise RuntimeError(f"the check unit corrected {corrected} codewords and {symbols} symbols "
                               f"for {self.loop_errors} symbol errors")
        ClkmonSeu.steady_results(self, run)
        SeuSuppress.suppressed_enough(self, run)
        return None

    def broadcast_results(self, run):
        timeline = run.timeline
        for number, (start, mode) in enumerate(zip(self.starts, self.modes)):
            job = self.job_of(run, start)
            if job is None or job.first is None or job.cut is not None or job.end >= run.cycles - 5 * FRAME_CYCLES:
                raise RuntimeError(f"broadcast {number} did not go out whole")
            if mode and (timeline.bcnt(job.first + 4) != self.bunches[number]
                         or job.first - job.earliest < 5 * FRAME_CYCLES):
                raise RuntimeError(f"broadcast {number} did not wait for bunch count {self.bunches[number]}")
            if not mode and job.first - job.earliest >= FRAME_CYCLES:
                raise RuntimeError(f"broadcast {number} waited after its start")
        if sorted(set(self.modes)) != [0, 1]:
            raise RuntimeError("the broadcasts do not start both at once and at a bunch count")
        read = self.access_of(run, next(request for request in run.requests if request.label == "BCAST_SENT end"))
        sent = sum(1 for job in run.bcast.jobs for end in job.counted() if end < read)
        self.expect_statuses(run, [(request.label, REPLY_BUSY) for request in self.busy_writes])
        self.expect(run, [("BCAST_SENT end", sent), ("BCAST_REFUSED end", len(self.busy_writes))])

    def clock_check(self, run):
        return ClkmonScenario.clock_check(self, run)

    def summary(self, run):
        measured = {}
        for part in (SeuAlarm, BcastScenario, ClkmonScenario):
            measured.update(part.summary(self, run)["measured"])
        measured.update({"bcast_starts": len(self.starts), "bcast_modes": self.modes,
                         "code_switches": [[n, CODE_NAMES[code]] for n, code in run.uplink.codes.switches],
                         "loop_errors": self.loop_errors,
                         "suppressed_packets": sum(len(channel.suppress_events)
                                                   for channel in run.uplink.channel_states),
                         "check_reads": {label: value for label, value in read_values(run).items()
                                         if label and label.startswith("CHECK")}})
        return {"measured": measured}


SCENARIOS.update({scenario.name: scenario for scenario in (SeuCampaign,)})
