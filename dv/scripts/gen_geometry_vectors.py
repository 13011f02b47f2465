#!/usr/bin/env python3
"""Writes the stimulus and expected results of one geometry unit test into the current folder."""

import argparse
import itertools
import math
import random
import sys
from fractions import Fraction
from pathlib import Path

sys.dont_write_bytecode = True
sys.path.insert(0, str(Path(__file__).resolve().parent))

import gen_geometry_model as gm  # noqa: E402
from gen_geometry_model import Draw, Slot, Vertex  # noqa: E402

F = gm.from_float
NAN = 0x7FC00000
MAX_POLYGON = gm.MAX_POLYGON
INF = 0x7F800000


class Stream:
    def __init__(self, rng):
        self.rng = rng
        self.draws = []
        self.vertices = []
        self.seq = 1
        self.draw_id = 1
        self.handle = 1

    def next_handle(self):
        self.handle += 1
        return self.handle

    def add(self, topology, points, slot, restart=0, discard=0, count=None, last_at=None,
            seq=None, send=False):
        """points: list of (x, y, z, w) bit patterns, or None for a restart marker."""
        seq = self.seq if seq is None else seq
        n = len(points)
        count = n if count is None else count
        last_at = n - 1 if last_at is None else last_at
        self.draws.append(Draw(topology=topology, count=count, restart=restart, discard=discard,
                               seq=seq, draw_id=self.draw_id, slot=slot))
        for i, p in enumerate(points):
            # the vertices of a discarded draw are sent only when asked for
            if discard and not send:
                break
            if p is None:
                v = Vertex(0, 0, 0, F(1.0), gm.RESTART_HANDLE)
            else:
                v = Vertex(*p, handle=self.next_handle())
            v.last = int(i == last_at)
            v.seq = seq
            self.vertices.append(v)
        self.seq = (self.seq + 1) & 0xFFFF
        self.draw_id = (self.draw_id + 1) & 0xFFFF

    def pass_end(self, slot=0, discard=0):
        self.draws.append(Draw(pass_end=1, discard=discard, seq=self.seq, draw_id=self.draw_id,
                               slot=slot))
        self.draw_id = (self.draw_id + 1) & 0xFFFF

    def stray(self, points, seq):
        for p in points:
            self.vertices.append(Vertex(*p, handle=self.next_handle(), last=0, seq=seq))


def clip_point(rng, spread=1.1, wmin=0.5, wmax=4.0):
    w = rng.uniform(wmin, wmax)
    x = rng.uniform(-spread, spread) * w
    y = rng.uniform(-spread, spread) * w
    z = rng.uniform(0.0, 1.0) * w
    return (F(x), F(y), F(z), F(w))


def window_point(slot, xw, yw, z=0.5, w=1.0):
    """Clip-space point whose window position is near (xw, yw)."""
    xn = (xw - (slot.vx + slot.width / 2)) / (slot.width / 2)
    yn = (yw - (slot.vy + slot.height / 2)) / (slot.height / 2)
    return (F(xn * w), F(yn * w), F(z * w), F(w))


def base_slots():
    slots = [
        Slot(vx=0, vy=0, width=256, height=256, cull=gm.CULL_NONE, provoking_last=0),
        Slot(vx=16, vy=8, width=512, height=384, cull=gm.CULL_BACK, front_ccw=1,
             provoking_last=1),
        Slot(vx=0, vy=0, width=1920, height=1080, cull=gm.CULL_FRONT, front_ccw=1,
             provoking_last=0, near=F(0.25), far=F(0.75)),
        Slot(vx=100, vy=50, width=64, height=64, cull=gm.CULL_BACK, front_ccw=0,
             provoking_last=0),
        Slot(vx=0, vy=0, width=8192, height=8192, cull=gm.CULL_NONE, provoking_last=1,
             near=F(1.0), far=F(0.0)),
        Slot(vx=3, vy=5, width=100, height=37, cull=gm.CULL_BOTH),
        Slot(vx=0, vy=0, width=1, height=1, cull=gm.CULL_NONE, provoking_last=1),
        Slot(vx=9216, vy=9216, width=1024, height=1024, cull=gm.CULL_FRONT, front_ccw=0),
    ]
    return slots


def random_draws(stream, rng, slots, draws, send_discarded=False):
    for _ in range(draws):
        topology = rng.choice([gm.TOPO_LIST, gm.TOPO_STRIP, gm.TOPO_FAN])
        slot = rng.randrange(len(slots))
        restart = rng.random() < 0.4
        n = rng.choice([0, 1, 2, 3, 4, 5, 6, 7, 9, 12, 17])
        points = []
        for _ in range(n):
            r = rng.random()
            if restart and r < 0.1:
                points.append(None)
                continue
            p = list(clip_point(rng))
            if r < 0.14:
                p[rng.randrange(4)] = rng.choice([NAN, INF, INF | 0x80000000, 0xFFC00001])
            elif r < 0.2:
                p[3] = F(-rng.uniform(0.1, 2.0))
            elif r < 0.26:
                p[0] = F(gm.exact(p[3]) * rng.uniform(1.5, 30.0))
            elif r < 0.3:
                p[2] = F(-rng.uniform(0.01, 1.0))
            points.append(tuple(p))
        if n and rng.random() < 0.15:
            # whole draw beyond one plane
            w = rng.uniform(0.5, 2.0)
            points = [(F(w * rng.uniform(1.2, 3)), F(rng.uniform(-1, 1) * w),
                       F(0.5 * w), F(w)) for _ in range(n)]
        discard = int(rng.random() < 0.08)
        stream.add(topology, points, slot, restart=int(restart), discard=discard,
                   send=send_discarded and rng.random() < 0.7)
        if rng.random() < 0.05:
            stream.pass_end(slot=rng.randrange(len(slots)), discard=int(rng.random() < 0.3))


def stray_draws(stream, rng, slots):
    quad = [clip_point(rng) for _ in range(4)]
    # a pass, a stray draw whose vertices follow it, and the next pass, whose first draw is open
    # while the stray's vertices arrive
    for _ in range(8):
        stream.add(gm.TOPO_STRIP, quad, 0)
        stream.add(gm.TOPO_LIST, quad[:3], 1)
        stream.pass_end(slot=2)
        n = rng.choice([1, 2, 3, 5, 8])
        points = [clip_point(rng) for _ in range(n)]
        stream.add(gm.TOPO_LIST, points, 0, discard=1, send=True,
                   count=rng.choice([n, n + 2, max(n - 1, 1)]), last_at=rng.choice([n - 1, n]))
        stream.pass_end(slot=0, discard=1)
        stream.add(gm.TOPO_FAN, quad, 3)
        stream.add(gm.TOPO_STRIP, quad[:3], 2)
    # two discarded draws in one stretch, the first one's vertices left out
    stream.add(gm.TOPO_LIST, quad[:3], 0, discard=1)
    stream.add(gm.TOPO_STRIP, quad, 0, discard=1, send=True)
    stream.add(gm.TOPO_LIST, quad[:3], 1)
    # a draw 32,767 numbers ahead of the mark clears it, so the draw after it, which is behind the
    # mark modulo 2^16, keeps its vertices
    for _ in range(4):
        stream.add(gm.TOPO_LIST, quad[:3], 0, discard=1, send=True)
        stream.seq = (stream.seq + 0x7FFE) & 0xFFFF
        stream.add(gm.TOPO_LIST, quad[:3], 1)
        stream.seq = (stream.seq + 1) & 0xFFFF
        stream.add(gm.TOPO_LIST, quad[:3], 2)
        stream.add(gm.TOPO_FAN, quad, 3)
    random_draws(stream, rng, slots, 200, send_discarded=True)


def directed_draws(stream, slots):
    s0 = slots[0]
    # provoking order and winding on every topology
    tri = [window_point(s0, 10, 10), window_point(s0, 100, 12), window_point(s0, 40, 90)]
    for topology in (gm.TOPO_LIST, gm.TOPO_STRIP, gm.TOPO_FAN):
        for slot in (0, 1, 3, 6):
            stream.add(topology, tri + [window_point(slots[slot], 120, 100)], slot)
    # restart markers in every topology
    quad = [window_point(s0, 20, 20), window_point(s0, 200, 20), window_point(s0, 20, 200),
            window_point(s0, 200, 200)]
    for topology in (gm.TOPO_LIST, gm.TOPO_STRIP, gm.TOPO_FAN):
        stream.add(topology, quad + [None] + quad[::-1] + [None, None] + quad, 0, restart=1)
        stream.add(topology, quad + [None] + quad, 0, restart=0)
    # sliver that snaps to zero area, and one that does not
    stream.add(gm.TOPO_LIST, [window_point(s0, 10, 10), window_point(s0, 60, 10.0008),
                              window_point(s0, 110, 10)], 0)
    stream.add(gm.TOPO_LIST, [window_point(s0, 10, 10), window_point(s0, 60, 10.004),
                              window_point(s0, 110, 10)], 0)
    stream.add(gm.TOPO_LIST, [window_point(s0, 10.001, 10), window_point(s0, 10.0012, 10.0005),
                              window_point(s0, 10, 10.001)], 1)
    # vertex at w = 0 while the others are behind the eye
    zero = (F(0.5), F(0.25), F(0.0), F(0.0))
    behind = [(F(-1.0), F(0.5), F(-2.0), F(-1.0)), (F(1.0), F(-1.0), F(-2.0), F(-1.0))]
    stream.add(gm.TOPO_LIST, [zero] + behind, 0)
    stream.add(gm.TOPO_LIST, [(0, 0, 0, 0)] + behind, 1)
    stream.add(gm.TOPO_FAN, [zero, behind[0], behind[1], window_point(s0, 30, 30)], 2)
    # repeated vertex, and a vertex equal up to z only
    a, b = window_point(s0, 30, 30), window_point(s0, 90, 40)
    stream.add(gm.TOPO_LIST, [a, b, a], 0)
    stream.add(gm.TOPO_LIST, [a, b, (a[0], a[1], F(0.9), a[3])], 0)
    # every slot, so every cull mode and front-face setting, on both windings
    for index, slot in enumerate(slots[:8]):
        ox, oy = slot.vx, slot.vy
        ccw = [window_point(slot, ox + 1, oy + 1), window_point(slot, ox + 9, oy + 1.5),
               window_point(slot, ox + 4, oy + 8)]
        stream.add(gm.TOPO_LIST, ccw + [ccw[0], ccw[2], ccw[1]], index)
    # frustum planes one by one, and guard band crossings
    for plane in range(6):
        pts = []
        for i in range(3):
            x, y, z, w = 0.1 * i, 0.2, 0.5, 1.0
            if plane == 0:
                x = -1.5 - i
            elif plane == 1:
                x = 1.5 + i
            elif plane == 2:
                y = -1.5 - i
            elif plane == 3:
                y = 1.5 + i
            elif plane == 4:
                z = -0.5 - i
            else:
                z = 1.5 + i
            pts.append((F(x), F(y), F(z), F(w)))
        stream.add(gm.TOPO_LIST, pts, 0)
    stream.add(gm.TOPO_LIST, [(F(127.0), F(0.0), F(0.5), F(1.0)),
                              (F(128.0), F(0.5), F(0.5), F(1.0)),
                              (F(129.0), F(-0.5), F(0.5), F(1.0))], 0)
    stream.add(gm.TOPO_LIST, [(F(-1.0), F(0.0), F(0.5), F(1.0)), (F(1.0), F(0.5), F(-0.1), F(1.0)),
                              (F(0.0), F(-0.5), F(0.5), F(1.0))], 0)
    stream.add(gm.TOPO_LIST, [(F(-1.0), F(0.0), F(0.5), F(1.0)), (F(1.0), F(0.5), F(1.1), F(1.0)),
                              (F(0.0), F(-0.5), F(0.5), F(1.0))], 0)
    # viewport beyond 8192: passes assembly, then meets the snapped range check exactly at its edge
    edge = 13.0
    below = 13.0 - 2.0 ** -17
    for x in (edge, below):
        stream.add(gm.TOPO_LIST, [(F(x), F(0.0), F(0.5), F(1.0)), (F(0.0), F(0.5), F(0.5), F(1.0)),
                                  (F(x), F(-1.0), F(0.5), F(1.0))], 7)
        stream.add(gm.TOPO_LIST, [(F(0.0), F(x), F(0.5), F(1.0)), (F(-1.0), F(x), F(0.5), F(1.0)),
                                  (F(0.5), F(0.0), F(0.5), F(1.0))], 7)
    # determinants around the smallest decisive magnitude
    rng = random.Random(12)
    for _ in range(60):
        scale = 2.0 ** -rng.uniform(40, 52)
        w = 2.0 ** -14
        pts = [(F(a * scale), F(b * scale), F(0.25 * w), F(w))
               for a, b in ((0.0, 0.0), (0.0, 1.0), (1.0, 0.0))]
        stream.add(gm.TOPO_LIST, pts, rng.choice([1, 2]))
    # products that would underflow: never decisive
    for _ in range(40):
        tiny = 2.0 ** -rng.uniform(64, 72)
        pts = []
        corners = ((2.0 ** 60, 0.5, 1.0), (-(2.0 ** 60), -1.0, 0.5), (2.0 ** 59, -1.0, 1.0))
        for x, low, high in corners:
            pts.append((F(x), F(rng.uniform(low, high) * tiny), F(0.0),
                        F(rng.uniform(0.5, 1.0) * tiny)))
        stream.add(gm.TOPO_LIST, pts, rng.choice([1, 2]))
    # tiny and huge magnitudes that keep the determinant from being decisive
    stream.add(gm.TOPO_LIST, [(F(1e-20), F(1e-20), F(1e-20), F(1e-19)),
                              (F(2e-20), F(1e-20), F(1e-20), F(1e-19)),
                              (F(1e-20), F(3e-20), F(1e-20), F(1e-19))], 1)
    stream.add(gm.TOPO_LIST, [(F(1e30), F(1e30), F(1e30), F(1e31)),
                              (F(-2e30), F(1e30), F(1e30), F(1e31)),
                              (F(1e30), F(-3e30), F(1e30), F(1e31))], 1)
    stream.add(gm.TOPO_LIST, [(0x00000001, 0x00000002, 0, F(1.0)), (F(0.5), F(0.5), 0, F(1.0)),
                              (F(0.5), F(-0.5), 0, F(1.0))], 1)
    # near-degenerate slivers whose determinant sits around the rounding bound
    rng = random.Random(11)
    for _ in range(120):
        a = clip_point(rng, spread=0.8)
        b = clip_point(rng, spread=0.8)
        t = rng.uniform(0.2, 0.8)
        offset = 2.0 ** -rng.uniform(16, 26)
        c = [gm.exact(a[i]) + t * (gm.exact(b[i]) - gm.exact(a[i])) for i in range(4)]
        c[1] += offset * c[3]
        points = [a, b, tuple(F(float(v)) for v in c)]
        stream.add(gm.TOPO_LIST, points, rng.choice([1, 2, 3, 7]))
    # empty and discarded draws, and a pass end
    stream.add(gm.TOPO_STRIP, [], 0)
    stream.add(gm.TOPO_STRIP, quad, 0, discard=1)
    stream.pass_end(slot=2)
    stream.pass_end(slot=3, discard=1)


def error_draws(stream, rng, slots):
    quad = [clip_point(rng) for _ in range(4)]
    stream.add(gm.TOPO_STRIP, quad, 0)
    # last before count
    stream.add(gm.TOPO_STRIP, quad, 0, count=6)
    # count reached without last: the rest of the batch is left over for the next draw
    stream.add(gm.TOPO_LIST, quad + quad[:2], 1, count=3)
    stream.add(gm.TOPO_FAN, quad, 2)
    # lost vertices: the header's batch is missing, the next draw's is present
    stream.draws.append(Draw(topology=gm.TOPO_LIST, count=3, seq=stream.seq,
                             draw_id=stream.draw_id, slot=0))
    stream.seq += 1
    stream.draw_id += 1
    stream.add(gm.TOPO_STRIP, quad, 0)
    # a left-over vertex of an old draw in front of a good batch
    stream.stray([quad[0]], seq=(stream.seq - 3) & 0xFFFF)
    stream.add(gm.TOPO_LIST, quad[:3], 3)
    # sequence numbers wrapping through zero
    stream.seq = 0xFFFE
    for _ in range(4):
        stream.add(gm.TOPO_LIST, quad[:3], 0)
    random_draws(stream, rng, slots, 10)


def mesh_draws(stream, rng, slots, size):
    """Dense perspective meshes of sub-pixel triangles, drawn as strips."""
    slot = len(slots)
    slots.append(Slot(vx=0, vy=0, width=1920, height=1080, cull=gm.CULL_BACK, front_ccw=1))
    f = 1.0 / math.tan(math.radians(30))
    aspect = 1920 / 1080
    near, far = 0.5, 100.0

    def project(px, py, pz):
        w = pz
        x = px * f / aspect
        y = py * f
        z = (pz - near) * far / (far - near)
        return (F(x), F(y), F(z), F(w))

    meshes = []
    for mesh in range(4):
        tilt = rng.uniform(0.2, 1.2)
        depth = rng.uniform(2.0, 30.0)
        step = rng.uniform(0.3, 0.9) * depth / 1000.0 * (0.5, 1.0, 0.04, 0.004)[mesh]
        ox, oy = rng.uniform(-0.3, 0.3) * depth, rng.uniform(-0.2, 0.2) * depth

        def point(i, j):
            u, v = i * step, j * step
            return project(ox + u, oy + v * math.cos(tilt), depth + v * math.sin(tilt))

        strips = []
        for j in range(size):
            strip = []
            for i in range(size + 1):
                strip.append(point(i, j + 1))
                strip.append(point(i, j))
            if mesh == 1:
                strip = [(p[0] ^ 0x80000000,) + p[1:] for p in strip]
            strips.append((stream.draw_id, strip))
            stream.add(gm.TOPO_STRIP, strip, slot)
        meshes.append(strips)
    return meshes


SAMPLES = ((-2, -6), (6, -2), (-6, 2), (2, 6))


def snapped(slot, point):
    x, y, _, w = point
    rw = gm.recip(w)
    hw, hh = gm.halves(slot.width), gm.halves(slot.height)
    cx, cy = gm.halves(2 * slot.vx + slot.width), gm.halves(2 * slot.vy + slot.height)
    return (gm.snap(gm.add(gm.mul(gm.mul(x, rw), hw), cx)),
            gm.snap(gm.add(gm.mul(gm.mul(y, rw), hh), cy)))


def covered(tri):
    """Samples of a triangle under a tie rule that gives every edge point to one side only.
    Returns the samples and the orientation sign, or nothing for zero area."""
    (x0, y0), (x1, y1), (x2, y2) = tri
    area = (x1 - x0) * (y2 - y0) - (x2 - x0) * (y1 - y0)
    if area == 0:
        return set(), 0
    sign = 1 if area > 0 else -1
    if sign < 0:
        tri = [tri[0], tri[2], tri[1]]
    xs, ys = [p[0] for p in tri], [p[1] for p in tri]
    result = set()
    for px in range(min(xs) // 256 - 1, max(xs) // 256 + 2):
        for py in range(min(ys) // 256 - 1, max(ys) // 256 + 2):
            for k, (dx, dy) in enumerate(SAMPLES):
                sx, sy = px * 256 + 128 + 16 * dx, py * 256 + 128 + 16 * dy
                inside = True
                for i in range(3):
                    (ax, ay), (bx, by) = tri[i], tri[(i + 1) % 3]
                    ex, ey = bx - ax, by - ay
                    e = ex * (sy - ay) - ey * (sx - ax)
                    owner = ey > 0 or (ey == 0 and ex < 0)
                    if e < 0 or (e == 0 and not owner):
                        inside = False
                        break
                if inside:
                    result.add((px, py, k))
    return result, sign


def check_mesh_coverage(meshes, slot, result):
    """Every sample inside a front-facing mesh is covered by exactly one triangle that survives
    culling, and none outside it."""
    checked = 0
    for strips in meshes:
        ids = {draw_id for draw_id, _ in strips}
        winding = {}
        for _, strip in strips:
            points = [snapped(slot, p) for p in strip]
            for k in range(len(points) - 2):
                tri = [points[k], points[k + 1], points[k + 2]]
                if k % 2:
                    tri = [points[k], points[k + 2], points[k + 1]]
                samples, sign = covered(tri)
                for sample in samples:
                    winding[sample] = winding.get(sample, 0) + sign
        count = {}
        for t in result.tris:
            if t["kind"] == gm.ITEM_TRIANGLE and t["draw_id"] in ids:
                samples, _ = covered([(v[0], v[1]) for v in t["vertex"]])
                for sample in samples:
                    count[sample] = count.get(sample, 0) + 1
        for sample in set(winding) | set(count):
            want = max(winding.get(sample, 0), 0) if slot.front_ccw else \
                max(-winding.get(sample, 0), 0)
            if count.get(sample, 0) != want:
                raise AssertionError(f"sample {sample} covered {count.get(sample, 0)} times,"
                                     f" expected {want}")
        checked += sum(1 for v in winding.values() if v != 0)
    return checked


def nine_gon(slot, turn):
    """The plane u + v + s = 0 cuts the box of the six clip planes in a hexagon. A triangle in it
    whose edges cut off three alternate corners of the hexagon is clipped to nine vertices."""
    e1 = (1 / math.sqrt(2), -1 / math.sqrt(2), 0.0)
    e2 = (1 / math.sqrt(6), 1 / math.sqrt(6), -2 / math.sqrt(6))
    gx = 2.0 ** gm.guard_exponent(slot.width)
    gy = 2.0 ** gm.guard_exponent(slot.height)
    corners = []
    for k in range(3):
        angle = math.radians(60 + 120 * k + 3 * turn)
        radius = 1.8 * math.sqrt(2) * (0.88 + 0.02 * turn)
        u, v, s = (radius * (math.cos(angle) * e1[i] + math.sin(angle) * e2[i]) for i in range(3))
        w = (0.5, 1.0, 2.5)[k] * (1 + 0.3 * turn)
        corners.append((F(u * gx * w), F(v * gy * w), F((s + 1) / 2 * w), F(w)))
    return corners


def clip_draws(stream, rng, slots):
    """Triangles that cross the near, far and guard-band planes."""
    # a vertex exactly at w = 0 while the others are behind the eye, in every position
    zero = [(F(0.5), F(0.25), F(0.0), F(0.0)), (0, 0, 0, 0), (F(0.0), F(0.0), F(0.0), F(0.0))]
    behind = [(F(-1.0), F(0.5), F(-2.0), F(-1.0)), (F(1.0), F(-1.0), F(-2.0), F(-1.0))]
    for z in zero:
        for order in ((z, behind[0], behind[1]), (behind[0], z, behind[1]),
                      (behind[0], behind[1], z)):
            stream.add(gm.TOPO_LIST, list(order), 0)
    # a vertex at w = 0 on the near plane with the others in front
    front = [(F(-0.5), F(0.5), F(0.5), F(1.0)), (F(0.5), F(-0.5), F(0.25), F(1.0))]
    for z in zero:
        stream.add(gm.TOPO_LIST, [z] + front, 0)
        stream.add(gm.TOPO_LIST, [front[0], z, front[1]], 1)
    # a strip across the near plane, whose neighbours share every cut edge
    for slot in (0, 1, 2, 4):
        points = []
        for i in range(16):
            w = 0.5 + 0.3 * (i % 2)
            z = w * (-0.6 if (i // 2) % 2 else 0.7)
            points.append((F((-1.2 + 0.15 * i) * w), F((0.9 if i % 2 else -0.9) * w), F(z), F(w)))
        stream.add(gm.TOPO_STRIP, points, slot)
    # a fan around the eye, crossing the near plane and w = 0
    points = [(F(0.0), F(0.0), F(-0.2), F(0.1))]
    for k in range(13):
        angle = 2 * math.pi * k / 12
        points.append((F(2.0 * math.cos(angle)), F(2.0 * math.sin(angle)),
                       F(0.9 * math.sin(3 * angle)), F(0.6 + 0.8 * math.cos(angle))))
    stream.add(gm.TOPO_FAN, points, 0)
    stream.add(gm.TOPO_FAN, points, 6)
    for slot in (0, 1, 3, 6):
        for turn in range(4):
            corners = nine_gon(slots[slot], turn)
            stream.add(gm.TOPO_LIST, corners if turn % 2 == 0 else corners[::-1], slot)
    # large triangles through every plane
    for slot in (0, 3, 4, 6):
        stream.add(gm.TOPO_LIST, [(F(-3.0e5), F(-1.0e5), F(-0.5), F(1.0)),
                                  (F(3.0e5), F(-2.0e5), F(3.0), F(1.0)),
                                  (F(1.0e4), F(4.0e5), F(0.6), F(1.0))], slot)
    for _ in range(60):
        points = []
        for _ in range(3):
            w = rng.uniform(0.2, 3.0)
            points.append((F(rng.uniform(-1, 1) * 3.0e4 * w), F(rng.uniform(-1, 1) * 3.0e4 * w),
                           F(rng.uniform(-1.0, 2.0) * w), F(w)))
        stream.add(gm.TOPO_LIST, points, rng.choice([0, 3, 4, 6]))
    # random triangles near the eye, in strips so that neighbours share edges
    for _ in range(40):
        points = []
        for _ in range(rng.choice([3, 5, 8])):
            w = rng.uniform(-1.0, 2.0)
            points.append((F(rng.uniform(-2, 2)), F(rng.uniform(-2, 2)),
                           F(rng.uniform(-1.0, 2.0)), F(w)))
        stream.add(rng.choice([gm.TOPO_STRIP, gm.TOPO_FAN, gm.TOPO_LIST]), points,
                   rng.randrange(len(slots)))
    # a far-plane cut whose distance difference overflows, in every position
    huge = [(F(1000.0), F(0.0), F(2.0e38), F(1.0)), (F(0.0), F(0.0), F(5.0e37), F(3.0e38)),
            (F(-1000.0), F(500.0), F(0.5), F(1.0))]
    for turn in range(3):
        stream.add(gm.TOPO_LIST, huge[turn:] + huge[:turn], 0)
    # every cull mode on clipped triangles
    tri = [(F(-0.5), F(-0.5), F(-0.5), F(1.0)), (F(0.5), F(-0.5), F(0.5), F(1.0)),
           (F(0.0), F(0.5), F(0.5), F(1.0))]
    for slot in range(8):
        stream.add(gm.TOPO_LIST, tri + [tri[0], tri[2], tri[1]], slot)


def outside_depth_range(result, slots):
    """Every clipped vertex lies within its slot's depth range, give or take 2^-10."""
    for t in result.tris:
        if t["kind"] != gm.ITEM_TRIANGLE or not t["clipped"]:
            continue
        near, far = gm.exact(slots[t["slot"]].near), gm.exact(slots[t["slot"]].far)
        for v in t["vertex"]:
            z = gm.exact(v[2]) if not gm.nonfinite(v[2]) else None
            if z is None or not min(near, far) - Fraction(1, 1024) <= z <= \
                    max(near, far) + Fraction(1, 1024):
                raise AssertionError(f"draw {t['draw_id']}: clipped vertex with depth {v[2]:08x}"
                                     f" outside the depth range")


def shared_edges(result):
    """Clipped sub-triangles of one draw that share a cut edge carry the same vertex bits."""
    seen = {}
    matched = 0
    for t in result.tris:
        if t["kind"] != gm.ITEM_TRIANGLE or not t["clipped"]:
            continue
        for v in t["vertex"]:
            key = (t["draw_id"], v[0], v[1])
            if key in seen and seen[key][:2] == v[:2] and seen[key] != v:
                previous = seen[key]
                if previous[2:4] != v[2:4]:
                    raise AssertionError(f"shared vertex differs: {previous} and {v}")
            if key in seen:
                matched += 1
            seen[key] = v
    return matched


def reversed_draws(stream, slot, wanted, want_fan=True):
    """Strips (b, c, a, e) in which a is behind the near plane and c just in front of it, so the
    cut vertex on c-a snaps close to c. The first triangle's fan from its first vertex reverses a
    sub-triangle, and the second triangle shares the cut edge c-a. With want_fan clear, the
    second triangle is one whose snapped polygon has no usable fan."""
    found = []
    rng = random.Random(7)
    tries = 0
    while len(found) < wanted and tries < 20000:
        tries += 1
        b = (F(rng.uniform(-0.9, 0.9)), F(rng.uniform(-0.9, 0.9)), F(0.5), F(1.0))
        cx, cy = rng.uniform(-0.9, 0.9), rng.uniform(-0.9, 0.9)
        w = rng.uniform(0.5, 2.0)
        c = (F(cx * w), F(cy * w), F(w * 2.0 ** -rng.uniform(6, 14)), F(w))
        a = (F(rng.uniform(-0.9, 0.9)), F(rng.uniform(-0.9, 0.9)), F(-rng.uniform(0.1, 1.0)),
             F(1.0))
        # e mirrors b across c in clip space, so the strip does not fold over
        ex = 2 * cx - float(gm.exact(b[0])) + rng.uniform(-0.2, 0.2)
        ey = 2 * cy - float(gm.exact(b[1])) + rng.uniform(-0.2, 0.2)
        e = (F(ex), F(ey), F(0.5), F(1.0))
        model = gm.Model([slot])
        model.keep_polygons = True
        model.triangle(Draw(), slot, [Vertex(*v, handle=i) for i, v in enumerate((b, c, a))])
        moved = model.result.notes.get("fan_moved")
        model.triangle(Draw(), slot, [Vertex(*v, handle=i) for i, v in enumerate((c, e, a))])
        signs = {area_sign(points) for _, points in model.result.notes.get("polygons", [])}
        if moved and len(signs) == 1 and (not model.result.notes.get("no_fan")) == want_fan:
            found.append((b, c, a, e))
    for points in found:
        stream.add(gm.TOPO_STRIP, list(points), 0)
    return len(found), tries


def area_sign(points):
    area = sum(gm.cross(points[0], points[j], points[j + 1]) for j in range(1, len(points) - 1))
    return (area > 0) - (area < 0)


def polygon_coverage(result, exact=True):
    """Every sample is covered by the sent sub-triangles of a draw at most once. With exact set, it
    is covered as many times as the winding number of the draw's snapped polygons, computed from
    their first-vertex fans. Otherwise, for polygons that cross themselves, a sample must be covered
    where that winding number has the polygons' sign, and may be covered where it is zero."""
    winding = {}
    signs = {}
    for draw_id, points in result.notes.get("polygons", []):
        signs.setdefault(draw_id, set()).add(area_sign(points))
        for j in range(1, len(points) - 1):
            samples, sign = covered([points[0][:2], points[j][:2], points[j + 1][:2]])
            for sample in samples:
                key = (draw_id,) + sample
                winding[key] = winding.get(key, 0) + sign
    for draw_id, facing in signs.items():
        if len(facing) != 1 or 0 in facing:
            raise AssertionError(f"draw {draw_id} has polygons of mixed or zero area: {facing}")
    count = {}
    for t in result.tris:
        if t["kind"] == gm.ITEM_TRIANGLE:
            samples, _ = covered([(v[0], v[1]) for v in t["vertex"]])
            for sample in samples:
                key = (t["draw_id"],) + sample
                count[key] = count.get(key, 0) + 1
    checked = extra = 0
    for key in set(winding) | set(count):
        covers, turns = count.get(key, 0), winding.get(key, 0)
        if exact:
            good = covers == abs(turns) and covers <= 1
        else:
            good = covers <= 1 and (covers == 1 or turns * min(signs[key[0]]) <= 0)
            extra += covers == 1 and turns == 0
        if not good:
            raise AssertionError(f"sample {key} covered {covers} times, winding {turns}")
        checked += 1
    return checked, extra

def rate_draws(stream, length):
    """A long list, which measures assembly, a long strip, which measures projection, polygons of
    9 vertices and triangles cut by the near plane alone, which measure the clipper, and strips
    in which 1% and 5% of the triangles cross the near plane."""
    points = []
    for i in range(length):
        x = -0.9 + 1.8 * (i // 3) / (length // 3) + 0.002 * (i % 3 == 1)
        y = 0.002 if i % 3 == 2 else 0.0
        points.append((F(x), F(y), F(0.5), F(1.0 + 0.001 * i)))
    stream.add(gm.TOPO_LIST, points, 0)
    points = []
    for i in range(length):
        x = -0.9 + 1.8 * (i // 2) / (length // 2)
        y = 0.2 if i % 2 else -0.2
        points.append((F(x), F(y), F(0.5), F(1.0 + 0.001 * i)))
    stream.add(gm.TOPO_STRIP, points, 0)
    points = []
    for turn in range(40):
        points += nine_gon(base_slots()[0], turn % 4)
    stream.add(gm.TOPO_LIST, points, 0)
    # triangles that cross the near plane alone, back to back
    points = []
    for i in range(40):
        x = -0.8 + 0.04 * i
        points += [(F(x), F(-0.3), F(-0.25), F(1.0)), (F(x + 0.3), F(-0.2), F(0.5), F(1.0)),
                   (F(x + 0.1), F(0.4), F(0.5), F(1.0))]
    stream.add(gm.TOPO_LIST, points, 0)
    # strips whose every 300th or 60th vertex is behind the near plane, so that 1% or 5% of the
    # triangles cross it
    for period in (300, 60):
        points = []
        for i in range(length):
            x = -0.9 + 1.8 * (i // 2) / (length // 2)
            y = 0.2 if i % 2 else -0.2
            z = -0.2 if i % period == period // 2 else 0.5
            points.append((F(x), F(y), F(z), F(1.0 + 0.001 * i)))
        stream.add(gm.TOPO_STRIP, points, 0)


def write_outputs(prefix, stream, slots, result):
    def hexw(value, width=8):
        return format(value & ((1 << (4 * width)) - 1), f"0{width}x")

    with open(f"{prefix}draws.txt", "w") as out:
        for d in stream.draws:
            out.write(" ".join(hexw(v) for v in (d.topology, d.count, d.restart, d.discard,
                                                 d.pass_end, d.seq, d.draw_id, d.slot)) + "\n")
    with open(f"{prefix}vertices.txt", "w") as out:
        for v in stream.vertices:
            out.write(" ".join(hexw(c) for c in (v.x, v.y, v.z, v.w, v.handle, v.last, v.seq))
                      + "\n")
    with open(f"{prefix}prims.txt", "w") as out:
        for p in result.prims:
            words = [p["kind"], p["needs_clip"], p["slot"], p["draw_id"], *p["handle"]]
            for pos in p["pos"]:
                words += list(pos)
            out.write(" ".join(hexw(w) for w in words) + "\n")
    with open(f"{prefix}tris.txt", "w") as out:
        for t in result.tris:
            words = [t["kind"], t["front"], t["clipped"], t["slot"], t["draw_id"], *t["handle"]]
            for vertex in t["vertex"]:
                words += list(vertex)
            out.write(" ".join(hexw(w) for w in words) + "\n")
    with open(f"{prefix}expect.txt", "w") as out:
        values = [result.events[e] for e in gm.EVENTS] + [result.errors[e] for e in gm.ERRORS]
        values += [len(result.prims), len(result.tris), len(stream.draws), len(stream.vertices)]
        out.write(" ".join(hexw(v) for v in values) + "\n")


def cut_polygons(rng, count):
    """Snapped polygons for the fan and ear unit alone: small-grid polygons that cross or touch
    themselves, near-convex polygons with clustered vertices, and a few fixed cases."""
    polygons = [
        [(0, 0), (-1, 0), (100, 5), (0, 100), (-100, 5), (2, -1)],
        [(0, 0), (512, -512), (0, 512), (-512, -512)],
        [(0, 0), (512, 0), (256, 256), (512, 512), (0, 512), (256, 256)],
        [(23864, 20465), (39525, 33822), (44096, 38884), (23868, 20468)],
        [(1000, 0), (766, 643), (174, 985), (-500, 866), (-940, 342), (-938, 340), (-941, 343),
         (174, -985), (766, -643)],
        [(0, 0), (256, 0), (512, 0), (512, 512), (0, 512)],
    ]
    while len(polygons) < count:
        n = rng.randint(3, MAX_POLYGON)
        if rng.random() < 0.6:
            scale = rng.choice([1, 37, 1000])
            grid = rng.choice([3, 5, 8])
            points = [(rng.randint(-grid, grid) * scale, rng.randint(-grid, grid) * scale)
                      for _ in range(n)]
        else:
            radius = rng.choice([40, 400, 4000])
            angles = sorted(rng.uniform(0, 2 * math.pi) for _ in range(n))
            for k in range(1, n):
                if rng.random() < 0.4:
                    angles[k] = angles[k - 1] + rng.uniform(0, 3.0 / radius)
            points = [(round(radius * math.cos(a) + rng.uniform(-1, 1)),
                       round(radius * math.sin(a) * rng.choice([1, 0.05]) + rng.uniform(-1, 1)))
                      for a in angles]
        kept = []
        for point in points:
            if not kept or kept[-1] != point:
                kept.append(point)
        while len(kept) > 1 and kept[-1] == kept[0]:
            kept.pop()
        if len(kept) >= 3:
            polygons.append(kept)
    return polygons


def write_cut(rng, count):
    """Stimulus and expected pushes of the fan and ear unit. Each push is empty, last, front and
    the indices of its three corners."""
    paths = {}
    with open("cut_polygons.txt", "w") as stimulus, open("cut_expect.txt", "w") as expect:
        for number, points in enumerate(cut_polygons(rng, count)):
            cull = rng.choice([gm.CULL_NONE] * 5 + [gm.CULL_BACK, gm.CULL_FRONT])
            front_ccw = rng.randrange(2)
            n = len(points)
            words = [n, cull, front_ccw]
            for k in range(MAX_POLYGON):
                x, y = points[k] if k < n else (0, 0)
                words += [x & 0xFFFFFF, y & 0xFFFFFF]
            stimulus.write(" ".join(format(w, "x") for w in words) + "\n")
            area = sum(gm.cross(points[0], points[j], points[j + 1]) for j in range(1, n - 1))
            front = int((area > 0) == bool(front_ccw))
            pushes, culled = [], ""
            if area == 0:
                how, culled = "zero area", "degenerate"
                pushes.append((1, 1, 0, (0, 0, 0)))
            elif (cull == gm.CULL_BACK and not front) or (cull == gm.CULL_FRONT and front):
                how, culled = "facing", "facing"
                pushes.append((1, 1, 0, (0, 0, 0)))
            else:
                triangles, how = gm.cut_polygon(points, 1 if area > 0 else -1)
                pushes = [(0, 0, front, t) for t in triangles]
                if how == "ears culled":
                    culled = "degenerate"
                if how.startswith("ears") and how != "ears":
                    pushes.append((1, 1, front, (0, 0, 0)))
                else:
                    pushes[-1] = (0, 1, front, pushes[-1][3])
            paths[how.split()[0] if how.startswith("fan") and how != "fan 0" else how] = \
                paths.get(how.split()[0] if how.startswith("fan") and how != "fan 0" else how,
                          0) + 1
            if how.startswith("fan") or how.startswith("ears"):
                if fan_rejections(points, 1 if area > 0 else -1):
                    paths["fan refused for its pairs"] = paths.get("fan refused for its pairs",
                                                                   0) + 1
            if how.startswith("ears") and ear_rejections(points, 1 if area > 0 else -1):
                paths["ear refused for overlap"] = paths.get("ear refused for overlap", 0) + 1
            expect.write(f"{len(pushes)} {int(culled == 'degenerate')} {int(culled == 'facing')}"
                         + "".join(f" {e} {l} {f} {a:x} {b:x} {c:x}" for e, l, f, (a, b, c) in
                                   pushes) + "\n")
    return paths


def fan_rejections(points, sign):
    """Apexes whose fan triangles all have the polygon's sign or zero area but overlap."""
    n = len(points)
    refused = 0
    for k in range(n):
        fan = [(k, (k + j) % n, (k + j + 1) % n) for j in range(1, n - 1)]
        areas = [gm.cross(*[points[i] for i in t]) * sign for t in fan]
        if any(a < 0 for a in areas):
            continue
        kept = [t for t, a in zip(fan, areas) if a > 0]
        if all(gm.separated(points, sign, a, b) for a, b in itertools.combinations(kept, 2)):
            break
        refused += 1
    return refused


def ear_rejections(points, sign):
    """Ears, or the last three vertices, that qualify but for their overlap with an earlier
    sub-triangle."""
    remaining = list(range(len(points)))
    sent = []
    refused = 0
    while len(remaining) > 3:
        m = len(remaining)
        for index in range(m):
            p, i, q = remaining[index - 1], remaining[index], remaining[(index + 1) % m]
            corners = (points[p], points[i], points[q])
            if gm.cross(*corners) * sign <= 0:
                continue
            if any(all(gm.cross(a, b, points[v]) * sign >= 0 for a, b in
                       ((corners[0], corners[1]), (corners[1], corners[2]),
                        (corners[2], corners[0])))
                   for v in remaining if v not in (p, i, q)):
                continue
            if not all(gm.separated(points, sign, (p, i, q), other) for other in sent):
                refused += 1
                continue
            sent.append((p, i, q))
            remaining.remove(i)
            break
        else:
            return refused
    last = tuple(remaining)
    if gm.cross(*[points[k] for k in last]) * sign > 0 and \
            not all(gm.separated(points, sign, last, other) for other in sent):
        refused += 1
    return refused


def write_state(slots):
    if len(slots) > 8:
        raise ValueError("more than 8 slots")
    slots = slots + [Slot()] * (8 - len(slots))
    with open("state.txt", "w") as out:
        for s in slots:
            out.write(" ".join(format(v, "08x") for v in (
                s.vx, s.vy, s.width, s.height, s.near, s.far, s.cull, s.front_ccw,
                s.provoking_last)) + "\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("scenario",
                        choices=["basic", "errors", "mesh", "abort", "rate", "clip", "reversed",
                                 "nofan", "stray", "cut"])
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--draws", type=int, default=300)
    parser.add_argument("--no-coverage", action="store_true",
                        help="leave out the sample coverage check of the clipped strips")
    args = parser.parse_args()
    rng = random.Random(args.seed)

    batches = []
    if args.scenario == "cut":
        paths = write_cut(rng, 3000)
        print(f"cut: {paths}")
        for needed in ("fan 0", "fan", "ears", "ears left_out", "ears culled", "zero area",
                       "facing", "fan refused for its pairs", "ear refused for overlap"):
            if not paths.get(needed):
                raise AssertionError(f"no polygon took the path '{needed}'")
        return
    if args.scenario == "basic":
        slots = base_slots()
        stream = Stream(rng)
        directed_draws(stream, slots)
        random_draws(stream, rng, slots, args.draws)
        batches.append((stream, None))
    elif args.scenario == "errors":
        slots = base_slots()
        stream = Stream(rng)
        error_draws(stream, rng, slots)
        batches.append((stream, None))
    elif args.scenario == "mesh":
        slots = base_slots()[:4]
        stream = Stream(rng)
        meshes = mesh_draws(stream, rng, slots, size=24)
        batches.append((stream, None))
    elif args.scenario == "abort":
        slots = base_slots()
        first, second = Stream(rng), Stream(rng)
        random_draws(first, rng, slots, 60)
        second.seq, second.draw_id = 0x4000, 0x4000
        random_draws(second, rng, slots, 60)
        batches = [(first, "b1_"), (second, "b2_")]
    elif args.scenario == "stray":
        slots = base_slots()
        stream = Stream(rng)
        stray_draws(stream, rng, slots)
        batches.append((stream, None))
    elif args.scenario == "clip":
        slots = base_slots()
        stream = Stream(rng)
        clip_draws(stream, rng, slots)
        batches.append((stream, None))
    elif args.scenario in ("reversed", "nofan"):
        slots = [Slot(vx=0, vy=0, width=256, height=256, cull=gm.CULL_NONE)]
        stream = Stream(rng)
        found, tries = reversed_draws(stream, slots[0], 12 if args.scenario == "reversed" else 10,
                                      want_fan=args.scenario == "reversed")
        print(f"reversed: {found} polygons with a moved fan in {tries} tries")
        if found == 0:
            raise AssertionError("no polygon with a moved fan found")
        batches.append((stream, None))
    else:
        slots = base_slots()
        stream = Stream(rng)
        rate_draws(stream, 3000)
        batches.append((stream, None))

    write_state(slots)
    for stream, prefix in batches:
        model = gm.Model(slots)
        model.keep_polygons = args.scenario in ("reversed", "nofan")
        result = model.run(stream.draws, stream.vertices)
        notes = result.notes
        if notes["visible_culled_early"]:
            raise AssertionError("assembly culled a triangle whose exact facing is kept")
        if args.scenario == "mesh":
            front = sum(1 for t in result.tris if t["kind"] == gm.ITEM_TRIANGLE)
            print(f"mesh: {front} visible triangles, {notes['flipped_by_snap']} flipped by"
                  f" snapping, {notes['decisive']} decisive determinants,"
                  f" {notes['snapped_front_lost']} culled in assembly that snap to the kept facing")
            if notes["snapped_front_lost"]:
                raise AssertionError("assembly culled a triangle that snaps to the kept facing")
            samples = check_mesh_coverage(meshes, slots[-1], result)
            print(f"mesh: {samples} samples inside the meshes, each covered exactly once")
        if args.scenario in ("clip", "reversed", "nofan"):
            sizes = notes.pop("clip_sizes", [])
            print(f"clip: {len(sizes)} clipped, largest polygon {max(sizes, default=0)} vertices,"
                  f" {notes.get('fan_moved', 0)} fans moved, {notes.get('no_fan', 0)} without a"
                  f" fan, {shared_edges(result)} shared vertices,"
                  f" {sizes.count(MAX_POLYGON)} of {MAX_POLYGON} vertices")
            if args.scenario == "clip" and sizes.count(MAX_POLYGON) == 0:
                raise AssertionError(f"no polygon of {MAX_POLYGON} vertices")
            outside_depth_range(result, slots)
            if args.scenario in ("reversed", "nofan") and not args.no_coverage:
                checked, extra = polygon_coverage(result, exact=args.scenario == "reversed")
                print(f"coverage: {checked} samples checked, {extra} covered where the snapped"
                      f" polygons wind zero times")
        write_outputs(prefix or "", stream, slots, result)
        notes.pop("clip_sizes", None)
        notes.pop("polygons", None)
        print(f"{prefix or ''}events {result.events} errors {result.errors} notes {notes}")


if __name__ == "__main__":
    main()
