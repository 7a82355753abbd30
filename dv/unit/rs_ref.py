#!/usr/bin/env python3
"""Expected uplink frames for the encoder testbench.

Random payloads, each in a random code, are scrambled and encoded from the
frame format in the specification, with the Reed-Solomon parity taken from
reedsolo and checked against galois. The code changes in runs of one to a few
frames in both directions. The testbench reads the four files with $readmemh.
"""

import argparse
import pathlib
import random

import galois
import numpy as np
import reedsolo

PAYLOAD_BYTES = 26
SCRAMBLER_LENGTH = 58
SCRAMBLER_TAP = 39
CODEWORD_BYTES = 17
FIELD_POLY = 0x11D

STANDARD = 0
FEC8 = 1

# per code: header, payload bytes sent and generator coefficients from the specification
CODES = {
    STANDARD: ((0xF6, 0x28), 26, (0x01, 0x0F, 0x36, 0x78, 0x40)),
    FEC8: ((0xF9, 0x90), 18, (0x01, 0xFF, 0x0B, 0x51, 0x36, 0xEF, 0xAD, 0xC8, 0x18)),
}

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


class Code:
    def __init__(self, code):
        self.header, self.payload_bytes, generator = CODES[code]
        self.parity_bytes = len(generator) - 1
        self.data_bytes = CODEWORD_BYTES - self.parity_bytes
        self.reedsolo = reedsolo.RSCodec(self.parity_bytes, nsize=255, fcr=0, prim=FIELD_POLY,
                                         generator=2)
        if list(reedsolo.rs_generator_poly(self.parity_bytes, 0, 2)) != list(generator):
            raise SystemExit("reedsolo generator differs from the specification")
        field = galois.GF(2**8, irreducible_poly=FIELD_POLY)
        self.field = field
        self.galois = galois.ReedSolomon(255, 255 - self.parity_bytes, field=field,
                                         alpha=field(2), c=0)

    def parity(self, data):
        coded = list(self.reedsolo.encode(bytes(data)))
        check = [int(x) for x in self.galois.encode(self.field(np.array(data)))]
        if coded != check or coded[:self.data_bytes] != list(data):
            raise SystemExit("reedsolo and galois disagree")
        return coded[self.data_bytes:]


def frame_bytes(payload, code, scrambler):
    # only the bytes the code sends pass through the scrambler
    scrambled = scrambler.run(payload[:code.payload_bytes])
    parity_a = code.parity(scrambled[0::2])
    parity_b = code.parity(scrambled[1::2])
    frame = list(code.header) + scrambled
    for a, b in zip(parity_a, parity_b):
        frame += [a, b]
    return frame


def code_sequence(rng, count, first_code):
    """Codes in runs of 1 to 6 frames, so single-frame changes occur in both directions."""
    codes = []
    code = first_code
    while len(codes) < count:
        codes += [code] * rng.choice((1, 1, 2, 3, 6))
        code ^= 1
    return codes[:count]


def hex_line(values):
    return "".join(f"{v:02x}" for v in values)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True, type=pathlib.Path)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()

    rng = random.Random(args.seed)
    codes = {code: Code(code) for code in CODES}
    payload_lines = []
    code_lines = []
    frame_lines = []

    for run, frames in enumerate(SEGMENTS):
        scrambler = Scrambler()
        # frame 0 carries zeros in the standard code, then one frame per driven payload, then
        # one without a payload
        payloads = [([0] * PAYLOAD_BYTES, STANDARD)]
        for code in code_sequence(rng, frames, run % 2):
            style = rng.randrange(8)
            if style == 0:
                payload = [0] * PAYLOAD_BYTES
            elif style == 1:
                payload = [0xFF] * PAYLOAD_BYTES
            else:
                payload = [rng.randrange(256) for _ in range(PAYLOAD_BYTES)]
            if code == FEC8:
                payload[CODES[FEC8][1]:] = [0] * (PAYLOAD_BYTES - CODES[FEC8][1])
            payloads.append((payload, code))
            payload_lines.append(hex_line(payload))
            code_lines.append(f"{code:x}")
        payloads.append(([0] * PAYLOAD_BYTES, STANDARD))
        for payload, code in payloads:
            frame_lines.append(hex_line(frame_bytes(payload, codes[code], scrambler)))

    args.out.mkdir(parents=True, exist_ok=True)
    (args.out / "up_encoder_segments.hex").write_text(
        "".join(f"{n:08x}\n" for n in SEGMENTS + (0,)))
    (args.out / "up_encoder_payloads.hex").write_text("\n".join(payload_lines) + "\n")
    (args.out / "up_encoder_codes.hex").write_text("\n".join(code_lines) + "\n")
    (args.out / "up_encoder_frames.hex").write_text("\n".join(frame_lines) + "\n")
    print(f"rs_ref: {len(frame_lines)} frames in {len(SEGMENTS)} runs written to {args.out}")


if __name__ == "__main__":
    main()
