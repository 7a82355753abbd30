from fel_up import MARK_CHANNEL_RESET, MARK_DED, MARK_RING, STAGE_FRAMES, ModelError


def packet_spans(packets):
    spans = []
    position = 0
    for packet in packets:
        spans.append((position, position + len(packet)))
        position += len(packet)
    return spans


def loss_events(uplink):
    """Stream ranges of every cut or damaged record, whose packets the back end discards."""
    if uplink.channel_resets or uplink.core_resets:
        raise ModelError("lost packets are predicted only for runs without resets")
    grants = {(n, channel): (start, length) for n, channel, start, length, *_ in uplink.grants}
    cuts = {(n - STAGE_FRAMES, channel): (cut, dropped) for n, channel, cut, dropped in uplink.ded_cuts}
    damaged = {(grant, channel) for grant, channel, _ in uplink.ring.damaged} if uplink.ring else set()
    events = []
    for key in sorted(set(cuts) | damaged, key=lambda key: (key[0], key[1])):
        start, length = grants[key]
        cut, dropped = cuts.get(key, (length, 0))
        ranges = []
        if key in damaged:
            kind = "cut_damaged" if key in cuts else "damaged"
            ranges.append((start, start + cut))
        else:
            kind = "cut"
        if key in cuts:
            ranges.append((start + cut, start + cut + dropped))
        events.append({"grant": key[0], "channel": key[1], "kind": kind, "start": start,
                       "record": cut, "dropped": dropped, "ranges": ranges})
    return events


def expected_losses(uplink, last_enable):
    """Packets of each channel that the back end must lose, from the committed streams.

    A channel's packets are compared up to the start of its last data record that begins in a
    payload up to last_enable, because every record before it is then followed by another one.
    """
    events = loss_events(uplink)
    bounds = {}
    for n, channel, _, start, *_ in uplink.data_records:
        if n <= last_enable:
            bounds[channel] = max(bounds.get(channel, 0), start)
    channels = {}
    for state in uplink.channel_states:
        spans = packet_spans(state.packets)
        bound = bounds.get(state.index, 0)
        window = sum(1 for _, end in spans if end <= bound)
        ranges = [span for event in events if event["channel"] == state.index for span in event["ranges"]]
        lost = [index for index, (first, end) in enumerate(spans[:window])
                if any(first < high and low < end for low, high in ranges)]
        channels[str(state.index)] = {"packets": [packet.hex() for packet in state.packets[:window]],
                                      "lost": lost}
    return {"events": events, "channels": channels}


def measured_losses(expected, report):
    """Committed packets that the decoder did not deliver, taken in stream order."""
    lost = {}
    for channel, entry in expected["channels"].items():
        delivered = report["packets"].get(int(channel), [])
        position = 0
        missing = []
        for index, packet in enumerate(entry["packets"]):
            payload = bytes.fromhex(packet)[1:]
            if position < len(delivered) and delivered[position] == payload:
                position += 1
            else:
                missing.append(index)
        lost[channel] = missing
    return lost


def event_losses(expected, lost):
    # a packet is counted under the channel's last event that begins before the packet ends,
    # or under None
    tally = {}
    for channel, entry in expected["channels"].items():
        spans = packet_spans(bytes.fromhex(packet) for packet in entry["packets"])
        events = [index for index, event in enumerate(expected["events"]) if str(event["channel"]) == channel]
        for index in lost[channel]:
            first, end = spans[index]
            owner = None
            for candidate in events:
                ranges = expected["events"][candidate]["ranges"]
                if ranges and ranges[0][0] < end:
                    owner = candidate
            packets, size = tally.get(owner, (0, 0))
            tally[owner] = (packets + 1, size + end - first)
    return tally


def compare_losses(expected, report):
    lines = []
    ok = True
    for name in ("uncorrectable", "header_errors", "stream_errors"):
        if report[name]:
            lines.append(f"FAIL decoded stream has {report[name]} {name.replace('_', ' ')}")
            ok = False
    events = expected["events"]
    damaged = [index for index, event in enumerate(events) if event["kind"] == "damaged"]
    if not damaged:
        lines.append("FAIL no damaged record to measure")
        ok = False
    for index, event in enumerate(events):
        entry = expected["channels"][str(event["channel"])]
        compared = sum(len(bytes.fromhex(packet)) for packet in entry["packets"])
        if not event["ranges"] or event["ranges"][-1][1] > compared:
            lines.append(f"FAIL {event['kind']} record of channel {event['channel']} granted at "
                         f"enable {event['grant']} lies past the compared packets")
            ok = False

    lost = measured_losses(expected, report)
    for channel, entry in sorted(expected["channels"].items(), key=lambda item: int(item[0])):
        if lost[channel] != entry["lost"]:
            lines.append(f"FAIL channel {channel} lost packets {lost[channel]}, expected {entry['lost']}")
            ok = False
    seen = event_losses(expected, lost)
    wanted = event_losses(expected, {channel: entry["lost"] for channel, entry in expected["channels"].items()})
    for index, event in enumerate(events):
        packets, size = seen.get(index, (0, 0))
        want = wanted.get(index, (0, 0))
        lines.append(f"FIGURE lost_by_{event['kind']}_record channel {event['channel']} grant {event['grant']} "
                     f"record {event['record']} B dropped {event['dropped']} B: {packets} packets "
                     f"{size} B, expected {want[0]} packets {want[1]} B")
    if None in seen:
        lines.append(f"FAIL {seen[None][0]} packets lost before any cut or damaged record")
        ok = False
    if damaged:
        counts = [seen.get(index, (0, 0)) for index in damaged]
        lines.append("FIGURE loss_per_damaged_record packets mean %.2f max %d, bytes mean %.1f max %d "
                     "over %d records" % (sum(count[0] for count in counts) / len(counts),
                                          max(count[0] for count in counts),
                                          sum(count[1] for count in counts) / len(counts),
                                          max(count[1] for count in counts), len(counts)))
    compared = sum(len(entry["packets"]) for entry in expected["channels"].values())
    lines.append(f"packets compared {compared}, lost {sum(map(len, lost.values()))}, "
                 f"expected lost {sum(len(entry['lost']) for entry in expected['channels'].values())}")
    return ok, lines


ACCOUNTED_REASONS = (MARK_DED, MARK_CHANNEL_RESET, MARK_RING)
DECODE_ERRORS = ("uncorrectable", "header_errors", "stream_errors")


def byte_accounts(report, channels):
    """Bytes of each channel in data records and in the counts of the markers that report them."""
    delivered = report.get("data_bytes", {})
    marked = {channel: 0 for channel in range(channels)}
    for channel, reason, dropped in report["markers"]:
        if reason in ACCOUNTED_REASONS:
            marked[channel] += dropped
    return {channel: (delivered.get(channel, 0), marked[channel]) for channel in range(channels)}


def expected_accounts(uplink, frames):
    """Committed bytes and channel-reset markers of each channel, for a run that drains.

    Every committed byte must reach a data record or the count of a marker. The model's own
    frames are held to that first, so a run that ends with bytes still held is refused.
    """
    from fel_decode import decode_frames

    report = decode_frames(frames)
    committed = {state.index: sum(len(packet) for packet in state.packets) for state in uplink.channel_states}
    for channel, (delivered, marked) in byte_accounts(report, len(committed)).items():
        if delivered + marked != committed[channel]:
            raise ModelError(f"channel {channel}: {committed[channel]} bytes committed, {delivered} in data "
                             f"records and {marked} in markers at the end of the run")
    return {"committed": {str(channel): count for channel, count in committed.items()},
            "markers": [list(marker) for marker in report["markers"] if marker[1] == MARK_CHANNEL_RESET],
            "errors": {name: report[name] for name in DECODE_ERRORS}}


def compare_accounts(expected, report):
    lines = []
    ok = True
    # a payload mode other than records is a stream error to the decoder, so the counts must match
    for name in DECODE_ERRORS:
        if report[name] != expected["errors"][name]:
            lines.append(f"FAIL decoded stream has {report[name]} {name.replace('_', ' ')}, expected "
                         f"{expected['errors'][name]}")
            ok = False
    committed = {int(channel): count for channel, count in expected["committed"].items()}
    wanted = [tuple(marker) for marker in expected["markers"]]
    seen = [marker for marker in report["markers"] if marker[1] == MARK_CHANNEL_RESET]
    if not wanted:
        lines.append("FAIL no channel-reset marker to check")
        ok = False
    for channel in sorted(committed):
        mine = [marker[2] for marker in wanted if marker[0] == channel]
        theirs = [marker[2] for marker in seen if marker[0] == channel]
        for index in range(max(len(mine), len(theirs))):
            want = f"{mine[index]:#06x}" if index < len(mine) else "none"
            got = f"{theirs[index]:#06x}" if index < len(theirs) else "none"
            if want != got:
                lines.append(f"FAIL channel {channel} channel-reset marker {index + 1}: {got} bytes dropped, "
                             f"expected {want}")
                ok = False

    total = delivered_total = marked_total = 0
    for channel, (delivered, marked) in byte_accounts(report, len(committed)).items():
        total += committed[channel]
        delivered_total += delivered
        marked_total += marked
        missing = committed[channel] - delivered - marked
        if missing:
            lines.append(f"FAIL channel {channel}: {committed[channel]} bytes committed, {delivered} in data "
                         f"records, {marked} in markers, {missing} unaccounted")
            ok = False
    lines.append(f"FIGURE committed_bytes {total}: {delivered_total} in data records, {marked_total} in "
                 f"markers, {total - delivered_total - marked_total} unaccounted; channel-reset markers "
                 f"{len(seen)}, expected {len(wanted)}")
    return ok, lines
