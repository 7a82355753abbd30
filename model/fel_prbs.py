from fel_codes import Scrambler

PRBS31_TAPS = (28, 31)
PRBS23_TAPS = (18, 23)
USER_BITS = 24

CHECK_CYCLE = 3
EVENT_DELAY = 6
EVENT_GUARD = 10


class Prbs31:
    # each bit is the xor of the bits 28 and 31 before it, from a history of ones

    def __init__(self):
        self.generator = Scrambler(*PRBS31_TAPS, (1 << PRBS31_TAPS[1]) - 1)

    def take(self, count):
        return self.generator.run(0, 8 * count).to_bytes(count, "big")


def prbs23_words(count, state=(1 << PRBS23_TAPS[1]) - 1):
    generator = Scrambler(*PRBS23_TAPS, state)
    return [generator.run(0, USER_BITS) for _ in range(count)]


def _bits(value):
    return [(value >> (USER_BITS - 1 - index)) & 1 for index in range(USER_BITS)]


class DownlinkPrbsCheck:
    def __init__(self, frames):
        self.frames = list(frames)

    def events(self, writes, until):
        events = []
        history = []
        checked = 0
        for frame in self.frames:
            if frame.t_last + EVENT_DELAY > until + EVENT_GUARD:
                break
            taken = [value for cycle, value in writes if cycle < frame.t_last + CHECK_CYCLE]
            if not (taken and taken[-1] and frame.good and frame.user_valid):
                checked = 0
                continue
            error = False
            for bit in _bits(frame.user):
                if checked >= PRBS23_TAPS[1]:
                    error |= bit != history[-PRBS23_TAPS[0]] ^ history[-PRBS23_TAPS[1]]
                history.append(bit)
                checked += 1
            del history[:-PRBS23_TAPS[1]]
            if error:
                events.append(frame.t_last + EVENT_DELAY)
        return events
