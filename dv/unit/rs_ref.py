#!/usr/bin/env python3
"""Expected uplink frames for the encoder testbench.

Random payloads are scrambled and encoded from the frame format in the
specification, with the Reed-Solomon parity taken from reedsolo and checked
against galois. The testbench reads the three files with $readmemh.
"""

import argparse
import pathlib
import random

import galois
import numpy as np
import reedsolo

PAYLOAD_BYTES = 26
HEADER = (0xF6, 0x28)
SCRAMBLER_LENGTH = 58
SCRAMBLER_TAP = 39
DATA_BYTES = 13
PARITY_BYTES = 4
FIELD_POLY = 0x11D

# frames driven in each run between resets; a zero terminates the list
SEGMENTS = (180, 1, 37, 260)


class Scrambler:
    """Self-synchronizing x^58 + x^39 + 1, history all ones after reset."""

    def __init__(self):
        self.history = [1] * SCRAMBLER_LENGTH

    def run(self, data):
        out = []
        for byte in data:
            value = 0
            for bit_index in range(7, -1, -1):
                bit = (byte >> bit_index) & 1
                bit ^= self.history[-SCRAMBLER_TAP] ^ self.history[-SCRAMBLER_LENGTH]
                self.history.append(bit)
                value = (value << 1) | bit
            del self.history[:-SCRAMBLER_LENGTH]
            out.append(value)
        return out


class Codes:
    def __init__(self):
        self.reedsolo = reedsolo.RSCodec(PARITY_BYTES, nsize=255, fcr=0, prim=FIELD_POLY, generator=2)
        field = galois.GF(2**8, irreducible_poly=FIELD_POLY)
        self.field = field
        self.galois = galois.ReedSolomon(255, 255 - PARITY_BYTES, field=field, alpha=field(2), c=0)

    def parity(self, data):
        coded = list(self.reedsolo.encode(bytes(data)))
        check = [int(x) for x in self.galois.encode(self.field(np.array(data)))]
        if coded != check or coded[:DATA_BYTES] != list(data):
            raise SystemExit("reedsolo and galois disagree")
        return coded[DATA_BYTES:]


def frame_bytes(payload, scrambler, codes):
    scrambled = scrambler.run(payload)
    parity_a = codes.parity(scrambled[0::2])
    parity_b = codes.parity(scrambled[1::2])
    frame = list(HEADER) + scrambled
    for a, b in zip(parity_a, parity_b):
        frame += [a, b]
    return frame


def hex_line(values):
    return "".join(f"{v:02x}" for v in values)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True, type=pathlib.Path)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()

    rng = random.Random(args.seed)
    codes = Codes()
    payload_lines = []
    frame_lines = []

    for frames in SEGMENTS:
        scrambler = Scrambler()
        # frame 0 carries zeros, then one frame per driven payload, then one without a payload
        payloads = [[0] * PAYLOAD_BYTES]
        for index in range(frames):
            style = rng.randrange(8)
            if style == 0:
                payload = [0] * PAYLOAD_BYTES
            elif style == 1:
                payload = [0xFF] * PAYLOAD_BYTES
            else:
                payload = [rng.randrange(256) for _ in range(PAYLOAD_BYTES)]
            payloads.append(payload)
            payload_lines.append(hex_line(payload))
        payloads.append([0] * PAYLOAD_BYTES)
        for payload in payloads:
            frame_lines.append(hex_line(frame_bytes(payload, scrambler, codes)))

    args.out.mkdir(parents=True, exist_ok=True)
    (args.out / "up_encoder_segments.hex").write_text(
        "".join(f"{n:08x}\n" for n in SEGMENTS + (0,)))
    (args.out / "up_encoder_payloads.hex").write_text("\n".join(payload_lines) + "\n")
    (args.out / "up_encoder_frames.hex").write_text("\n".join(frame_lines) + "\n")
    print(f"rs_ref: {len(frame_lines)} frames in {len(SEGMENTS)} runs written to {args.out}")


if __name__ == "__main__":
    main()
