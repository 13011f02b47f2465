#!/usr/bin/env python3
"""Check each stored tile signature against zlib's CRC-32 of the tile's bytes."""

import sys
import zlib


def main(path):
    tiles = 0
    failures = 0
    with open(path) as dump:
        for number, line in enumerate(dump, 1):
            fields = line.split()
            if len(fields) not in (6, 7) or fields[0] != "tile":
                print(f"{path}:{number}: cannot parse the line")
                return 1
            label = " ".join(fields[1:5])
            stored = int(fields[5], 16)
            data = bytes.fromhex(fields[6]) if len(fields) == 7 else b""
            crc = zlib.crc32(data) & 0xFFFFFFFF
            tiles += 1
            if crc != stored:
                failures += 1
                if failures <= 10:
                    print(f"pass, target, tile {label}: stored {stored:08x}, zlib {crc:08x}")
    if tiles == 0:
        print(f"{path}: no tile to check")
        return 1
    print(f"{tiles} tile signatures checked with zlib.crc32, {failures} differ")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1]))
