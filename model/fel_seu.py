import bisect
from dataclasses import dataclass

from fel_sc import UnmodelledRegister

PLAN_HEADER = "event cycle unit site bit copy group pair stage"

# stage of a site: a voted copy, or the first or second flop of a reset synchronizer
STAGE_COPY = 0
STAGE_SYNC_FIRST = 1
STAGE_SYNC_SECOND = 2

ALARM_LATENCY = 2
MONITOR_UNIT = 11
COUNTER_MAX = 0xFFFF


@dataclass(frozen=True)
class Upset:
    event: int
    cycle: int
    unit: int
    site: int
    bit: int
    copy: int
    group: int
    pair: bool
    stage: int


def read_plan(path):
    with open(path) as handle:
        lines = handle.read().splitlines()
    if not lines or lines[0].strip() != PLAN_HEADER:
        raise ValueError(f"{path}: the first line must be '{PLAN_HEADER}'")
    upsets = []
    for number, line in enumerate(lines[1:], 2):
        if not line.strip():
            continue
        fields = line.split()
        if len(fields) != len(PLAN_HEADER.split()):
            raise ValueError(f"{path}:{number}: {len(fields)} fields")
        event, cycle, unit, site, bit, copy, group, pair, stage = (int(field) for field in fields)
        if stage not in (STAGE_COPY, STAGE_SYNC_FIRST, STAGE_SYNC_SECOND):
            raise ValueError(f"{path}:{number}: unknown stage {stage}")
        if upsets and cycle < upsets[-1].cycle:
            raise ValueError(f"{path}:{number}: not in cycle order")
        upsets.append(Upset(event, cycle, unit, site, bit, copy, group, bool(pair), stage))
    return upsets


def disagreement_cycles(upset):
    """Cycles in which the upset makes some unit disagree."""
    if upset.stage == STAGE_COPY:
        return [upset.cycle]
    if upset.stage == STAGE_SYNC_SECOND:
        return [upset.cycle, upset.cycle + 1]
    return [upset.cycle + 1, upset.cycle + 2]


class UpsetMonitor:
    """seu_alarm_o and the SEU_* counters under the upsets of a plan."""

    def __init__(self, upsets=()):
        self.upsets = list(upsets)
        self.events = sorted({cycle for upset in self.upsets for cycle in disagreement_cycles(upset)})
        self.clears = []
        self.windows = []

        # while the synchronized resets differ, and in the cycle after, only the reset tree counts
        held = {cycle for upset in self.upsets if upset.stage != STAGE_COPY
                for cycle in disagreement_cycles(upset)}
        units = {MONITOR_UNIT: set(held)}
        for upset in self.upsets:
            if upset.stage == STAGE_COPY and upset.cycle not in held:
                units.setdefault(upset.unit, set()).add(upset.cycle)
        self.unit_cycles = {unit: sorted(cycles) for unit, cycles in units.items()}

    def add_window(self, unit, first, last):
        """A disagreement of a unit in one cycle from first to last, which the model does not fix."""
        self.windows.append((unit, first, last))

    def _window_events(self, horizon, late):
        out = []
        for _, first, last in self.windows:
            if first <= horizon < last:
                raise UnmodelledRegister(f"disagreement in cycles {first} to {last} meets cycle {horizon}")
            if last <= horizon:
                out.append(last if late else first)
        return out

    def clear(self, cycle):
        if self.clears and cycle < self.clears[-1]:
            raise ValueError("alarm clears out of order")
        self.clears.append(cycle)

    def alarm(self, cycle):
        horizon = cycle - ALARM_LATENCY
        if not self.windows:
            return self._alarm(self.events, horizon)

        # a window counts whichever of its cycles it took, or the read is refused
        early = self._alarm(sorted(self.events + self._window_events(horizon, False)), horizon)
        late = self._alarm(sorted(self.events + self._window_events(horizon, True)), horizon)
        if early != late:
            raise UnmodelledRegister(f"alarm in cycle {cycle} depends on the cycle of a disagreement")
        return late

    def _alarm(self, events, horizon):
        # high in cycle c when the last disagreement up to c - 2 has no clear after it up to c - 2
        index = bisect.bisect_right(events, horizon)
        if index == 0:
            return False
        last = events[index - 1]
        return bisect.bisect_right(self.clears, horizon) == bisect.bisect_right(self.clears, last)

    def count(self, unit, cleared, cycle):
        """SEU_* counter of a unit read in cycle, written last in cycle cleared (-1 for none)."""
        cycles = self.unit_cycles.get(unit, [])
        total = bisect.bisect_right(cycles, cycle - ALARM_LATENCY) - bisect.bisect_left(cycles, cleared)
        windows = sorted((first, last) for owner, first, last in self.windows if owner == unit)
        ends = (cycle - ALARM_LATENCY, cleared - 1)
        for index, (first, last) in enumerate(windows):
            meets = bisect.bisect_right(cycles, last) - bisect.bisect_left(cycles, first)
            if any(first <= end < last for end in ends) or meets or (
                    index and windows[index - 1][1] >= first):
                raise UnmodelledRegister(f"SEU counter {unit} depends on the cycle of a disagreement")
            total += cleared <= first and last <= cycle - ALARM_LATENCY
        return min(COUNTER_MAX, max(0, total))

    def changes(self, end):
        """(cycle, value) of every change of seu_alarm_o before cycle end."""
        if self.windows and self.upsets:
            raise UnmodelledRegister("alarm changes of an upset run with disagreements of unknown cycle")

        # only upset runs compare these changes, so without upsets a window is taken at its last cycle
        events = sorted(self.events + [last for _, _, last in self.windows])
        points = sorted({cycle + ALARM_LATENCY for cycle in events + self.clears})
        out = []
        value = False
        for cycle in points:
            if cycle >= end:
                break
            now = self._alarm(events, cycle - ALARM_LATENCY)
            if now != value:
                out.append((cycle, int(now)))
                value = now
        return out

    def add_events(self, cycles):
        """Events that act on the alarm as disagreements in their cycles but count in no unit."""
        self.events = sorted(set(self.events).union(cycles))

    def add_disagreements(self, unit, cycles):
        """Disagreements of a unit that come from no upset of the plan, such as flipped SEC-DED words."""
        held = set(self.unit_cycles.get(MONITOR_UNIT, ())) if unit != MONITOR_UNIT else set()
        self.events = sorted(set(self.events).union(cycles))
        counted = set(self.unit_cycles.get(unit, ())).union(cycle for cycle in cycles if cycle not in held)
        self.unit_cycles[unit] = sorted(counted)
