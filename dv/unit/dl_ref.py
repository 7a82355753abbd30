#!/usr/bin/env python3
import argparse
import random

import reedsolo


def main():
    parser = argparse.ArgumentParser(
        description="Print known-answer RS(8,6) codewords, computed by reedsolo, "
        "for the table in tb_dl_ref_pkg.sv."
    )
    parser.add_argument("--count", type=int, default=16)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()

    codec = reedsolo.RSCodec(nsym=2, nsize=255, fcr=0, prim=0x11D, generator=2, c_exp=8)
    rng = random.Random(args.seed)

    messages = [bytes(6), bytes([0xFF] * 6), bytes([0, 0, 0, 0, 0, 1])]
    while len(messages) < args.count:
        messages.append(bytes(rng.randrange(256) for _ in range(6)))

    words = []
    for message in messages:
        codeword = bytes(codec.encode(message))
        assert len(codeword) == 8 and codeword[:6] == message
        words.append("64'h" + codeword.hex().upper())

    print(f"localparam int KnownCount = {len(words)};")
    print("localparam logic [63:0] KnownCodewords[KnownCount] = '{")
    for index, word in enumerate(words):
        end = "," if index + 1 < len(words) else ""
        print(f"    {word}{end}")
    print("};")


if __name__ == "__main__":
    main()
