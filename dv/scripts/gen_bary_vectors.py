#!/usr/bin/env python3
"""Perspective-divide vectors: per pixel inv_w and two bary_w in, two barycentrics out."""
import random
import struct
import sys

import softfloatpy as sf


CANONICAL_NAN = 0x7fc00000


def f32(bits):
    return sf.Float32.from_bytes(bits.to_bytes(4, 'big'))


def bits(value):
    if value.is_nan():
        return CANONICAL_NAN
    return int.from_bytes(value.to_bytes(), 'big')


def interesting():
    pool = [0x3f800000, 0x00000000, 0x80000000, 0x7f800000, 0xff800000, 0x7fc00000, 0x00000001,
            0x007fffff, 0x00800000, 0x7f7fffff, 0x3f7fffff, 0x40000000, 0x3e800000]
    return random.choice(pool)


def operand(rng_kind):
    if rng_kind < 0.1:
        return interesting()
    if rng_kind < 0.3:
        return random.getrandbits(32)
    value = random.uniform(1e-3, 1e3) * random.choice([1, 1, 1, -1])
    return struct.unpack('<I', struct.pack('<f', value))[0]


def main():
    count = int(sys.argv[1])
    random.seed(int(sys.argv[2]))
    one = f32(0x3f800000)
    with open('bary_in.hex', 'w') as fin, open('bary_out.hex', 'w') as fout:
        for _ in range(count):
            words_in = []
            words_out = []
            for _pixel in range(4):
                inv_w = operand(random.random())
                numerators = [operand(random.random()), operand(random.random())]
                w = sf.f32_div(one, f32(inv_w))
                words_in += [inv_w] + numerators
                words_out += [bits(sf.f32_mul(f32(n), w)) for n in numerators]
            fin.write(' '.join(f'{x:08x}' for x in words_in) + '\n')
            fout.write(' '.join(f'{x:08x}' for x in words_out) + '\n')


if __name__ == '__main__':
    main()
