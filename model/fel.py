#!/usr/bin/env python3
import argparse
import json
import os
import sys
import time

import numpy as np

from fel_sc import CMD_READ, CMD_WRITE, request_frames, request_words
from fel_scen import SCENARIOS, Build, Run
from fel_seu import read_plan
from fel_stim import fe_lines
from fel_up import FRAME_CYCLES

HEX_DIGITS = np.frombuffer(b"0123456789abcdef", dtype=np.uint8)

# testbench action kinds: one bit of a bank word, a staging ring word, an ingest open
# word, an ingest roll-back word or a priority-queue entry, and a hold of the watchdog's
# boundary input for a number of cycles
ACT_BANK = 1
ACT_RING = 2
ACT_OPEN = 3
ACT_ROLLBACK = 4
ACT_PRIO = 5
ACT_HOLD = 6


def write_rows(path, rows):
    rows = np.asarray(rows, dtype=np.uint8)
    if rows.ndim == 1:
        rows = rows[:, None]
    text = np.empty((rows.shape[0], 2 * rows.shape[1] + 1), dtype=np.uint8)
    text[:, 0:-1:2] = HEX_DIGITS[rows >> 4]
    text[:, 1:-1:2] = HEX_DIGITS[rows & 0xF]
    text[:, -1] = ord("\n")
    with open(path, "wb") as handle:
        handle.write(text.tobytes())


def be_bytes(values, width):
    values = np.asarray(values, dtype=np.uint64).reshape(-1)
    shifts = np.arange(8 * (width - 1), -1, -8, dtype=np.uint64)
    return ((values[:, None] >> shifts[None, :]) & np.uint64(0xFF)).astype(np.uint8)


def write_vectors(run, out):
    os.makedirs(out, exist_ok=True)
    timeline = run.timeline
    build = run.build

    uplink = run.uplink_frames()
    write_rows(os.path.join(out, "up.hex"), uplink)
    write_rows(os.path.join(out, "fe.hex"), fe_lines(run.front_end, build.channels, run.cycles))
    write_rows(os.path.join(out, "dl.hex"), np.packbits(run.bits))

    fc_rows = np.zeros((len(timeline.fc_events), 9), dtype=np.uint8)
    for index, (cycle, valid, fc, user) in enumerate(timeline.fc_events):
        fc_rows[index, 0:4] = be_bytes(cycle, 4)[0]
        fc_rows[index, 4] = int(valid)
        fc_rows[index, 5] = fc
        fc_rows[index, 6:9] = be_bytes(user, 3)[0]
    write_rows(os.path.join(out, "fc.hex"), fc_rows)

    lock_rows = np.zeros((len(timeline.lock_changes), 5), dtype=np.uint8)
    for index, (cycle, locked) in enumerate(timeline.lock_changes):
        lock_rows[index, 0:4] = be_bytes(cycle, 4)[0]
        lock_rows[index, 4] = locked
    write_rows(os.path.join(out, "lock.hex"), lock_rows)

    # bank words are kind 1; ring, ingest and priority-queue words carry their own kind
    actions = sorted([(cycle, ACT_BANK, (word << 8) | bit) for cycle, word, bit in run.flips]
                     + [(cycle, kind, (word << 8) | bit) for cycle, kind, word, bit in run.word_flips]
                     + [(first, ACT_HOLD, length) for first, length in run.holds])
    act_rows = np.zeros((len(actions), 8), dtype=np.uint8)
    for index, (cycle, kind, argument) in enumerate(actions):
        act_rows[index, 0:4] = be_bytes(cycle, 4)[0]
        act_rows[index, 4] = kind
        act_rows[index, 5:8] = be_bytes(argument, 3)[0]
    write_rows(os.path.join(out, "act.hex"), act_rows)

    # the loopback source's events, behind their count
    events = sorted(run.loop_events, key=lambda event: event[0])
    with open(os.path.join(out, "loop.hex"), "w") as handle:
        handle.write(f"{len(events):08x}\n")
        for cycle, kind, argument in events:
            handle.write(f"{cycle:08x}{kind:02x}{argument & 0xFFFFFFFF:08x}\n")

    # clk_mon_i: transitions in ps from the start of cycle 0, behind their count
    changes = run.clock.transitions() if run.clock is not None else []
    with open(os.path.join(out, "clk.hex"), "w") as handle:
        handle.write(f"{len(changes):08x}\n")
        for time, level in changes:
            handle.write(f"{time:012x}{level:02x}\n")

    write_config_lines(run, out)

    meta = [run.cycles, build.channels, build.region, len(uplink), len(timeline.fc_events),
            len(timeline.lock_changes), len(actions), build.lock, build.unlock, build.window,
            build.orbit, run.seed]
    write_rows(os.path.join(out, "meta.hex"), be_bytes(meta, 4))

    with open(os.path.join(out, "alarm.txt"), "w") as handle:
        for cycle, value in run.monitor.changes(run.cycles):
            handle.write(f"{cycle} {value}\n")

    if hasattr(run.scenario, "clock_check"):
        with open(os.path.join(out, "clkmon.json"), "w") as handle:
            json.dump(run.scenario.clock_check(run), handle, indent=1)
            handle.write("\n")

    if getattr(run.scenario, "losses", False):
        from fel_loss import expected_losses

        with open(os.path.join(out, "losses.json"), "w") as handle:
            json.dump(expected_losses(run.uplink, len(uplink) - 2), handle)
            handle.write("\n")

    if getattr(run.scenario, "accounts", False):
        from fel_loss import expected_accounts

        with open(os.path.join(out, "accounts.json"), "w") as handle:
            json.dump(expected_accounts(run.uplink, uplink), handle)
            handle.write("\n")

    summary = run.summary()
    summary["uplink_frames"] = len(uplink)
    with open(os.path.join(out, "summary.json"), "w") as handle:
        json.dump(summary, handle, indent=1)
        handle.write("\n")
    return summary


def write_config_lines(run, out):
    from fel_bcast import predict_receiver

    # fe_cfg_o: values from cycle 0 and at each change, behind their count
    waveform = run.bcast.lines.waveform(run.cycles)
    with open(os.path.join(out, "cfg.hex"), "w") as handle:
        handle.write(f"{len(waveform):08x}\n")
        for cycle, value in waveform:
            handle.write(f"{cycle:08x}{value:08x}\n")

    # front-end receivers, which stop well before the end of the vectors
    limit = run.cycles - 4 * FRAME_CYCLES
    with open(os.path.join(out, "rx.txt"), "w") as handle:
        handle.write(f"{len(run.receivers)} {limit}\n")
        for receiver in run.receivers:
            handle.write(f"{receiver.line} {receiver.skew} {receiver.setup} {receiver.hold}\n")
    if run.receivers:
        rises = [rise for rise, _ in sorted(run.clock.pulses)]
        expected = {"receivers": [predict_receiver(rises, waveform, receiver, index, run.seed, limit)
                                  for index, receiver in enumerate(run.receivers)],
                    "rules": run.scenario.receiver_rules(run) if hasattr(run.scenario, "receiver_rules") else []}
        with open(os.path.join(out, "bcast.json"), "w") as handle:
            json.dump(expected, handle, indent=1)
            handle.write("\n")


def command_vectors(args):
    scenario = SCENARIOS[args.scenario]()
    build = Build(args.channels, args.region, args.lock, args.unlock, args.window, args.orbit)
    frames = args.frames if args.frames is not None else scenario.frames
    ber = args.ber if args.ber is not None else scenario.ber
    slip = args.slip if args.slip is not None else scenario.slip
    upsets = read_plan(args.upsets) if args.upsets else ()
    began = time.time()
    run = Run(build, scenario, frames, args.seed, ber, slip, upsets, args.fec).execute()
    summary = write_vectors(run, args.out)
    print(f"{scenario.name}: {run.cycles} cycles, {summary['uplink_frames']} uplink frames, "
          f"{summary['fc_events']} fc lines, {len(run.timeline.lock_changes)} lock changes, "
          f"data share {summary['data_share']:.4f}, {time.time() - began:.1f} s")
    return 0


def command_decode(args):
    from fel_decode import decode_frames, read_hex

    frames = read_hex(args.file, 36)
    report = decode_frames(frames)
    print(f"frames {report['frames']}")
    print(f"header errors {report['header_errors']}")
    print(f"corrected codewords {report['corrected']}")
    print(f"uncorrectable codewords {report['uncorrectable']}")
    for name, counts in report["codes"].items():
        print(f"{name}: frames {counts['frames']}, header errors {counts['header_errors']}, "
              f"corrected {counts['corrected']}, uncorrectable {counts['uncorrectable']}")
    for change in report["code_changes"]:
        print(f"code {change['code']} from frame {change['frame']} by {change['source']}")
    if report["decoder_disagreements"]:
        print(f"decoder disagreements {report['decoder_disagreements']}")
    print("records " + " ".join(f"{name} {count}" for name, count in report["records"].items()))
    print(f"record stream errors {report['stream_errors']}, resynchronizations {report['resyncs']}")
    for channel, reason, dropped in report["markers"]:
        print(f"marker channel {channel} reason {reason:#04x} dropped {dropped}")
    for channel, packets in sorted(report["packets"].items()):
        lost = report["discarded"].get(channel, 0)
        print(f"channel {channel}: {len(packets)} packets, {sum(map(len, packets))} bytes"
              + (f", {lost} discarded" if lost else ""))
    for channel, count in sorted(report["held"].items()):
        print(f"channel {channel}: {count} packets held, the record after them not yet seen")
    if args.json:
        dump = dict(report)
        dump.pop("frame_codes")
        dump["messages"] = [message.hex() for message in report["messages"]]
        dump["packets"] = {str(channel): [packet.hex() for packet in packets]
                           for channel, packets in report["packets"].items()}
        dump["discarded"] = {str(channel): count for channel, count in report["discarded"].items()}
        with open(args.json, "w") as handle:
            json.dump(dump, handle, indent=1)
    failed = (report["uncorrectable"] or report["stream_errors"] or report["header_errors"]
              or report["decoder_disagreements"])
    return 1 if failed and not args.allow_errors else 0


def command_losses(args):
    from fel_decode import decode_frames, read_hex
    from fel_loss import compare_losses

    with open(args.expected) as handle:
        expected = json.load(handle)
    ok, lines = compare_losses(expected, decode_frames(read_hex(args.file, 36)))
    for line in lines:
        print(line)
    return 0 if ok else 1


def command_accounts(args):
    from fel_decode import decode_frames, read_hex
    from fel_loss import compare_accounts

    with open(args.expected) as handle:
        expected = json.load(handle)
    ok, lines = compare_accounts(expected, decode_frames(read_hex(args.file, 36)))
    for line in lines:
        print(line)
    return 0 if ok else 1


def command_clkmon(args):
    from fel_clkmon import compare_captured
    from fel_decode import decode_frames, read_hex

    with open(args.expected) as handle:
        expected = json.load(handle)
    ok, lines = compare_captured(expected, decode_frames(read_hex(args.file, 36))["messages"])
    for line in lines:
        print(line)
    return 0 if ok else 1


def command_bcast(args):
    from fel_bcast import compare_receivers

    with open(args.expected) as handle:
        expected = json.load(handle)
    ok, lines = compare_receivers(expected, os.path.dirname(os.path.abspath(args.file)))
    for line in lines:
        print(line)
    return 0 if ok else 1


def command_sc(args):
    address = int(args.address, 0)
    if args.command == "write":
        if args.data is None:
            raise SystemExit("sc write needs ADDRESS and DATA")
        words = request_words(CMD_WRITE, args.seq, address, int(args.data, 0))
    else:
        words = request_words(CMD_READ, args.seq, address, 0)
    frames, state = request_frames(words, int(args.scrambler, 0), int(args.user, 0),
                                   int(args.fc, 0), args.idle)
    for frame in frames:
        print(frame.hex())
    print(f"// scrambler {state:#08x}")
    return 0


def main(argv=None):
    parser = argparse.ArgumentParser(prog="fel.py")
    commands = parser.add_subparsers(dest="action", required=True)

    vectors = commands.add_parser("vectors", help="write testbench vectors")
    vectors.add_argument("--scenario", default="random", choices=sorted(SCENARIOS))
    vectors.add_argument("--frames", type=int)
    vectors.add_argument("--ber", type=float)
    vectors.add_argument("--slip", type=int,
                         help="bits lost (positive) or gained (negative) once mid-run")
    vectors.add_argument("--seed", type=int, default=1)
    vectors.add_argument("--out", default="build/vec")
    vectors.add_argument("--channels", type=int, default=24)
    vectors.add_argument("--region", type=int, default=1024)
    vectors.add_argument("--lock", type=int, default=8)
    vectors.add_argument("--unlock", type=int, default=8)
    vectors.add_argument("--window", type=int, default=64)
    vectors.add_argument("--orbit", type=int, default=3564)
    vectors.add_argument("--upsets", help="upset plan drawn by the testbench")
    vectors.add_argument("--fec", type=int, choices=(4, 8), default=4,
                         help="parity bytes per codeword: 8 adds a write of UP_CODE = 1 as the first "
                         "request, in downlink frame 20, so FEC8 is in force from its switch frame, 16 enables "
                         "after the write is acted on")
    vectors.set_defaults(handler=command_vectors)

    decode = commands.add_parser("decode", help="decode captured uplink frames")
    decode.add_argument("file")
    decode.add_argument("--allow-errors", action="store_true")
    decode.add_argument("--json")
    decode.set_defaults(handler=command_decode)

    losses = commands.add_parser("losses", help="compare the packets lost in captured uplink frames "
                                 "with those predicted")
    losses.add_argument("expected", help="losses.json written with the vectors")
    losses.add_argument("file")
    losses.set_defaults(handler=command_losses)

    accounts = commands.add_parser("accounts", help="compare the channel-reset markers in captured uplink frames "
                                   "with those predicted, and account for every committed byte")
    accounts.add_argument("expected", help="accounts.json written with the vectors")
    accounts.add_argument("file")
    accounts.set_defaults(handler=command_accounts)

    clkmon = commands.add_parser("clkmon", help="compare the clock-phase monitor's reads and alarm flags in "
                                 "captured uplink frames with those predicted, and estimate the edge phases")
    clkmon.add_argument("expected", help="clkmon.json written with the vectors")
    clkmon.add_argument("file")
    clkmon.set_defaults(handler=command_clkmon)

    bcast = commands.add_parser("bcast", help="compare the bytes that the testbench's front-end receivers found "
                                "with those predicted")
    bcast.add_argument("expected", help="bcast.json written with the vectors")
    bcast.add_argument("file", help="captured up.hex, beside the receiver files")
    bcast.set_defaults(handler=command_bcast)

    sc = commands.add_parser("sc", help="downlink frames of a slow-control request")
    sc.add_argument("command", choices=["write", "read"])
    sc.add_argument("address")
    sc.add_argument("data", nargs="?")
    sc.add_argument("--seq", type=lambda text: int(text, 0), required=True)
    sc.add_argument("--scrambler", default="0", help="23-bit scrambler history before the first frame")
    sc.add_argument("--user", default="0", help="user bits of every frame")
    sc.add_argument("--fc", default="0", help="fast command of every frame")
    sc.add_argument("--idle", type=int, default=1, help="idle words ahead of the request")
    sc.set_defaults(handler=command_sc)

    args = parser.parse_args(argv)
    return args.handler(args)


if __name__ == "__main__":
    sys.exit(main())
