#!/usr/bin/env python3
"""Write test vectors for the common float units, with expected values from softfloatpy."""

import argparse
import random
import sys
from fractions import Fraction
from pathlib import Path

import softfloatpy as sf

CANONICAL_NAN = 0x7FC00000
CANONICAL_NAN16 = 0x7E00
I2F_VARIANTS = [(32, 0), (64, 0), (24, -8), (64, -180), (16, 120)]
FIXED_VARIANTS = [(16, 8), (8, 4), (48, 16)]


def f32(bits):
    return sf.Float32.from_bytes(bits.to_bytes(4, "big"))


def bits32(value):
    return int.from_bytes(value.to_bytes(), "big")


def f16(bits):
    return sf.Float16.from_bytes(bits.to_bytes(2, "big"))


def bits16(value):
    return int.from_bytes(value.to_bytes(), "big")


def is_nan32(bits):
    return (bits & 0x7F800000) == 0x7F800000 and (bits & 0x7FFFFF) != 0


def canon32(bits):
    return CANONICAL_NAN if is_nan32(bits) else bits


def exact32(bits):
    """Value of a finite binary32 as a Fraction."""
    exp = (bits >> 23) & 0xFF
    frac = bits & 0x7FFFFF
    sig = frac if exp == 0 else frac | 0x800000
    value = Fraction(sig) * Fraction(2) ** (max(exp, 1) - 150)
    return -value if bits >> 31 else value


def round_class(exact, result):
    """Rounding class of an exact value against its binary32 result."""
    if (result & 0x7F800000) == 0x7F800000:
        return "overflow"
    classes = []
    got = exact32(result)
    if got == exact:
        classes.append("exact")
    else:
        exp = (result >> 23) & 0xFF
        ulp = Fraction(2) ** (max(exp, 1) - 150)
        if abs(got - exact) * 2 == ulp:
            # a tie rounds up only when the truncated significand is odd
            classes.append("tie_odd" if abs(got) > abs(exact) else "tie_even")
        else:
            classes.append("inexact")
    if (result & 0x7F800000) == 0:
        classes.append("zero" if result & 0x7FFFFFFF == 0 else "subnormal")
    return "+".join(classes)


def round_class16(exact, result):
    """Rounding class of an exact value against its binary16 result."""
    if (result & 0x7C00) == 0x7C00:
        return "overflow"
    exp = (result >> 10) & 0x1F
    frac = result & 0x3FF
    sig = frac if exp == 0 else frac | 0x400
    ulp = Fraction(2) ** (max(exp, 1) - 25)
    got = sig * ulp * (-1 if result >> 15 else 1)
    if got == exact:
        classes = ["exact"]
    elif abs(got - exact) * 2 == ulp:
        classes = ["tie_odd" if abs(got) > abs(exact) else "tie_even"]
    else:
        classes = ["inexact"]
    if exp == 0:
        classes.append("zero" if frac == 0 else "subnormal")
    return "+".join(classes)


def random_operand(rng):
    kind = rng.randrange(16)
    sign = rng.getrandbits(1) << 31
    if kind == 0:
        return sign
    if kind == 1:
        return sign | rng.randrange(1, 1 << 23)
    if kind == 2:
        return sign | rng.choice([1, 0x7FFFFF, 0x400000, 0x800000, 0x7F7FFFFF])
    if kind == 3:
        return sign | 0x7F800000
    if kind == 4:
        return sign | 0x7F800000 | rng.choice([1, 0x400000, rng.randrange(1, 1 << 23)])
    if kind == 5:
        return sign | (rng.randrange(1, 255) << 23)
    if kind == 6:
        return sign | (rng.randrange(1, 255) << 23) | 0x7FFFFF
    if kind in (7, 8):
        # few significant bits give exact and tied results
        width = rng.randrange(1, 14)
        frac = (rng.getrandbits(width) << (23 - width)) if width else 0
        return sign | (rng.randrange(1, 255) << 23) | frac
    return sign | (rng.randrange(1, 255) << 23) | rng.getrandbits(23)


def near(rng, bits, spread):
    """An operand whose exponent lies close to that of bits."""
    exp = (bits >> 23) & 0xFF
    new_exp = min(254, max(0, exp + rng.randrange(-spread, spread + 1)))
    return (rng.getrandbits(1) << 31) | (new_exp << 23) | rng.getrandbits(23)


def binary_operands(rng, count):
    pairs = []
    for _ in range(count):
        kind = rng.randrange(10)
        a = random_operand(rng)
        if kind < 4:
            b = random_operand(rng)
        elif kind < 7:
            b = near(rng, a, 26)
        elif kind == 7:
            b = a ^ 0x80000000 if rng.getrandbits(1) else a
        elif kind == 8:
            b = (a ^ 0x80000000) + rng.choice([-2, -1, 1, 2])
            b &= 0xFFFFFFFF
        else:
            # exponents that sum near the subnormal range
            ea = rng.randrange(1, 127)
            eb = max(1, min(254, 254 - 124 - ea + rng.randrange(-30, 6)))
            a = (rng.getrandbits(1) << 31) | (ea << 23) | rng.getrandbits(23)
            b = (rng.getrandbits(1) << 31) | (eb << 23) | rng.getrandbits(23)
        pairs.append((a, b))
    return pairs


def tie_pairs_add(rng, count):
    """a + b where b sits exactly half an ulp of a away from a multiple of it."""
    pairs = []
    for _ in range(count):
        exp = rng.randrange(30, 220)
        a = (exp << 23) | rng.getrandbits(23)
        shift = rng.randrange(24, 26)
        b = ((exp - shift) << 23) | (rng.getrandbits(1) << 22 if shift == 25 else 0)
        pairs.append((a | (rng.getrandbits(1) << 31), b | (a & 0x80000000)))
    return pairs


def tie_pairs_mul(rng, count):
    """Products of exactly 25 significant bits with the last one set."""
    pairs = []
    while len(pairs) < count:
        wa = rng.randrange(2, 24)
        x = rng.getrandbits(wa) | (1 << (wa - 1)) | 1
        y = rng.getrandbits(26 - wa) | (1 << (25 - wa)) | 1
        if (x * y).bit_length() != 25:
            continue
        ea = rng.randrange(60, 190)
        eb = rng.randrange(60, 190)
        a = (ea << 23) | ((x << (24 - wa)) & 0x7FFFFF)
        b = (eb << 23) | ((y << (24 - (26 - wa))) & 0x7FFFFF)
        pairs.append((a | (rng.getrandbits(1) << 31), b | (rng.getrandbits(1) << 31)))
    return pairs


def write(path, lines):
    with open(path, "w", encoding="ascii") as handle:
        handle.write("\n".join(lines) + "\n")


def report(name, classes, required):
    missing = [item for item in required if classes.get(item, 0) == 0]
    summary = " ".join(f"{key}={value}" for key, value in sorted(classes.items()))
    print(f"{name}: {summary}")
    if missing:
        sys.exit(f"{name}: no vector of class {', '.join(missing)}")


ROUND_CLASSES = ["exact", "tie_even", "tie_odd", "inexact", "subnormal", "zero", "overflow"]


def gen_binary(name, outdir, rng, count):
    pairs = binary_operands(rng, count)
    pairs += (tie_pairs_add if name == "add" else tie_pairs_mul)(rng, count // 10)
    specials = [0, 0x80000000, 0x7F800000, 0xFF800000, 0x7FC00000, 0x7F800001, 0x00000001,
                0x80000001, 0x007FFFFF, 0x00800000, 0x7F7FFFFF, 0xFF7FFFFF, 0x3F800000]
    pairs += [(a, b) for a in specials for b in specials]
    lines = []
    classes = {}
    for a, b in pairs:
        sub = rng.getrandbits(1) if name == "add" else 0
        if name == "add":
            result = bits32(sf.f32_sub(f32(a), f32(b)) if sub else sf.f32_add(f32(a), f32(b)))
        else:
            result = bits32(sf.f32_mul(f32(a), f32(b)))
        result = canon32(result)
        if is_nan32(a) or is_nan32(b) or is_nan32(result):
            key = "nan"
        elif (a & 0x7FFFFFFF) == 0x7F800000 or (b & 0x7FFFFFFF) == 0x7F800000:
            key = "infinity"
        else:
            x, y = exact32(a), exact32(b)
            exact = (x - y if sub else x + y) if name == "add" else x * y
            key = round_class(exact, result)
        for part in key.split("+"):
            classes[part] = classes.get(part, 0) + 1
        lines.append(f"{a:08x} {b:08x} {sub:x} {result:08x}")
    report(name, classes, ROUND_CLASSES + ["nan", "infinity"])
    write(outdir / f"{name}.hex", lines)


def gen_recip(outdir, rng, count):
    xs = [0, 0x80000000, 0x7F800000, 0xFF800000, 0x7FC00000, 0xFFC00001, 0x7F800001,
          0x3F800000, 0xBF800000, 0x7F7FFFFF, 0x7F000000, 0x7E800000, 0x7E800001, 0x7EFFFFFF,
          0x00000001, 0x80000001, 0x007FFFFF, 0x00400000, 0x00200000, 0x00200001, 0x00800000]
    for _ in range(count):
        kind = rng.randrange(6)
        sign = rng.getrandbits(1) << 31
        if kind == 0:
            xs.append(random_operand(rng))
        elif kind == 1:
            xs.append(sign | (rng.randrange(252, 255) << 23) | rng.getrandbits(23))
        elif kind == 2:
            xs.append(sign | rng.randrange(1, 1 << 23))
        elif kind == 3:
            xs.append(sign | (rng.randrange(1, 255) << 23) | rng.choice(
                [1, 2, 0x7FFFFF, 0x7FFFFE, 0x400000, rng.getrandbits(4)]))
        else:
            xs.append(sign | (rng.randrange(1, 255) << 23) | rng.getrandbits(23))
    one = f32(0x3F800000)
    lines = []
    classes = {}
    for x in xs:
        result = canon32(bits32(sf.f32_div(one, f32(x))))
        if is_nan32(x):
            key = "nan"
        elif (x & 0x7FFFFFFF) in (0, 0x7F800000):
            key = "special"
        else:
            key = round_class(1 / exact32(x), result)
        for part in key.split("+"):
            classes[part] = classes.get(part, 0) + 1
        lines.append(f"{x:08x} {result:08x}")
    report("recip", classes, ["exact", "inexact", "subnormal", "overflow", "nan", "special"])
    write(outdir / "recip.hex", lines)


def f128_pow2(exp):
    """2^exp as binary128, exact for the exponents used here."""
    return sf.Float128.from_bytes(((exp + 16383) << 112).to_bytes(16, "big"))


def gen_i2f(outdir, rng, count):
    for width, scale in I2F_VARIANTS:
        values = [0, 1, -1, (1 << (width - 1)) - 1, -(1 << (width - 1)), 1 << (width - 2)]
        for _ in range(count // len(I2F_VARIANTS)):
            kind = rng.randrange(4)
            if kind == 0:
                value = rng.randrange(-(1 << (width - 1)), 1 << (width - 1))
            elif kind == 1:
                bits = rng.randrange(1, width)
                value = rng.randrange(-(1 << bits), 1 << bits)
            elif kind == 2 and width > 26:
                # ties at 25 significant bits and beyond
                bits = rng.randrange(25, width)
                value = ((rng.getrandbits(24) | (1 << 23)) << (bits - 24)) | (1 << (bits - 25))
                value = value if value < (1 << (width - 1)) else value >> 1
                value = -value if rng.getrandbits(1) else value
            else:
                value = rng.randrange(-(1 << 24), 1 << 24) << rng.randrange(0, max(1, width - 24))
            values.append(max(-(1 << (width - 1)), min((1 << (width - 1)) - 1, value)))
        lines = []
        classes = {}
        for value in values:
            wide = sf.f128_mul(sf.i64_to_f128(sf.Int64.from_int(value)), f128_pow2(scale))
            result = bits32(sf.f128_to_f32(wide))
            key = round_class(Fraction(value) * Fraction(2) ** scale, result) if value else "zero"
            for part in key.split("+"):
                classes[part] = classes.get(part, 0) + 1
            lines.append(f"{value & ((1 << 64) - 1):016x} {result:08x}")
        need = ["exact", "zero"]
        if width > 25:
            need += ["tie_even", "tie_odd", "inexact"]
        if scale < -150:
            need += ["subnormal"]
        if scale > 110:
            need += ["overflow"]
        report(f"i2f_{width}_{scale}", classes, need)
        write(outdir / f"i2f_{width}_{'m' if scale < 0 else ''}{abs(scale)}.hex", lines)


def gen_fixed(outdir, rng, count):
    for int_bits, frac_bits in FIXED_VARIANTS:
        width = int_bits + frac_bits
        xs = [0, 0x80000000, 0x7F800000, 0xFF800000, 0x7FC00000, 0x7F800001, 0x00000001]
        for _ in range(count // len(FIXED_VARIANTS)):
            kind = rng.randrange(5)
            sign = rng.getrandbits(1) << 31
            if kind == 0:
                xs.append(random_operand(rng))
            elif kind == 1:
                # around the range limits
                exp = 127 + int_bits - 1 + rng.randrange(-2, 2)
                xs.append(sign | (exp << 23) | rng.choice([0, 1, 0x7FFFFF, rng.getrandbits(23)]))
            elif kind == 2:
                # ties: a set bit half a step below the last fraction bit
                exp = 127 + rng.randrange(-frac_bits - 1, max(0, min(int_bits - 1, 23 - frac_bits)))
                lsb = exp - 127 + frac_bits
                frac = rng.getrandbits(23) & ~((1 << max(0, 23 - lsb)) - 1)
                if 0 <= 22 - lsb < 23:
                    frac |= 1 << (22 - lsb)
                xs.append(sign | (exp << 23) | (frac & 0x7FFFFF))
            else:
                exp = 127 + rng.randrange(-frac_bits - 4, int_bits + 1)
                xs.append(sign | (max(0, exp) << 23) | rng.getrandbits(23))
        lines = []
        classes = {}
        for x in xs:
            nan = is_nan32(x)
            over = 0
            fixed = 0
            if nan:
                key = "nan"
            elif (x & 0x7FFFFFFF) == 0x7F800000:
                over = 1
                key = "range"
            else:
                wide = sf.f128_mul(f32(x).to_f128(), f128_pow2(frac_bits))
                value = exact32(x) * (1 << frac_bits)
                rounded = None
                if abs(value) <= (1 << 63):
                    rounded = sf.f128_to_i64(wide, sf.RoundingMode.NEAR_EVEN, False).to_int()
                if (rounded is None or abs(rounded - value) > Fraction(1, 2)
                        or not -(1 << (width - 1)) <= rounded < (1 << (width - 1))):
                    over = 1
                    key = "range"
                else:
                    fixed = rounded
                    diff = value - rounded
                    if abs(diff) == Fraction(1, 2):
                        key = "tie_odd" if abs(rounded) > abs(value) else "tie_even"
                    else:
                        key = "exact" if diff == 0 else "inexact"

            if over:
                fixed = -(1 << (width - 1)) if x >> 31 else (1 << (width - 1)) - 1
            classes[key] = classes.get(key, 0) + 1
            lines.append(f"{x:08x} {fixed & ((1 << 64) - 1):016x} {over:x} {int(nan):x}")
        report(f"fixed_{int_bits}_{frac_bits}", classes,
               ["exact", "tie_even", "tie_odd", "inexact", "range", "nan"])
        write(outdir / f"fixed_{int_bits}_{frac_bits}.hex", lines)


def gen_f16(outdir, rng, count):
    lines = []
    for value in range(1 << 16):
        result = bits32(sf.f16_to_f32(f16(value)))
        nan = (value & 0x7C00) == 0x7C00 and (value & 0x3FF) != 0
        lines.append(f"{value:04x} {CANONICAL_NAN if nan else result:08x}")
    write(outdir / "f16_to_f32.hex", lines)
    xs = [0, 0x80000000, 0x7F800000, 0xFF800000, 0x7FC00000, 0x7F800001, 0x477FE000, 0x477FF000,
          0x477FEFFF, 0x38800000, 0x33800000, 0x33800001, 0x33000000, 0x33000001, 0x00000001]
    for _ in range(count):
        kind = rng.randrange(4)
        sign = rng.getrandbits(1) << 31
        if kind == 0:
            xs.append(random_operand(rng))
        elif kind == 1:
            xs.append(sign | (rng.randrange(100, 145) << 23) | rng.getrandbits(23))
        elif kind == 2:
            # ties: bit 12 set and the bits below clear
            frac = (rng.getrandbits(10) << 13) | (1 << 12)
            xs.append(sign | (rng.randrange(100, 143) << 23) | frac)
        else:
            xs.append(sign | (rng.randrange(100, 145) << 23) | (rng.getrandbits(10) << 13))
    lines = []
    classes = {}
    for x in xs:
        result = bits16(sf.f32_to_f16(f32(x)))
        if is_nan32(x):
            key = "nan"
        elif (x & 0x7FFFFFFF) == 0x7F800000:
            key = "infinity"
        else:
            key = round_class16(exact32(x), result)
        for part in key.split("+"):
            classes[part] = classes.get(part, 0) + 1
        lines.append(f"{x:08x} {CANONICAL_NAN16 if is_nan32(x) else result:04x}")
    report("f32_to_f16", classes, ROUND_CLASSES + ["nan", "infinity"])
    write(outdir / "f32_to_f16.hex", lines)
    print(f"f16_to_f32: all {1 << 16} inputs")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("unit", choices=["recip", "add", "mul", "i2f", "fixed", "f16", "all"])
    parser.add_argument("outdir", type=Path)
    parser.add_argument("--count", type=int, default=20000)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    args.outdir.mkdir(parents=True, exist_ok=True)
    sf.set_rounding_mode(sf.RoundingMode.NEAR_EVEN)
    units = ["recip", "add", "mul", "i2f", "fixed", "f16"] if args.unit == "all" else [args.unit]
    for unit in units:
        rng = random.Random(f"{unit}:{args.seed}")
        if unit == "recip":
            gen_recip(args.outdir, rng, args.count)
        elif unit in ("add", "mul"):
            gen_binary(unit, args.outdir, rng, args.count)
        elif unit == "i2f":
            gen_i2f(args.outdir, rng, args.count)
        elif unit == "fixed":
            gen_fixed(args.outdir, rng, args.count)
        else:
            gen_f16(args.outdir, rng, args.count)


if __name__ == "__main__":
    main()
