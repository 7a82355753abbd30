from types import SimpleNamespace

import numpy as np
import pytest

from fel_bcast import REPLY_BUSY
from fel_fec import FEC8, STANDARD
from fel_sc import CMD_READ, LOOP_ERROR, LOOP_ON, Access, request_words
from fel_scen import REQUEST_FRAMES, SCENARIOS, Build, Request, Run, read_values
from fel_seu import Upset
from fel_up import FRAME_CYCLES

CAMPAIGN_FRAMES = 1600


def spread_upsets(frames, count, seed):
    """Single upsets of one copy spread over the run, as the testbench draws them."""
    rng = np.random.default_rng([seed, 99])
    spacing = (FRAME_CYCLES * frames - 128) // count
    return [Upset(index, 64 + index * spacing + int(rng.integers(0, spacing - 8)), int(rng.integers(0, 15)),
                  int(rng.integers(0, 2000)), 0, int(rng.integers(0, 3)), int(rng.integers(0, 500)), False, 0)
            for index in range(count)]


@pytest.fixture(scope="module")
def campaign():
    scenario = SCENARIOS["seu_campaign"]()
    run = Run(Build(), scenario, CAMPAIGN_FRAMES, 3, 0.0, 0, spread_upsets(CAMPAIGN_FRAMES, 600, 3)).execute()
    return scenario, run


def test_campaign_sends_on_every_line_at_once_and_at_a_bunch_count(campaign):
    scenario, run = campaign
    assert scenario.modes[:2] == [0, 1] and len(scenario.starts) >= 3
    for start, mode in zip(scenario.starts, scenario.modes):
        job = scenario.job_of(run, start)
        assert job.cut is None and len(job.counted()) == scenario.repeats + 1
        if mode:
            assert run.timeline.bcnt(job.first + 4) == scenario.bunches[scenario.starts.index(start)]
            assert job.first - job.earliest >= 5 * FRAME_CYCLES
        else:
            assert job.first - job.earliest < FRAME_CYCLES
    toggled = 0
    for _, value in run.bcast.lines.waveform(run.cycles):
        toggled |= ~value & ((1 << run.build.channels) - 1)
    assert toggled == (1 << run.build.channels) - 1
    assert [scenario.status_of(run, request) for request in scenario.busy_writes] == [REPLY_BUSY] * len(
        scenario.busy_writes)
    assert len(run.receivers) == 8 and scenario.receiver_rules(run)[0]["messages"]


def test_campaign_runs_the_monitor_check_unit_suppression_and_codes(campaign):
    scenario, run = campaign
    assert [code for _, code in run.uplink.codes.switches] == [FEC8, STANDARD]
    assert run.loop_events[0] == (0, LOOP_ON, scenario.loop_latency)
    assert {kind for _, kind, _ in run.loop_events[1:]} == {LOOP_ERROR}
    values = read_values(run)
    assert 0 < values["CHECK_CORRECTED end"] == values["CHECK_SYMBOLS end"] <= scenario.loop_errors
    assert values["CHECK_FRAMES end"] > CAMPAIGN_FRAMES - 400
    assert run.clock_monitor.records and run.clock_monitor.windows
    suppressing = [channel.index for channel in run.uplink.channel_states if channel.suppress_events]
    assert suppressing and all(scenario.sends_events(run, channel) for channel in suppressing)
    assert scenario.clean_clear is not None and scenario.coincident_clear is not None


@pytest.mark.parametrize("frames", [CAMPAIGN_FRAMES, 9000])
def test_campaign_requests_fit_and_never_overlap(frames):
    scenario = SCENARIOS["seu_campaign"]()
    run = Run(Build(), scenario, frames, 1, 0.0, 0, spread_upsets(frames, 100, 1))
    scenario.plan(run)
    spans = sorted((request.frame - 1, request.frame + len(request.words)) for request in run.requests)
    assert all(first >= last for (_, last), (first, _) in zip(spans, spans[1:]))
    assert spans[-1][1] <= frames - 15
    switches = [request for request in run.requests if request.label.startswith("code")]
    assert len(switches) >= 2 and len(switches) % 2 == 0
    assert sum(1 for mode in scenario.modes if mode) >= 1 and scenario.modes.count(0) >= 1


def test_reads_keep_their_values_when_sequence_numbers_wrap():
    run = Run(Build(), SCENARIOS["all_channels"](), 3000, 1, 0.0, 0)
    words = request_words(CMD_READ, 7, 0x0046, 0)
    run.requests = [Request(100, words, "first", 7), Request(100 + 256 * REQUEST_FRAMES, words, "second", 7)]
    cycles = [run.access_cycle(request.frame) for request in run.requests]
    run.accesses = [Access(cycle, 7, CMD_READ, 0x0046, 0, False) for cycle in cycles]
    replies = [bytes([0x01, 7, CMD_READ, 0x00, 0x46, 0x00, value, 0x00]) for value in (0x11, 0x22)]
    run.uplink = SimpleNamespace(replies=list(zip(cycles, replies)))
    assert read_values(run) == {"first": 0x11, "second": 0x22}
    assert run.access_of(run.requests[1]).cycle == cycles[1]
