#!/usr/bin/env python3
"""Write CRC-32 vectors for the write-out signature, with expected values from zlib."""

import argparse
import random
import zlib
from pathlib import Path


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("count", type=int)
    parser.add_argument("seed", type=int)
    parser.add_argument("out", type=Path, nargs="?", default=Path("crc_vectors.txt"))
    args = parser.parse_args()
    rng = random.Random(args.seed)

    # each line: expected CRC, beat count, then per beat its byte count and 16 bytes of data
    # in hex, lowest byte last; only the low bytes of a beat count
    lines = []
    for index in range(args.count):
        beats = rng.randint(1, 12)
        sizes = [rng.choice([2, 4, 6, 8, 10, 12, 14, 16, 16, 16, 16]) for _ in range(beats)]
        if index < 3:
            sizes = [16] * beats
        data = []
        message = b""
        for size in sizes:
            if index == 0:
                beat = bytes(16)
            elif index == 1:
                beat = bytes([0xFF] * 16)
            else:
                beat = bytes(rng.getrandbits(8) for _ in range(16))
            data.append(beat)
            message += beat[:size]
        fields = [f"{zlib.crc32(message):08x}", str(beats)]
        for size, beat in zip(sizes, data):
            fields += [str(size), beat[::-1].hex()]
        lines.append(" ".join(fields))
    args.out.write_text("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
