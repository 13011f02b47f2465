#!/usr/bin/env python3
"""Write test vectors for the binary32 square root, with expected values from softfloatpy."""

import argparse
import random
from fractions import Fraction
from pathlib import Path

import softfloatpy as sf

from gen_float_vectors import (bits32, canon32, exact32, f32, is_nan32, random_operand, report,
                               write)


def round_class(x, result):
    """Rounding class of sqrt(x) against its binary32 result, by exact squares."""
    got = exact32(result)
    value = exact32(x)
    if got * got == value:
        return "exact"
    exp = (result >> 23) & 0xFF
    ulp = Fraction(2) ** (exp - 150)
    low, high = got - ulp / 2, got + ulp / 2
    if not low * low < value < high * high:
        raise SystemExit(f"sqrt({x:08x}) = {result:08x} is not the nearest value")
    return "inexact"


def operands(rng, count):
    xs = [0, 0x80000000, 0x7F800000, 0xFF800000, 0x7FC00000, 0xFFC00001, 0x7F800001, 0x7FBFFFFF,
          0x3F800000, 0xBF800000, 0x40800000, 0x40000000, 0x3E800000, 0x7F7FFFFF, 0x00800000,
          0x00000001, 0x80000001, 0x00000002, 0x00000004, 0x007FFFFF, 0x00400000, 0x00200000,
          0x3F7FFFFF, 0x3F800001, 0x407FFFFF]
    for _ in range(count):
        kind = rng.randrange(8)
        sign = (rng.randrange(8) == 0) << 31
        if kind == 0:
            xs.append(random_operand(rng))
        elif kind == 1:
            xs.append(sign | rng.randrange(1, 1 << 23))
        elif kind == 2:
            # squares of short significands give exact roots
            root = rng.getrandbits(rng.randrange(1, 13)) | 1
            exp = rng.randrange(-60, 60)
            value = sf.f32_mul(f32(bits32(sf.ui32_to_f32(sf.UInt32.from_int(root)))),
                               f32(((exp + 127) << 23)))
            square = sf.f32_mul(value, value)
            xs.append(sign | bits32(square))
        elif kind == 3:
            xs.append(sign | (rng.randrange(1, 255) << 23) | rng.choice(
                [1, 0x7FFFFF, 0x7FFFFE, 0x400000, rng.getrandbits(4)]))
        else:
            xs.append(sign | (rng.randrange(0, 255) << 23) | rng.getrandbits(23))
    return xs


def gen_sqrt(outdir, rng, count):
    lines = []
    classes = {}
    for x in operands(rng, count):
        result = canon32(bits32(sf.f32_sqrt(f32(x))))
        if is_nan32(x):
            key = "nan"
        elif x == 0x80000000 or x == 0:
            key = "zero"
        elif x >> 31:
            key = "negative"
        elif x == 0x7F800000:
            key = "infinity"
        else:
            key = round_class(x, result)
            if (x & 0x7F800000) == 0:
                key += "+subnormal"
        for part in key.split("+"):
            classes[part] = classes.get(part, 0) + 1
        lines.append(f"{x:08x} {result:08x}")
    report("sqrt", classes, ["exact", "inexact", "subnormal", "zero", "negative", "infinity",
                             "nan"])
    write(outdir / "sqrt.hex", lines)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("outdir", type=Path)
    parser.add_argument("--count", type=int, default=20000)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    args.outdir.mkdir(parents=True, exist_ok=True)
    sf.set_rounding_mode(sf.RoundingMode.NEAR_EVEN)
    gen_sqrt(args.outdir, random.Random(f"sqrt:{args.seed}"), args.count)


if __name__ == "__main__":
    main()
