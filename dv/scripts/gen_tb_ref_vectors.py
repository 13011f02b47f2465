#!/usr/bin/env python3
"""Write binary32 vectors for the reference model's self-test, with expected values from softfloatpy."""

import argparse
import random
from fractions import Fraction
import math
import struct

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
    parser.add_argument("--clip-count", type=int, default=3000)
    parser.add_argument("--blend-count", type=int, default=4000)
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
    for _ in range(args.clip_count):
        lines.append(clip_vector(rng))
    for turn in range(3):
        lines.append(clip_line(CORNER_SLIVER[turn:] + CORNER_SLIVER[:turn], (0, 0, 1, 1, 0, ONE)))
    for _ in range(args.clip_count // 4):
        lines.append(cut_vector(rng))
    for _ in range(args.clip_count // 4):
        lines.append(proj_vector(rng))
    for _ in range(args.blend_count):
        lines.append(blend_vector(rng, src))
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


# clipper

ONE = 0x3F800000
MAX_POLYGON = 9
FIX_MIN = -16384 * 256
FIX_MAX = 16384 * 256 - 1


def add(a, b):
    return canon32(b32(sf.f32_add(f32(a), f32(b))))


def sub(a, b):
    return canon32(b32(sf.f32_sub(f32(a), f32(b))))


def mul(a, b):
    return canon32(b32(sf.f32_mul(f32(a), f32(b))))


def recip(a):
    return canon32(b32(sf.f32_div(f32(ONE), f32(a))))


def guard(size):
    g = 14
    while g > 0 and size * 2 ** g > 16384:
        g -= 1
    return g


def plane_distance(v, plane, gx, gy):
    x, y, z, w = v[0], v[1], v[2], v[3]
    if plane == 0:
        return z
    if plane == 1:
        return sub(w, z)
    scale = (127 + (gx if plane < 4 else gy)) << 23
    bound = mul(scale, w)
    coordinate = x if plane < 4 else y
    return add(bound, coordinate) if plane % 2 == 0 else sub(bound, coordinate)


def is_inside(d):
    return (d & 0x7FFFFFFF) == 0 or (d >> 31 == 0 and not is_nan32(d))


def crossing(inner, outer, d_in, d_out):
    huge = d_in & 0x7F000000 == 0x7F000000 or d_out & 0x7F000000 == 0x7F000000
    if not huge and d_out & 0x7FFFFFFF < d_in & 0x7FFFFFFF:
        inner, outer, d_in, d_out = outer, inner, d_out, d_in
    t = mul(d_in, recip(sub(d_in, d_out)))
    return tuple(add(i, mul(t, sub(o, i))) for i, o in zip(inner, outer))


def project(v, view):
    vx, vy, vw, vh, near, far = view
    hw = b32(sf.f32_div(sf.ui32_to_f32(sf.UInt32.from_int(vw)), f32(0x40000000)))
    hh = b32(sf.f32_div(sf.ui32_to_f32(sf.UInt32.from_int(vh)), f32(0x40000000)))
    cx = add(b32(sf.ui32_to_f32(sf.UInt32.from_int(vx))), hw)
    cy = add(b32(sf.ui32_to_f32(sf.UInt32.from_int(vy))), hh)
    rw = recip(v[3])
    xw = add(mul(mul(v[0], rw), hw), cx)
    yw = add(mul(mul(v[1], rw), hh), cy)
    zw = add(mul(mul(v[2], rw), sub(far, near)), near)
    sx = min(max(snap16_8(xw), FIX_MIN), FIX_MAX)
    sy = min(max(snap16_8(yw), FIX_MIN), FIX_MAX)
    return (sx, sy, zw, rw, v[4], v[5])


def doubled_area(a, b, c):
    return (b[0] - a[0]) * (c[1] - a[1]) - (c[0] - a[0]) * (b[1] - a[1])


def sign_of(value):
    return (value > 0) - (value < 0)


def separated(first, second, s):
    """Two triangles of the polygon's sign whose interiors do not meet."""
    for u, v in ((first, second), (second, first)):
        for e in range(3):
            a, b = u[e], u[(e + 1) % 3]
            if all(s * doubled_area(a, b, p) <= 0 for p in v):
                return True
    return False


def split_polygon(points):
    """Facing and sub-triangles of a snapped polygon: (sent, sign, ears failed, triangles)."""
    n = len(points)
    if n < 3:
        return 0, 0, 0, []
    total = sum(points[i][0] * points[(i + 1) % n][1] - points[(i + 1) % n][0] * points[i][1]
                for i in range(n))
    if total == 0:
        return 0, 0, 0, []
    s = sign_of(total)
    for k in range(n):
        fan = [(points[k], points[(k + j) % n], points[(k + j + 1) % n]) for j in range(1, n - 1)]
        if any(s * doubled_area(*tri) < 0 for tri in fan):
            continue
        solid = [tri for tri in fan if doubled_area(*tri) != 0]
        if all(separated(solid[i], solid[j], s)
               for i in range(len(solid)) for j in range(i + 1, len(solid))):
            return 1, s, 0, solid
    left = list(points)
    triangles = []
    while len(left) > 3:
        m = len(left)
        chosen = None
        for i in range(m):
            a, b, c = left[i - 1], left[i], left[(i + 1) % m]
            if s * doubled_area(a, b, c) <= 0:
                continue
            others = [left[r] for r in range(m) if r not in (i, (i - 1) % m, (i + 1) % m)]
            if any(s * doubled_area(a, b, p) >= 0 and s * doubled_area(b, c, p) >= 0 and
                   s * doubled_area(c, a, p) >= 0 for p in others):
                continue
            if not all(separated((a, b, c), sent, s) for sent in triangles):
                continue
            chosen = i
            break
        if chosen is None:
            return 1, s, 1, triangles
        triangles.append((left[chosen - 1], left[chosen], left[(chosen + 1) % m]))
        del left[chosen]
    last = tuple(left)
    if s * doubled_area(*last) > 0 and all(separated(last, sent, s) for sent in triangles):
        triangles.append(last)
    return 1, s, 0, triangles


def clip_triangle(vertices, view):
    gx, gy = guard(view[2]), guard(view[3])
    polygon = [tuple(v) + bary for v, bary in zip(vertices, [(0, 0), (ONE, 0), (0, ONE)])]
    for plane in range(6):
        if not polygon:
            break
        d = [plane_distance(v, plane, gx, gy) for v in polygon]
        keep = [is_inside(x) for x in d]
        if all(keep):
            continue
        result = []
        for i in range(len(polygon)):
            j = (i + 1) % len(polygon)
            if keep[i]:
                result.append(polygon[i])
            if keep[i] and not keep[j]:
                result.append(crossing(polygon[i], polygon[j], d[i], d[j]))
            elif keep[j] and not keep[i]:
                result.append(crossing(polygon[j], polygon[i], d[j], d[i]))
        if len(result) > MAX_POLYGON:
            return 0, 0, 0, []
        polygon = result
    if not polygon:
        return 0, 0, 0, []
    for v in polygon:
        exponent = (v[3] >> 23) & 0xFF
        if v[3] >> 31 or exponent in (0, 0xFF):
            return 0, 0, 0, []
        if any((c & 0x7F800000) == 0x7F800000 for c in v[:3]):
            return 0, 0, 0, []
    snapped = []
    for v in polygon:
        p = project(v, view)
        if snapped and snapped[-1][:2] == p[:2]:
            continue
        snapped.append(p)
    if len(snapped) > 1 and snapped[-1][:2] == snapped[0][:2]:
        snapped.pop()
    return split_polygon(snapped)


def clip_component(rng, w):
    """A clip-space coordinate near the interesting planes of a vertex with this w."""
    wv = float(abs(sf_value(w))) or 1.0
    choice = rng.randrange(8)
    if choice in (0, 6, 7):
        value = rng.uniform(-2, 2) * wv
    elif choice == 1:
        value = rng.uniform(-40000, 40000) * wv
    elif choice == 2:
        value = rng.choice([-1, 1]) * wv * rng.choice([1, 2, 4, 2 ** 7, 2 ** 14])
    elif choice == 3:
        value = rng.uniform(-1e6, 1e6)
    else:
        value = rng.uniform(-3, 3)
    return float_bits(value)


def sf_value(bits):
    if (bits & 0x7F800000) == 0x7F800000:
        return 0.0
    return float(exact32(bits))


def float_bits(value):
    return int.from_bytes(struct.pack(">f", value), "big")


def clip_w(rng):
    choice = rng.randrange(12)
    if choice == 0:
        return rng.choice([0, 0x80000000, 0x00000001, 0x80000010])
    if choice < 2:
        return float_bits(-rng.uniform(0.01, 50))
    if choice == 3:
        return float_bits(rng.uniform(1e-6, 1e-3))
    return float_bits(rng.uniform(0.05, 100))


def clip_vector(rng):
    vw = rng.choice([1, 7, 100, 640, 1920, 4096, 8192, rng.randrange(1, 8193)])
    vh = rng.choice([1, 9, 100, 480, 1080, 4096, 8192, rng.randrange(1, 8193)])
    vx = rng.choice([0, 0, rng.randrange(0, 8192)])
    vy = rng.choice([0, 0, rng.randrange(0, 8192)])
    near = rng.choice([0, 0, rng.randrange(0, ONE + 1)])
    far = rng.choice([ONE, ONE, rng.randrange(0, ONE + 1)])
    view = (vx, vy, vw, vh, near, far)
    vertices = []
    for _ in range(3):
        w = clip_w(rng)
        z = rng.choice([clip_component(rng, w), float_bits(rng.uniform(-0.3, 1.2) * abs(sf_value(w))),
                        float_bits(rng.uniform(0, 1) * abs(sf_value(w))), w, 0])
        vertices.append((clip_component(rng, w), clip_component(rng, w), z, w))
    if rng.randrange(8) == 0:
        vertices[0] = (vertices[0][0], vertices[0][1], vertices[0][2], 0)
    if rng.randrange(4) == 0:
        # a large triangle around the view, cut by the guard band on every side
        scale = rng.uniform(1.0, 4.0) * 2 ** max(guard(vw), guard(vh))
        angle = rng.uniform(0, 2 * math.pi)
        vertices = []
        for k in range(3):
            w = rng.uniform(0.1, 10) if rng.randrange(5) else -rng.uniform(0.1, 2)
            a = angle + (2 * math.pi * k / 3) * (1 if rng.randrange(2) else -1)
            vertices.append((float_bits(scale * abs(w) * math.cos(a)),
                             float_bits(scale * abs(w) * math.sin(a)),
                             float_bits(rng.uniform(-0.2, 1.1) * abs(w)), float_bits(w)))
    shape = rng.randrange(16)
    if shape == 0:
        # a vertex exactly at w = 0 in any position, the others behind the eye
        zero = rng.choice([0, 0x80000000])
        vertices = [(clip_component(rng, ONE), clip_component(rng, ONE),
                     rng.choice([0, clip_component(rng, ONE)]), zero)]
        for _ in range(2):
            w = float_bits(-rng.uniform(0.0001, 5))
            vertices.append((clip_component(rng, w), clip_component(rng, w),
                             float_bits(rng.uniform(-1.2, 0.3) * abs(sf_value(w))), w))
        turn = rng.randrange(3)
        vertices = vertices[turn:] + vertices[:turn]
    elif shape == 1:
        # components near the binary32 range, whose cuts can overflow to infinities
        vertices = []
        for _ in range(3):
            w = clip_w(rng)
            huge = [float_bits(rng.choice([-1, 1]) * rng.uniform(1e37, 3.4e38)) for _ in range(3)]
            vertices.append((rng.choice([huge[0], clip_component(rng, w)]),
                             rng.choice([huge[1], clip_component(rng, w)]),
                             rng.choice([huge[2], clip_component(rng, w), 0]), w))
    elif shape == 2:
        # an edge across the near plane whose cut overflows to x or y = +-infinity, so that the
        # next guard-band plane leaves a NaN on its cut
        g = min(guard(vw), guard(vh))
        w = float_bits(rng.uniform(1.5e38, 2e38) / 2 ** g)
        big = [float_bits(rng.uniform(0.5, 0.7) * sf_value(w) * 2 ** g),
               float_bits(rng.uniform(3e38, 3.4e38))]
        sign = rng.choice([0, 0x80000000])
        inner = [big[0] ^ sign ^ 0x80000000, float_bits(rng.uniform(-1e37, 1e37)),
                 float_bits(rng.uniform(0.1, 0.9) * sf_value(w)), w]
        outer = [big[1] ^ sign, float_bits(rng.uniform(-1e37, 1e37)),
                 float_bits(-rng.uniform(0.1, 0.9) * sf_value(w)), w]
        if rng.randrange(2):
            inner[0], inner[1] = inner[1], inner[0]
            outer[0], outer[1] = outer[1], outer[0]
        third = clip_w(rng)
        vertices = [tuple(inner), tuple(outer),
                    (clip_component(rng, third), clip_component(rng, third),
                     float_bits(rng.uniform(0, 1) * abs(sf_value(third))), third)]
        turn = rng.randrange(3)
        vertices = vertices[turn:] + vertices[:turn]
    return clip_line(vertices, view)


# A sliver through three corners of the guard band on a 1 x 1 viewport, cut to 8 vertices.
CORNER_SLIVER = [(0x47b9faba, 0x47ba1a03, 0x4016b605, 0x40b9da92),
                (0x46027eb5, 0xc60631d5, 0xb2d2f5ce, 0x3f0631d4),
                (0xc73189d5, 0xc73189ce, 0x403189cc, 0x403189c6)]


def clip_line(vertices, view):
    vx, vy, vw, vh, near, far = view
    sent, s, ears, triangles = clip_triangle(vertices, view)
    fields = ["clip", f"{vx:x}", f"{vy:x}", f"{vw:x}", f"{vh:x}", f"{near:08x}", f"{far:08x}"]
    for v in vertices:
        fields += [f"{c:08x}" for c in v]
    fields += [str(sent), str(s), str(ears), str(len(triangles))]
    for tri in triangles:
        for p in tri:
            fields += [str(p[0]), str(p[1])] + [f"{c:08x}" for c in p[2:]]
    return " ".join(fields)


def proj_vector(rng):
    """A triangle that needs no clipping, projected and snapped, on viewports that reach
    past 8192 so that some of it is clamped to the guard band."""
    vw = rng.choice([1, 100, 4096, 8192, rng.randrange(1, 16384)])
    vh = rng.choice([1, 100, 4096, 8192, rng.randrange(1, 16384)])
    vx = rng.choice([0, rng.randrange(0, 16384), 16383 - rng.randrange(0, 64)])
    vy = rng.choice([0, rng.randrange(0, 16384), 16383 - rng.randrange(0, 64)])
    near = rng.choice([0, rng.randrange(0, ONE + 1)])
    far = rng.choice([ONE, rng.randrange(0, ONE + 1)])
    view = (vx, vy, vw, vh, near, far)
    gx, gy = guard(vw), guard(vh)
    vertices = []
    for _ in range(3):
        w = rng.uniform(0.01, 100)
        x = rng.choice([rng.uniform(-1, 1), rng.choice([-1, 1])]) * 2 ** gx * w
        y = rng.choice([rng.uniform(-1, 1), rng.choice([-1, 1])]) * 2 ** gy * w
        vertices.append((float_bits(x), float_bits(y), float_bits(rng.uniform(0, 1) * w),
                         float_bits(w)))
    clamped = 0
    projected = []
    for v, bary in zip(vertices, [(0, 0), (ONE, 0), (0, ONE)]):
        p = project(tuple(v) + bary, view)
        rw = recip(v[3])
        hw = b32(sf.f32_div(sf.ui32_to_f32(sf.UInt32.from_int(vw)), f32(0x40000000)))
        hh = b32(sf.f32_div(sf.ui32_to_f32(sf.UInt32.from_int(vh)), f32(0x40000000)))
        xw = add(mul(mul(v[0], rw), hw), add(b32(sf.ui32_to_f32(sf.UInt32.from_int(vx))), hw))
        yw = add(mul(mul(v[1], rw), hh), add(b32(sf.ui32_to_f32(sf.UInt32.from_int(vy))), hh))
        if (snap16_8(xw), snap16_8(yw)) != p[:2]:
            clamped = 1
        projected.append(p)
    fields = ["proj", f"{vx:x}", f"{vy:x}", f"{vw:x}", f"{vh:x}", f"{near:08x}", f"{far:08x}"]
    for v in vertices:
        fields += [f"{c:08x}" for c in v]
    fields.append(str(clamped))
    for p in projected:
        fields += [str(p[0]), str(p[1])] + [f"{c:08x}" for c in p[2:]]
    return " ".join(fields)


def cut_vector(rng):
    """A snapped polygon, often non-convex, through the fan and ear rules alone."""
    n = rng.randrange(3, 10)
    spread = rng.choice([4, 16, 300, 100000])
    points = []
    for _ in range(n):
        p = (rng.randrange(-spread, spread), rng.randrange(-spread, spread), 0, 0, 0, 0)
        if points and points[-1][:2] == p[:2]:
            continue
        points.append(p)
    while len(points) > 1 and points[-1][:2] == points[0][:2]:
        points.pop()
    sent, s, ears, triangles = split_polygon(points)
    fields = ["cut", str(len(points))]
    for p in points:
        fields += [str(p[0]), str(p[1])]
    fields += [str(sent), str(s), str(ears), str(len(triangles))]
    for tri in triangles:
        for p in tri:
            fields += [str(p[0]), str(p[1])]
    return " ".join(fields)


# blending

WIDTHS = {0: (8, 8, 8, 8), 1: (5, 6, 5, 0), 2: (10, 10, 10, 2), 3: (16, 16, 16, 16)}
LSBS = {0: (0, 8, 16, 24), 1: (0, 5, 11, 0), 2: (0, 10, 20, 30), 3: (0, 16, 32, 48)}
DITHER = [0, 8, 2, 10, 12, 4, 14, 6, 3, 11, 1, 9, 15, 7, 13, 5]


def exact_value32(bits):
    """Exact value of a binary32 pattern, infinities as +-2 (beyond every clamp)."""
    if (bits & 0x7F800000) == 0x7F800000:
        return Fraction(-2) if bits >> 31 else Fraction(2)
    return exact32(bits)


def to_channel(value, maximum, dither):
    """round(clamp(x, 0, 1) * M), or the dithered floor; value None is NaN."""
    if value is None:
        return 0
    value = min(max(value, 0), 1)
    if dither < 0:
        return floor_half(value * maximum)
    return math.floor(value * maximum + Fraction(2 * dither + 1, 32))


def value32(bits):
    return None if is_nan32(bits) else exact_value32(bits)


def h2f(h):
    return canon32(b32(sf.f16_to_f32(f16(h))))


def f2h(bits):
    return canon16(b16(sf.f32_to_f16(f32(bits))))


def f32_of_fraction(value):
    """A positive normal rational rounded once to binary32, for u / M."""
    if value == 0:
        return 0
    exponent = 0
    while Fraction(2) ** exponent > value:
        exponent -= 1
    while Fraction(2) ** (exponent + 1) <= value:
        exponent += 1
    sig = rne(value / Fraction(2) ** (exponent - 23))
    if sig == 1 << 24:
        sig, exponent = 1 << 23, exponent + 1
    return ((exponent + 127) << 23) | (sig - (1 << 23))


def less(a, b):
    if is_nan32(a) or is_nan32(b):
        return False
    return sf.f32_lt(f32(a), f32(b))


def fmin(a, b):
    return b if less(b, a) else a


def fmax(a, b):
    return b if less(a, b) else a


def min16(a, b, maximum):
    if is_nan32(a) or is_nan32(b):
        return QNAN32
    if a == b:
        return a
    if (a & 0x7FFFFFFF) == 0 and (b & 0x7FFFFFFF) == 0:
        a_less = bool(a >> 31)
    else:
        a_less = less(a, b)
    return a if a_less != maximum else b


def factor_fixed(code, alpha, maximum, s, d, k, sa, da, ka):
    table = [0, maximum, s, maximum - s, d, maximum - d, sa, maximum - sa, da, maximum - da,
             k, maximum - k, ka, maximum - ka, maximum if alpha else min(sa, maximum - da)]
    return table[code]


def factor_float(code, alpha, s, d, k, sa, da, ka):
    if code == 14:
        return ONE if alpha else min16(sa, sub(ONE, da), False)
    table = [0, ONE, s, sub(ONE, s), d, sub(ONE, d), sa, sub(ONE, sa), da, sub(ONE, da),
             k, sub(ONE, k), ka, sub(ONE, ka)]
    return table[code]


def blend_basic(fmt, eqs, factors, constant, h, stored, dither):
    widths = WIDTHS[fmt]
    out = 0
    for c in range(4):
        width = widths[c]
        if width == 0:
            continue
        alpha = c == 3
        eq = eqs[1] if alpha else eqs[0]
        src_f, dst_f = (factors[2], factors[3]) if alpha else (factors[0], factors[1])
        if fmt == 3:
            s, d = h2f(h[c]), h2f((stored >> (16 * c)) & 0xFFFF)
            sa, da = h2f(h[3]), h2f(stored >> 48)
            fs = factor_float(src_f, alpha, s, d, constant[c], sa, da, constant[3])
            fd = factor_float(dst_f, alpha, s, d, constant[c], sa, da, constant[3])
            if eq == 0:
                r = add(mul(s, fs), mul(d, fd))
            elif eq == 1:
                r = sub(mul(s, fs), mul(d, fd))
            elif eq == 2:
                r = sub(mul(d, fd), mul(s, fs))
            else:
                r = min16(s, d, eq == 4)
            out |= f2h(r) << (16 * c)
            continue
        maximum = (1 << width) - 1
        s = unorm16(h[c], maximum)
        sa = unorm16(h[3], maximum)
        d = (stored >> LSBS[fmt][c]) & maximum
        k = to_channel(value32(constant[c]), maximum, -1)
        ka = to_channel(value32(constant[3]), maximum, -1)
        if widths[3] == 0:
            da = maximum
        else:
            alpha_max = (1 << widths[3]) - 1
            da = floor_half(Fraction(((stored >> LSBS[fmt][3]) & alpha_max) * maximum, alpha_max))
        fs = factor_fixed(src_f, alpha, maximum, s, d, k, sa, da, ka)
        fd = factor_fixed(dst_f, alpha, maximum, s, d, k, sa, da, ka)
        threshold = Fraction(1, 2) if dither < 0 else Fraction(2 * dither + 1, 32)
        if eq < 3:
            total = [s * fs + d * fd, s * fs - d * fd, d * fd - s * fs][eq]
            r = min(max(math.floor(Fraction(total, maximum) + threshold), 0), maximum)
        else:
            r = max(s, d) if eq == 4 else min(s, d)
        out |= r << LSBS[fmt][c]
    return out


def clamp_unit(bits):
    if is_nan32(bits) or bits >> 31:
        return 0
    return ONE if less(ONE, bits) else bits


def le(a, b):
    return not is_nan32(a) and not is_nan32(b) and not less(b, a)


def sqrt32(a):
    return canon32(b32(sf.f32_sqrt(f32(a))))


def per_channel(eq, cs, cd):
    two, half, quarter = 0x40000000, 0x3F000000, 0x3E800000
    if eq == 5:
        return mul(cs, cd)
    if eq == 6:
        return sub(add(cs, cd), mul(cs, cd))
    if eq in (7, 12):
        pivot = cd if eq == 7 else cs
        if le(pivot, half):
            return mul(mul(two, cs), cd)
        return sub(ONE, mul(mul(two, sub(ONE, cs)), sub(ONE, cd)))
    if eq == 8:
        return fmin(cs, cd)
    if eq == 9:
        return fmax(cs, cd)
    if eq == 10:
        if le(cd, 0):
            return 0
        if not less(cs, ONE):
            return ONE
        return fmin(ONE, mul(cd, recip(sub(ONE, cs))))
    if eq == 11:
        if not less(cd, ONE):
            return ONE
        if le(cs, 0):
            return 0
        return sub(ONE, fmin(ONE, mul(sub(ONE, cd), recip(cs))))
    if eq == 13:
        if le(cs, half):
            return sub(cd, mul(mul(sub(ONE, mul(two, cs)), cd), sub(ONE, cd)))
        if le(cd, quarter):
            poly = add(mul(sub(mul(0x41800000, cd), 0x41400000), cd), 0x40400000)
            return add(cd, mul(mul(sub(mul(two, cs), ONE), cd), poly))
        return add(cd, mul(sub(mul(two, cs), ONE), sub(sqrt32(cd), cd)))
    if eq == 14:
        return sub(cd, cs) & 0x7FFFFFFF
    return sub(add(cs, cd), mul(mul(two, cs), cd))


def lum(c):
    return add(add(mul(0x3E99999A, c[0]), mul(0x3F170A3D, c[1])), mul(0x3DE147AE, c[2]))


def clip_color(c):
    l, lo, hi = lum(c), fmin(fmin(c[0], c[1]), c[2]), fmax(fmax(c[0], c[1]), c[2])
    c = list(c)
    if less(lo, 0):
        c = [add(l, mul(mul(sub(x, l), l), recip(sub(l, lo)))) for x in c]
    if less(ONE, hi):
        c = [add(l, mul(mul(sub(x, l), sub(ONE, l)), recip(sub(hi, l)))) for x in c]
    return c


def set_lum(c, cl):
    delta = sub(lum(cl), lum(c))
    return clip_color([add(x, delta) for x in c])


def set_lum_sat(c, cs, cl):
    lo = fmin(fmin(c[0], c[1]), c[2])
    spread = sub(fmax(fmax(c[0], c[1]), c[2]), lo)
    target = sub(fmax(fmax(cs[0], cs[1]), cs[2]), fmin(fmin(cs[0], cs[1]), cs[2]))
    if less(0, spread):
        c = [mul(mul(sub(x, lo), target), recip(spread)) for x in c]
    else:
        c = [0, 0, 0]
    return set_lum(c, cl)


def blend_advanced(fmt, eq, h, stored, dither):
    widths = WIDTHS[fmt]
    src = [clamp_unit(h2f(x)) for x in h]
    dst = []
    for c in range(4):
        if fmt == 3:
            dst.append(clamp_unit(h2f((stored >> (16 * c)) & 0xFFFF)))
        elif widths[c] == 0:
            dst.append(ONE)
        else:
            maximum = (1 << widths[c]) - 1
            dst.append(f32_of_fraction(Fraction((stored >> LSBS[fmt][c]) & maximum, maximum)))
    cs = [mul(src[c], recip(src[3])) if less(0, src[3]) else 0 for c in range(3)]
    cd = [mul(dst[c], recip(dst[3])) if less(0, dst[3]) else 0 for c in range(3)]
    p0 = mul(src[3], dst[3])
    p1 = mul(src[3], sub(ONE, dst[3]))
    p2 = mul(dst[3], sub(ONE, src[3]))
    if eq == 16:
        f = set_lum_sat(cs, cd, cd)
    elif eq == 17:
        f = set_lum_sat(cd, cs, cd)
    elif eq == 18:
        f = set_lum(cs, cd)
    elif eq == 19:
        f = set_lum(cd, cs)
    else:
        f = [per_channel(eq, cs[c], cd[c]) for c in range(3)]
    result = [add(add(mul(f[c], p0), mul(cs[c], p1)), mul(cd[c], p2)) for c in range(3)]
    result.append(add(add(p0, p1), p2))
    out = 0
    for c in range(4):
        if widths[c] == 0:
            continue
        if fmt == 3:
            out |= f2h(result[c]) << (16 * c)
        else:
            maximum = (1 << widths[c]) - 1
            out |= to_channel(value32(result[c]), maximum, dither) << LSBS[fmt][c]
    return out


def blend_vector(rng, src):
    fmt = rng.randrange(4)
    advanced = rng.randrange(3) == 0
    eqs = (rng.randrange(5, 20), 0) if advanced else (rng.randrange(5), rng.randrange(5))
    factors = tuple(rng.randrange(15) for _ in range(4))
    constant = [rng.choice([0, ONE, rng.randrange(0, ONE + 1), src.f32() & 0x7F7FFFFF,
                            rng.getrandbits(31) | 0x80000000 if rng.randrange(2) else 0x3F000000])
                for _ in range(4)]
    constant = [c if (c & 0x7F800000) != 0x7F800000 else 0x3F400000 for c in constant]

    def half():
        kind = rng.randrange(6)
        if kind == 0:
            return rng.getrandbits(16)
        if kind == 1:
            return rng.choice([0, 0x8000, 0x3C00, 0x3800, 0x7C00, 0xFC00, 0x7E00, 0x3BFF, 0x0001])
        return rng.randrange(0, 0x3C01)

    h = [half() for _ in range(4)]
    if fmt == 3:
        stored = sum(half() << (16 * c) for c in range(4))
    else:
        stored = rng.getrandbits(32) & (0xFFFF if fmt == 1 else 0xFFFFFFFF)
    dither = DITHER[rng.randrange(16)] if fmt == 1 and rng.randrange(2) else -1
    if advanced:
        expected = blend_advanced(fmt, eqs[0], h, stored, dither)
    else:
        expected = blend_basic(fmt, eqs, factors, constant, h, stored, dither)
    fields = ["blend", str(fmt), str(eqs[0]), str(eqs[1])] + [str(f) for f in factors]
    fields += [f"{c:08x}" for c in constant] + [f"{x:04x}" for x in h]
    fields += [f"{stored:016x}", str(dither), f"{expected:016x}"]
    return " ".join(fields)


if __name__ == "__main__":
    main()
