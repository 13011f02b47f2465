#!/usr/bin/env python3
"""Write binary32 vectors for the reference model's self-test, with expected values from softfloatpy."""

import argparse
import random
from fractions import Fraction
import math

import softfloatpy as sf

QNAN32 = 0x7FC00000
QNAN16 = 0x7E00


def f32(bits):
    return sf.Float32.from_bytes(bits.to_bytes(4, "big"))


def b32(value):
    return int.from_bytes(value.to_bytes(), "big")


def f16(bits):
    return sf.Float16.from_bytes(bits.to_bytes(2, "big"))


def b16(value):
    return int.from_bytes(value.to_bytes(), "big")


def canon32(bits):
    return QNAN32 if (bits & 0x7F800000) == 0x7F800000 and bits & 0x7FFFFF else bits


def canon16(bits):
    return QNAN16 if (bits & 0x7C00) == 0x7C00 and bits & 0x3FF else bits


def exact32(bits):
    exp = (bits >> 23) & 0xFF
    frac = bits & 0x7FFFFF
    sig = frac if exp == 0 else frac | 0x800000
    value = Fraction(sig) * Fraction(2) ** (max(exp, 1) - 150)
    return -value if bits >> 31 else value


def exact16(bits):
    exp = (bits >> 10) & 0x1F
    frac = bits & 0x3FF
    sig = frac if exp == 0 else frac | 0x400
    value = Fraction(sig) * Fraction(2) ** (max(exp, 1) - 25)
    return -value if bits >> 15 else value


def is_nan32(bits):
    return (bits & 0x7F800000) == 0x7F800000 and bits & 0x7FFFFF


def floor_half(value):
    return math.floor(value + Fraction(1, 2))


def rne(value):
    lower = math.floor(value)
    rest = value - lower
    if rest > Fraction(1, 2) or (rest == Fraction(1, 2) and lower % 2):
        return lower + 1
    return lower


class Source:
    def __init__(self, rng):
        self.rng = rng

    def f32(self):
        kind = self.rng.randrange(10)
        if kind == 0:
            return self.rng.choice([0, 0x80000000, 0x7F800000, 0xFF800000, 0x7FC00000,
                                    0x7F800001, 0x00000001, 0x807FFFFF, 0x00800000,
                                    0x7F7FFFFF, 0x3F800000, 0xBF800000])
        if kind == 1:
            return self.rng.getrandbits(23) | (self.rng.getrandbits(1) << 31)
        if kind < 5:
            exp = self.rng.randrange(100, 155)
            return (self.rng.getrandbits(1) << 31) | (exp << 23) | self.rng.getrandbits(23)
        return self.rng.getrandbits(32)

    def near(self, bits):
        return (bits + self.rng.randrange(-3, 4)) & 0xFFFFFFFF


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--count", type=int, default=4000)
    parser.add_argument("--seed", type=int, default=11)
    parser.add_argument("-o", "--output", default="ref_vectors.txt")
    args = parser.parse_args()
    rng = random.Random(args.seed)
    src = Source(rng)
    sf.set_rounding_mode(sf.RoundingMode.NEAR_EVEN)
    one = f32(0x3F800000)
    lines = []
    for _ in range(args.count):
        a, b = src.f32(), src.f32()
        if rng.randrange(4) == 0:
            b = src.near(a ^ 0x80000000)
        lines.append(f"add {a:08x} {b:08x} {canon32(b32(sf.f32_add(f32(a), f32(b)))):08x}")
        a, b = src.f32(), src.f32()
        lines.append(f"mul {a:08x} {b:08x} {canon32(b32(sf.f32_mul(f32(a), f32(b)))):08x}")
        a = src.f32()
        lines.append(f"rcp {a:08x} 0 {canon32(b32(sf.f32_div(one, f32(a)))):08x}")
        h = rng.getrandbits(16)
        lines.append(f"h2f {h:04x} 0 {canon32(b32(sf.f16_to_f32(f16(h)))):08x}")
        a = src.f32()
        lines.append(f"f2h {a:08x} 0 {canon16(b16(sf.f32_to_f16(f32(a)))):04x}")
        lines.append(f"u8 {h:04x} 0 {unorm16(h, 255):08x}")
        z = rng.choice([src.f32(), rng.getrandbits(30), 0x3F800000 - rng.randrange(4)])
        lines.append(f"z48 {z:08x} 0 {unorm32(z, 48):016x}")
        lines.append(viewport(rng, src))
    with open(args.output, "w") as out:
        out.write("\n".join(lines) + "\n")


def unorm16(h, maximum):
    if (h & 0x7C00) == 0x7C00 and h & 0x3FF:
        return 0
    if (h & 0x7C00) == 0x7C00:
        value = Fraction(-1) if h >> 15 else Fraction(2)
    else:
        value = exact16(h)
    value = min(max(value, 0), 1)
    return floor_half(value * maximum)


def unorm32(bits, scale):
    if is_nan32(bits):
        return 0
    if (bits & 0x7F800000) == 0x7F800000:
        value = Fraction(0) if bits >> 31 else Fraction(1)
    else:
        value = min(max(exact32(bits), 0), 1)
    return floor_half(value * 2 ** scale)


def viewport(rng, src):
    """One vertex through the projection and snap, x and z lanes."""
    vx = rng.randrange(0, 8192)
    width = rng.randrange(1, 8193)
    near = rng.choice([0, 0x3F800000, rng.randrange(0, 0x3F800001)])
    far = rng.choice([0, 0x3F800000, rng.randrange(0, 0x3F800001)])
    w = rng.choice([src.f32() & 0x7FFFFFFF, (rng.randrange(110, 140) << 23) | rng.getrandbits(23)])
    x = (rng.getrandbits(1) << 31) | ((rng.randrange(100, 140)) << 23) | rng.getrandbits(23)
    z = rng.getrandbits(32) if rng.randrange(4) == 0 else rng.randrange(0, 0x3F800001)
    hw_bits = b32(sf.f32_div(sf.ui32_to_f32(sf.UInt32.from_int(width)), f32(0x40000000)))
    cx_bits = b32(sf.f32_add(sf.ui32_to_f32(sf.UInt32.from_int(vx)), f32(hw_bits)))
    rw = sf.f32_div(f32(0x3F800000), f32(w))
    xn = sf.f32_mul(f32(x), rw)
    xs = sf.f32_mul(xn, f32(hw_bits))
    xw = b32(sf.f32_add(xs, f32(cx_bits)))
    dz = sf.f32_sub(f32(far), f32(near))
    zn = sf.f32_mul(f32(z), rw)
    zs = sf.f32_mul(zn, dz)
    zw = b32(sf.f32_add(zs, f32(near)))
    snap = snap16_8(xw)
    return (f"vp {x:08x} {w:08x} {vx:x} {width:x} {z:08x} {near:08x} {far:08x} "
            f"{canon32(xw):08x} {canon32(zw):08x} {snap & 0xFFFFFF:06x}")


def snap16_8(bits):
    if is_nan32(bits):
        return 0
    if (bits & 0x7F800000) == 0x7F800000:
        value = -(2 ** 23) if bits >> 31 else 2 ** 23 - 1
    else:
        value = rne(exact32(bits) * 256)
    return min(max(value, -(2 ** 23)), 2 ** 23 - 1)


if __name__ == "__main__":
    main()
