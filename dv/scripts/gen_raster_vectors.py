#!/usr/bin/env python3
"""Triangle setup and rasterizer vectors: tiles of triangles in, expected quads out.

The model follows the render numerics chapter (sample positions, fill rule,
plane arithmetic, depth and perspective interpolants) with exact integers.
"""
import argparse
import math
import random
import struct
from fractions import Fraction

import numpy as np
import softfloatpy as sf

GUARD = 1 << 22
SAMPLE_OFFSETS = [(-32, -96), (96, -32), (-96, 32), (32, 96)]
STATE_SETS = 8
MIN_NORMAL = Fraction(1, 1 << 126)
MAX_FINITE = Fraction((1 << 24) - 1, 1 << 23) * (1 << 127)


def f32_bits(value):
    return struct.unpack('<I', struct.pack('<f', value))[0]


def f32_value(bits):
    """Exact value of a binary32, None for NaN, +-inf as strings."""
    sign = -1 if bits >> 31 else 1
    exponent = (bits >> 23) & 0xff
    mantissa = bits & 0x7fffff
    if exponent == 0xff:
        return None if mantissa else ('inf' if sign > 0 else '-inf')
    if exponent == 0:
        return sign * Fraction(mantissa, 1 << 149)
    return sign * Fraction(mantissa | (1 << 23), 1 << 23) * Fraction(2) ** (exponent - 127)


def rnd(x):
    return math.floor(x + Fraction(1, 2))


def clamp(x, lo, hi):
    return max(lo, min(hi, x))


def to_f32(value, scale_exp):
    """value * 2^scale_exp rounded to binary32 (RNE); value is an integer."""
    if value == 0:
        return 0
    sign = 1 if value < 0 else 0
    a = abs(value)
    n = a.bit_length()
    if n > 24:
        shift = n - 24
        m = a >> shift
        rem = a - (m << shift)
        half = 1 << (shift - 1)
        if rem > half or (rem == half and (m & 1)):
            m += 1
        if m == 1 << 24:
            m >>= 1
            n += 1
    else:
        m = a << (24 - n)
    biased = n - 1 + scale_exp + 127
    assert 0 < biased < 255
    return (sign << 31) | (biased << 23) | (m & 0x7fffff)


def edge(v, i, x, y):
    j = (i + 1) % 3
    return (v[j][0] - v[i][0]) * (y - v[i][1]) - (v[j][1] - v[i][1]) * (x - v[i][0])


def depth_value(bits):
    z = f32_value(bits)
    if z is None or z == '-inf':
        return 0
    if z == 'inf':
        return 1 << 48
    return rnd(clamp(z, 0, 1) * (1 << 48))


def limited_q(bits):
    q = f32_value(bits)
    if q is None or q == '-inf':
        return MIN_NORMAL
    if q == 'inf':
        return MAX_FINITE
    return clamp(q, MIN_NORMAL, MAX_FINITE)


def limited_b(bits):
    b = f32_value(bits)
    if b is None or b == '-inf':
        return Fraction(0)
    if b == 'inf':
        return Fraction(1)
    return clamp(b, 0, 1)


class Triangle:
    def __init__(self, verts, z=None, q=None, bary=None, handle=None, facing=1, slot=0, draw=0):
        self.v = verts
        self.z = z or [f32_bits(0.5)] * 3
        self.q = q or [f32_bits(1.0)] * 3
        self.bary = bary or [(0, 0), (f32_bits(1.0), 0), (0, f32_bits(1.0))]
        self.handle = handle or [random.getrandbits(32) for _ in range(3)]
        self.facing = facing
        self.slot = slot
        self.draw = draw
        self.prepare()

    def prepare(self):
        v = self.v
        self.valid = all(-GUARD <= c < GUARD for p in v for c in p)
        self.area = edge(v, 0, v[2][0], v[2][1])
        if not self.valid or self.area == 0:
            self.valid = False
            return
        self.sigma = 1 if self.area > 0 else -1
        self.bias = []
        for i in range(3):
            j = (i + 1) % 3
            dx = self.sigma * (v[j][0] - v[i][0])
            dy = self.sigma * (v[j][1] - v[i][1])
            self.bias.append(1 if (dy == 0 and dx > 0) or dy < 0 else 0)

        # depth plane
        fz = [depth_value(b) for b in self.z]
        nx, ny = self.gradient(fz)
        s = abs(self.area).bit_length()
        sn = abs(self.area) << (47 - s)
        u = (1 << 86) // sn
        limit = abs(self.area) << 48
        if abs(nx) >= limit or abs(ny) >= limit:
            self.cz = (0, 0)
            STATS['flat'] += 1
        else:
            shift = 23 + s
            self.cz = tuple((self.sigma * n * u + (1 << (shift - 1))) >> shift for n in (nx, ny))
        self.fz0 = fz[0]

        # perspective planes
        q = [limited_q(b) for b in self.q]
        top = max(q)
        e = math.floor(math.log2(top))
        while Fraction(2) ** e > top:
            e -= 1
        while Fraction(2) ** (e + 1) <= top:
            e += 1
        t = [qi / Fraction(2) ** (e + 1) for qi in q]
        fq = [max(1, rnd(ti * (1 << 48))) for ti in t]
        fk = [[rnd(limited_b(self.bary[i][k]) * t[i] * (1 << 48)) for i in range(3)] for k in range(2)]
        self.vplanes = []
        for f in [fq] + fk:
            nx, ny = self.gradient(f)
            self.vplanes.append((f[0], nx, ny))

    def gradient(self, f):
        v = self.v
        dx1, dy1 = v[1][0] - v[0][0], v[1][1] - v[0][1]
        dx2, dy2 = v[2][0] - v[0][0], v[2][1] - v[0][1]
        df1, df2 = f[1] - f[0], f[2] - f[0]
        return df1 * dy2 - df2 * dy1, df2 * dx1 - df1 * dx2

    def covers(self, x, y):
        for i in range(3):
            if self.sigma * edge(self.v, i, x, y) + self.bias[i] <= 0:
                return False
        return True

    def depth(self, x, y):
        p = (self.fz0 << 16) + self.cz[0] * (x - self.v[0][0]) + self.cz[1] * (y - self.v[0][1])
        return clamp((p + (1 << 15)) >> 16, 0, 1 << 48)

    def interp(self, x, y):
        out = []
        for f0, nx, ny in self.vplanes:
            value = abs(self.area) * f0 + self.sigma * (nx * (x - self.v[0][0]) + ny * (y - self.v[0][1]))
            assert abs(value) < 1 << 97
            out.append(to_f32(value, -96))
        return out


def f32_obj(bits):
    return sf.Float32.from_bytes(bits.to_bytes(4, 'big'))


def f32_int(value):
    return int.from_bytes(value.to_bytes(), 'big')


def check_bounds(tri, x, y, interp, stats):
    """Depth and barycentric error bounds at a pixel center inside the triangle."""
    lam = [tri.sigma * edge(tri.v, (i + 1) % 3, x, y) for i in range(3)]
    if min(lam) < 0:
        return
    area = abs(tri.area)

    # depth against the exact interpolation of the vertex values
    fz = [depth_value(b) for b in tri.z]
    exact = Fraction(sum(l * f for l, f in zip(lam, fz)), area) / (1 << 48)
    if tri.cz != (0, 0):
        got = Fraction(tri.depth(x, y), 1 << 48)
        err = abs(got - exact)
        assert err < Fraction(1, 1 << 38) + Fraction(1, 1 << 49), "depth bound broken"
        stats['depth'] = max(stats['depth'], float(err))

    # barycentrics against float64, only for inputs inside the limits
    q = [f32_value(b) for b in tri.q]
    b = [[f32_value(tri.bary[i][k]) for i in range(3)] for k in range(2)]
    if any(not isinstance(v, Fraction) or v < MIN_NORMAL for v in q):
        return
    if any(not isinstance(v, Fraction) or v < 0 or v > 1 for row in b for v in row):
        return
    lam64 = [np.float64(edge(tri.v, (i + 1) % 3, x, y)) / np.float64(tri.area) for i in range(3)]
    q64 = [np.float64(float(v)) for v in q]
    ratio = float(max(q) / min(q))
    recip = sf.f32_div(f32_obj(0x3f800000), f32_obj(interp[0]))
    for k in range(2):
        b64 = sum(lam64[i] * np.float64(float(b[k][i])) * q64[i] for i in range(3)) / \
            sum(lam64[i] * q64[i] for i in range(3))
        got = f32_value(f32_int(sf.f32_mul(f32_obj(interp[1 + k]), recip)))
        err = abs(float(got) - float(b64))
        bound = 2.0 ** -21 * abs(float(b64)) + 2.0 ** -37 * ratio
        assert err <= bound, f"barycentric bound broken: {err} > {bound}"
        stats['bary'] = max(stats['bary'], err / bound)
        stats['centers'] += 1


class Pass:
    def __init__(self, width, height, states):
        self.width = width
        self.height = height
        self.states = states


def inside(rect, px, py):
    return rect[0] <= px < rect[2] and rect[1] <= py < rect[3]


def pixel_allowed(pss, state, px, py):
    if not (px < pss.width and py < pss.height):
        return False
    if not inside(state['viewport'], px, py):
        return False
    if state['scissor_enable'] and not inside(state['scissor'], px, py):
        return False
    return True


def raster(tri, pss, tile, tx, ty):
    """Expected quads of one triangle in one tile: {(qx, qy): (coverage, depths, interps)}."""
    quads = {}
    if not tri.valid:
        return quads
    state = pss.states[tri.slot]
    xs = [p[0] for p in tri.v]
    ys = [p[1] for p in tri.v]
    px0 = max(tx * tile, min(xs) >> 8)
    px1 = min(tx * tile + tile - 1, max(xs) >> 8)
    py0 = max(ty * tile, min(ys) >> 8)
    py1 = min(ty * tile + tile - 1, max(ys) >> 8)
    for py in range(py0, py1 + 1):
        for px in range(px0, px1 + 1):
            if not pixel_allowed(pss, state, px, py):
                continue
            for s, (ox, oy) in enumerate(SAMPLE_OFFSETS):
                x = 256 * px + 128 + ox
                y = 256 * py + 128 + oy
                if tri.covers(x, y):
                    key = ((px - tx * tile) // 2, (py - ty * tile) // 2)
                    cov = quads.get(key, 0)
                    quads[key] = cov | (1 << (4 * (2 * (py & 1) + (px & 1)) + s))
    result = {}
    for (qx, qy), cov in quads.items():
        depths = []
        for bit in range(16):
            p, s = bit // 4, bit % 4
            px = tx * tile + 2 * qx + (p & 1)
            py = ty * tile + 2 * qy + (p >> 1)
            if cov >> bit & 1:
                depths.append(tri.depth(256 * px + 128 + SAMPLE_OFFSETS[s][0],
                                        256 * py + 128 + SAMPLE_OFFSETS[s][1]))
            else:
                depths.append(0)
        interps = []
        for p in range(4):
            px = tx * tile + 2 * qx + (p & 1)
            py = ty * tile + 2 * qy + (p >> 1)
            interps.append(tri.interp(256 * px + 128, 256 * py + 128))
            check_bounds(tri, 256 * px + 128, 256 * py + 128, interps[-1], STATS)
        result[(qx, qy)] = (cov, depths, interps)
    return result


def default_state():
    return {'scissor': (0, 0, 8192, 8192), 'scissor_enable': 0, 'viewport': (0, 0, 8192, 8192)}


def tiles_of(tri, pss, tile):
    if getattr(tri, 'tile', None) is not None:
        return [tri.tile]
    xs = [p[0] for p in tri.v]
    ys = [p[1] for p in tri.v]
    tiles_x = (pss.width + tile - 1) // tile
    tiles_y = (pss.height + tile - 1) // tile
    x0 = clamp((min(xs) >> 8) // tile, 0, tiles_x - 1)
    x1 = clamp((max(xs) >> 8) // tile, 0, tiles_x - 1)
    y0 = clamp((min(ys) >> 8) // tile, 0, tiles_y - 1)
    y1 = clamp((max(ys) >> 8) // tile, 0, tiles_y - 1)
    return [(x, y) for y in range(y0, y1 + 1) for x in range(x0, x1 + 1)]


# stimulus

def rand_f32(lo, hi):
    return f32_bits(random.uniform(lo, hi))


def attributes(tri_kind='plain'):
    z = [rand_f32(-0.1, 1.1) if random.random() < 0.1 else rand_f32(0, 1) for _ in range(3)]
    w = [random.uniform(0.5, 4.0) * random.choice([1, 1, 1, 16, 1000]) for _ in range(3)]
    q = [f32_bits(1.0 / wi) for wi in w]
    bary = [(0, 0), (f32_bits(1.0), 0), (0, f32_bits(1.0))]
    if tri_kind == 'clipped':
        bary = []
        for _ in range(3):
            a = random.random()
            b = random.random() * (1 - a)
            bary.append((f32_bits(a), f32_bits(b)))
    if tri_kind == 'odd':
        z = [random.choice([0x7fc00000, 0xff800000, 0x7f800000, 0x80000000, rand_f32(-5, 5)]) for _ in range(3)]
        q = [random.choice([0x00000001, 0x00000000, 0xbf800000, 0x7f800000, 0x7fc00000, rand_f32(1e-3, 1e3)])
             for _ in range(3)]
        bary = [(random.choice([0x7fc00000, 0xbf000000, 0x40000000, rand_f32(0, 1)]), rand_f32(0, 1))
                for _ in range(3)]
    return z, q, bary


def make_tri(verts, kind='plain', slot=0, draw=0):
    z, q, bary = attributes(kind)
    return Triangle(verts, z, q, bary, slot=slot, draw=draw, facing=random.getrandbits(1))


def rand_vertex(cx, cy, spread):
    return (clamp(cx + random.randint(-spread, spread), -GUARD, GUARD - 1),
            clamp(cy + random.randint(-spread, spread), -GUARD, GUARD - 1))


def random_states():
    states = []
    for _ in range(STATE_SETS):
        st = default_state()
        if random.random() < 0.5:
            x0, y0 = random.randint(0, 40), random.randint(0, 40)
            st['viewport'] = (x0, y0, x0 + random.randint(1, 90), y0 + random.randint(1, 90))
        if random.random() < 0.5:
            st['scissor_enable'] = 1
        x0, y0 = random.randint(0, 50), random.randint(0, 50)
        st['scissor'] = (x0, y0, x0 + random.randint(0, 60), y0 + random.randint(0, 60))
        states.append(st)
    states[0] = default_state()
    return states


def case_random(tile, count):
    passes = []
    for width, height in [(96, 80), (1, 1), (37, 23), (tile * 2 + 3, tile + 5), (128, 64)]:
        pss = Pass(width, height, random_states())
        tris = []
        n = count if width > 1 else 20
        for d in range(n):
            kind = random.choice(['plain', 'plain', 'clipped', 'odd'])
            size = random.choice([64, 300, 1200, 6000, 20000])
            cx = random.randint(-2000, 256 * width + 2000)
            cy = random.randint(-2000, 256 * height + 2000)
            verts = [rand_vertex(cx, cy, size) for _ in range(3)]
            if random.random() < 0.1:
                verts[2] = (verts[0][0] + random.randint(-3, 3) + 7 * (verts[1][0] - verts[0][0]),
                            verts[0][1] + 7 * (verts[1][1] - verts[0][1]))
                verts[2] = (clamp(verts[2][0], -GUARD, GUARD - 1), clamp(verts[2][1], -GUARD, GUARD - 1))
            if random.random() < 0.05:
                verts = [(random.randint(-GUARD, GUARD - 1), random.randint(-GUARD, GUARD - 1)) for _ in range(3)]
            if random.random() < 0.03:
                outside = random.choice([-(1 << 23), GUARD, (1 << 23) - 1, -GUARD - 1])
                k = random.randrange(3)
                verts[k] = (outside, verts[k][1]) if random.random() < 0.5 else (verts[k][0], outside)
            slot = random.randrange(STATE_SETS)
            tris.append(make_tri(verts, kind, slot, d))
        passes.append((pss, tris, None))
    return passes


def grid_mesh(x0, y0, cols, rows, step, jitter, slot, draw0):
    pts = {}
    for r in range(rows + 1):
        for c in range(cols + 1):
            x = x0 + c * step
            y = y0 + r * step
            if 0 < r < rows and 0 < c < cols:
                x += random.randint(-jitter, jitter)
                y += random.randint(-jitter, jitter)
            pts[(c, r)] = (x, y)
    tris = []
    draw = draw0
    for r in range(rows):
        for c in range(cols):
            a, b, cc, d = pts[(c, r)], pts[(c + 1, r)], pts[(c + 1, r + 1)], pts[(c, r + 1)]
            pair = [(a, b, cc), (a, cc, d)] if random.random() < 0.5 else [(a, b, d), (b, cc, d)]
            for verts in pair:
                verts = list(verts)
                if random.random() < 0.5:
                    verts.reverse()
                rot = random.randrange(3)
                verts = verts[rot:] + verts[:rot]
                tris.append(make_tri(verts, random.choice(['plain', 'clipped']), slot, draw))
                draw += 1
    return tris


def fan_mesh(cx, cy, radius, spokes, slot, draw0):
    """Fan around a sample point whose spokes run through further sample points."""
    ring = []
    for k in range(spokes):
        ang = 2 * math.pi * k / spokes
        dx = round(math.cos(ang) * 4) * 64
        dy = round(math.sin(ang) * 4) * 64
        if (dx, dy) == (0, 0) or (ring and ring[-1] == (dx, dy)):
            continue
        ring.append((dx, dy))
    tris = []
    draw = draw0
    scale = radius // 256
    for k in range(len(ring)):
        p1 = (cx + ring[k][0] * scale, cy + ring[k][1] * scale)
        p2 = (cx + ring[(k + 1) % len(ring)][0] * scale, cy + ring[(k + 1) % len(ring)][1] * scale)
        tri = make_tri([(cx, cy), p1, p2], 'plain', slot, draw)
        if tri.valid:
            tris.append(tri)
        draw += 1
    return tris


def case_mesh(tile, count):
    passes = []
    width, height = 3 * tile + 7, 2 * tile + 3
    states = [default_state() for _ in range(STATE_SETS)]
    states[1]['scissor_enable'] = 1
    states[1]['scissor'] = (5, 3, 3 * tile, 2 * tile)
    states[2]['viewport'] = (2, 1, 2 * tile + 1, 2 * tile + 2)
    for slot in range(3):
        pss = Pass(width, height, states)
        # outer boundary on half-sample offsets so that no sample lies on it
        tris = grid_mesh(3 * 256 + 8, 2 * 256 + 8, 6, 4, 256 * 5 + 64, 300, slot, 0)
        region = (3 * 256 + 8, 2 * 256 + 8, 3 * 256 + 8 + 6 * (256 * 5 + 64), 2 * 256 + 8 + 4 * (256 * 5 + 64))
        passes.append((pss, tris, ('rect', region)))
    # fan whose spokes cross sample points: center on sample 0 of pixel (20, 12)
    pss = Pass(width, height, states)
    center = (256 * 20 + 128 - 32, 256 * 12 + 128 - 96)
    tris = fan_mesh(center[0], center[1], 256 * 8, 16, 0, 0)
    on_spoke = 0
    for py in range(4, 21):
        for px in range(12, 29):
            for ox, oy in SAMPLE_OFFSETS:
                x, y = 256 * px + 128 + ox, 256 * py + 128 + oy
                if (x, y) != center and any(edge(t.v, 0, x, y) == 0 or edge(t.v, 2, x, y) == 0 for t in tris):
                    on_spoke += 1
    assert on_spoke > 0, "no sample lies on a shared edge of the fan"
    print(f"fan: {on_spoke} samples lie exactly on shared edges")
    passes.append((pss, tris, ('fan', center)))
    # slivers and sub-pixel triangles
    pss = Pass(width, height, states)
    tris = []
    for d in range(count):
        x = random.randint(0, 256 * width)
        y = random.randint(0, 256 * height)
        if d % 2:
            verts = [(x, y), (x + random.randint(-9000, 9000), y + random.randint(-3, 3)),
                     (x + random.randint(-9000, 9000), y + random.randint(-3, 3))]
        else:
            verts = [(x, y), (x + random.randint(-200, 200), y + random.randint(-200, 200)),
                     (x + random.randint(-200, 200), y + random.randint(-200, 200))]
        tris.append(make_tri(verts, 'plain', random.randrange(3), d))
    # needles through a sample whose depth plane is flat
    found = 0
    while found < 12:
        px, py = random.randrange(4, width - 4), random.randrange(4, height - 4)
        ox, oy = random.choice(SAMPLE_OFFSETS)
        xs, ys = 256 * px + 128 + ox, 256 * py + 128 + oy
        dx, dy = random.randint(-3, 3), random.choice([-1, 1]) * random.randint(600, 3000)
        verts = [(xs - dx, ys - dy), (xs + dx + 1, ys + dy), (xs + dx, ys + dy)]
        if random.random() < 0.5:
            verts = [verts[0], verts[2], verts[1]]
        tri = make_tri(verts, 'plain', 0, count + found)
        tri.z = [f32_bits(random.random()), f32_bits(1.0), f32_bits(0.0)]
        tri.prepare()
        if tri.valid and tri.cz == (0, 0) and any(raster(tri, pss, tile, tx, ty)
                                                 for tx, ty in tiles_of(tri, pss, tile)):
            tris.append(tri)
            found += 1
    passes.append((pss, tris, None))
    return passes


def case_rate(tile, count):
    passes = []
    width = height = 4 * tile
    states = [default_state() for _ in range(STATE_SETS)]
    # one covered quad per triangle: small triangles inside one quad
    pss = Pass(width, height, states)
    tris = []
    for d in range(count):
        qx = random.randrange(width // 2)
        qy = random.randrange(height // 2)
        x = 512 * qx + 140
        y = 512 * qy + 40
        tris.append(make_tri([(x, y), (x + 300, y + 40), (x + 40, y + 420)], 'plain', 0, d))
    passes.append((pss, tris, ('rate_tri', None)))
    # large triangles: tile-sized pairs, several layers
    pss = Pass(width, height, states)
    tris = []
    d = 0
    for _ in range(4):
        for ty in range(height // tile):
            for tx in range(width // tile):
                x0, y0 = 256 * tile * tx, 256 * tile * ty
                x1, y1 = x0 + 256 * tile, y0 + 256 * tile
                for verts in ([(x0, y0), (x1, y0), (x1, y1)], [(x0, y0), (x1, y1), (x0, y1)]):
                    tri = make_tri(verts, 'plain', 0, d)
                    tri.tile = (tx, ty)
                    tris.append(tri)
                    d += 1
    passes.append((pss, tris, ('rate_quad', None)))
    # large triangles that cover whole tiles
    pss = Pass(width, height, states)
    tris = []
    span = 256 * width
    for layer in range(4):
        tris.append(make_tri([(-span, -span), (3 * span, -span), (-span, 3 * span)], 'plain', 0, layer))
    passes.append((pss, tris, ('rate_full', None)))
    return passes


def expected_once(pss, tile, tx, ty, check, tris):
    """Samples that a closed mesh must cover exactly once, from its outline alone."""
    lines = []
    kind, region = check
    for qy in range(tile // 2):
        for qx in range(tile // 2):
            mask = 0
            for p in range(4):
                px = tx * tile + 2 * qx + (p & 1)
                py = ty * tile + 2 * qy + (p >> 1)
                if not pixel_allowed(pss, pss.states[tris[0].slot], px, py):
                    continue
                for s, (ox, oy) in enumerate(SAMPLE_OFFSETS):
                    x = 256 * px + 128 + ox
                    y = 256 * py + 128 + oy
                    if kind == 'rect':
                        ins = region[0] < x < region[2] and region[1] < y < region[3]
                    else:
                        ins = abs(x - region[0]) < 256 * 4 and abs(y - region[1]) < 256 * 4
                    if ins:
                        mask |= 1 << (4 * p + s)
            if mask:
                lines.append((qx, qy, mask))
    return lines


def emit(passes, tile, out):
    for pss, tris, check in passes:
        mode = check[0] if check else 'none'
        out.write(f"P {pss.width} {pss.height} {mode}\n")
        for slot, st in enumerate(pss.states):
            out.write("S {} {} {} {} {} {} {} {} {} {}\n".format(
                slot, *st['scissor'], st['scissor_enable'], *st['viewport']))
        tiles_x = (pss.width + tile - 1) // tile
        tiles_y = (pss.height + tile - 1) // tile
        per_tile = {}
        for tri in tris:
            for key in tiles_of(tri, pss, tile):
                per_tile.setdefault(key, []).append(tri)
        order = [(x, y) for y in range(tiles_y) for x in range(tiles_x)]
        for n, (tx, ty) in enumerate(order):
            out.write(f"T {tx} {ty} {n & 1} {int(n == len(order) - 1)}\n")
            for tri in per_tile.get((tx, ty), []):
                quads = raster(tri, pss, tile, tx, ty)
                flat = [c for p in tri.v for c in p]
                out.write("R " + " ".join(f"{c & 0xffffff:x}" for c in flat))
                out.write(" " + " ".join(f"{b:x}" for b in tri.z + tri.q))
                out.write(" " + " ".join(f"{b:x}" for pair in tri.bary for b in pair))
                out.write(" " + " ".join(f"{h:x}" for h in tri.handle))
                out.write(f" {tri.facing} {tri.slot} {tri.draw:x} {len(quads)}\n")
                for (qx, qy), (cov, depths, interps) in sorted(quads.items()):
                    out.write(f"Q {qx} {qy} {cov:x} " + " ".join(f"{d:x}" for d in depths))
                    out.write(" " + " ".join(f"{b:x}" for pix in interps for b in pix) + "\n")
            if check and check[0] in ('rect', 'fan'):
                tile_tris = per_tile.get((tx, ty), [])
                once = expected_once(pss, tile, tx, ty, check, tris)
                out.write(f"K {len(once)}\n")
                for qx, qy, mask in once:
                    out.write(f"M {qx} {qy} {mask:x}\n")
                # the outline check is also applied to the model, so a mesh built wrong stops here
                seen = {}
                for tri in tile_tris:
                    for key, (cov, _, _) in raster(tri, pss, tile, tx, ty).items():
                        assert not seen.get(key, 0) & cov, "model covers a sample twice"
                        seen[key] = seen.get(key, 0) | cov
                want = {(qx, qy): m for qx, qy, m in once}
                if check[0] == 'rect':
                    assert all(seen.get(k, 0) == want.get(k, 0) for k in set(seen) | set(want)), \
                        "mesh outline and model disagree"
                else:
                    assert all(seen.get(k, 0) & m == m for k, m in want.items()), "fan leaves a hole"
            out.write("E\n")
    out.write("X\n")


STATS = {'depth': 0.0, 'bary': 0.0, 'centers': 0, 'flat': 0}


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument('--case', required=True, choices=['random', 'mesh', 'rate'])
    parser.add_argument('--tile', type=int, required=True)
    parser.add_argument('--seed', type=int, default=1)
    parser.add_argument('--count', type=int, default=200)
    parser.add_argument('--out', default='vectors.txt')
    args = parser.parse_args()
    random.seed(args.seed)
    cases = {'random': case_random, 'mesh': case_mesh, 'rate': case_rate}
    with open(args.out, 'w') as out:
        emit(cases[args.case](args.tile, args.count), args.tile, out)
    print(f"bounds held at {STATS['centers']} pixel centers: largest depth error {STATS['depth']:.3g}, "
          f"largest barycentric error {STATS['bary']:.3g} of its bound, {STATS['flat']} flat depth planes")


if __name__ == '__main__':
    main()
