"""Model of primitive assembly and projection, written from the geometry chapter of the
specification. Every binary32 operation goes through softfloatpy, exact parts use integers."""

import itertools
from dataclasses import dataclass, field
from fractions import Fraction

import softfloatpy as sf

RNE = sf.RoundingMode.NEAR_EVEN
sf.set_rounding_mode(RNE)

TOPO_LIST, TOPO_STRIP, TOPO_FAN = 0, 1, 2
CULL_NONE, CULL_FRONT, CULL_BACK, CULL_BOTH = 0, 1, 2, 3
ITEM_TRIANGLE, ITEM_DRAW_END, ITEM_PASS_END = 0, 1, 2
RESTART_HANDLE = 0xFFFFFFFF
ONE = 0x3F800000
FIX_MIN, FIX_MAX = -(1 << 23), (1 << 23) - 1
GUARD = 16384 * 256


def f32(bits):
    return sf.Float32.from_bytes((bits & 0xFFFFFFFF).to_bytes(4, "big"))


def bits(value):
    return int.from_bytes(value.to_bytes(), "big")


def add(a, b):
    return bits(sf.f32_add(f32(a), f32(b)))


def sub(a, b):
    return bits(sf.f32_sub(f32(a), f32(b)))


def mul(a, b):
    return bits(sf.f32_mul(f32(a), f32(b)))


def recip(a):
    return bits(sf.f32_div(f32(ONE), f32(a)))


def absolute(a):
    return a & 0x7FFFFFFF


def from_float(value):
    return bits(sf.Float32.from_float(value))


def exponent(a):
    return (a >> 23) & 0xFF


def nonfinite(a):
    return exponent(a) == 0xFF


def key(a):
    magnitude = a & 0x7FFFFFFF
    return -magnitude if a >> 31 else magnitude


def less(a, b):
    return key(a) < key(b)


def exact(a):
    """Exact rational value of a finite binary32."""
    sign = -1 if a >> 31 else 1
    e = exponent(a)
    frac = a & 0x7FFFFF
    if e == 0:
        return sign * Fraction(frac, 1 << 149)
    return sign * Fraction((1 << 23) | frac) * Fraction(2) ** (e - 150)


def snap(a):
    scaled = sf.f32_mul(f32(a), f32(0x43800000))
    value = sf.f32_to_i32(scaled, RNE, False).to_int()
    return max(FIX_MIN, min(FIX_MAX, value))


def guard_exponent(size):
    result = 0
    for k in range(1, 15):
        if (size << k) <= 16384:
            result = k
    return result


def beyond_guard(value, w, k):
    return (value & 0x7FFFFFFF) > ((((w >> 23) & 0xFF) + k) << 23 | (w & 0x7FFFFF))


def usable(value):
    return (value & 0x7FFFFFFF) == 0 or exponent(value) >= 64


def halves(n):
    return from_float(n / 2.0)


@dataclass
class Slot:
    vx: int = 0
    vy: int = 0
    width: int = 256
    height: int = 256
    near: int = 0
    far: int = ONE
    cull: int = CULL_NONE
    front_ccw: int = 1
    provoking_last: int = 0


@dataclass
class Draw:
    topology: int = TOPO_LIST
    count: int = 0
    restart: int = 0
    discard: int = 0
    pass_end: int = 0
    seq: int = 0
    draw_id: int = 0
    slot: int = 0


@dataclass
class Vertex:
    x: int
    y: int
    z: int
    w: int
    handle: int
    last: int = 0
    seq: int = 0


@dataclass
class Result:
    prims: list = field(default_factory=list)
    tris: list = field(default_factory=list)
    events: dict = field(default_factory=dict)
    errors: dict = field(default_factory=dict)
    notes: dict = field(default_factory=dict)


EVENTS = ["tri_assembled", "tri_culled_nonfinite", "tri_culled_frustum", "tri_culled_degenerate",
          "tri_culled_facing", "tri_needs_clip"]
ERRORS = ["vertex_count"]
MAX_POLYGON = 9
BARY = [(0, 0), (ONE, 0), (0, ONE)]


def vertex_flags(v, slot):
    neg_w = v.w ^ 0x80000000
    outcode = [less(v.x, neg_w), less(v.w, v.x), less(v.y, neg_w), less(v.w, v.y),
               less(v.z, 0), less(v.w, v.z)]
    needs_clip = (v.w >> 31) == 1 or exponent(v.w) == 0 or outcode[4] or outcode[5] \
        or beyond_guard(v.x, v.w, guard_exponent(slot.width)) \
        or beyond_guard(v.y, v.w, guard_exponent(slot.height))
    return {
        "nonfinite": any(nonfinite(c) for c in (v.x, v.y, v.z, v.w)),
        "outcode": outcode,
        "needs_clip": needs_clip,
        "usable": usable(v.y) and usable(v.w),
    }


def determinant(tri):
    """Binary32 determinant D and its bound T, in the order of the specification."""
    p, q = [], []
    for i in range(3):
        j, k = (i + 1) % 3, (i + 2) % 3
        m = mul(tri[j].y, tri[k].w)
        n = mul(tri[k].y, tri[j].w)
        a = sub(m, n)
        s = add(absolute(m), absolute(n))
        p.append(mul(tri[i].x, a))
        q.append(mul(absolute(tri[i].x), s))
    return add(add(p[0], p[1]), p[2]), add(add(q[0], q[1]), q[2])


def decisive(tri, det, bound):
    if not all(usable(v.y) and usable(v.w) for v in tri):
        return False
    if nonfinite(det) or nonfinite(bound):
        return False
    return exponent(det) >= 27 and exponent(det) + 19 >= exponent(bound)


def exact_determinant(tri):
    total = Fraction(0)
    for i in range(3):
        j, k = (i + 1) % 3, (i + 2) % 3
        total += exact(tri[i].x) * (exact(tri[j].y) * exact(tri[k].w)
                                    - exact(tri[k].y) * exact(tri[j].w))
    return total


class Model:
    def __init__(self, slots):
        self.slots = slots
        self.keep_polygons = False
        self.result = Result(events={e: 0 for e in EVENTS}, errors={e: 0 for e in ERRORS},
                             notes={"decisive": 0, "early_facing": 0, "flipped_by_snap": 0,
                                    "visible_culled_early": 0, "snapped_front_lost": 0})

    def count(self, name):
        self.result.events[name] += 1

    # assembly
    def run(self, draws, vertices):
        queue = list(vertices)
        position = 0
        # seq of the newest discarded draw, whose vertices and older ones are dropped silently
        mark = None

        def behind_mark(v):
            if mark is None:
                return False
            m = (v.seq - mark) & 0xFFFF
            return m == 0 or m >= 0x8000

        for draw in draws:
            if draw.pass_end:
                if not draw.discard:
                    self.emit_marker(ITEM_PASS_END, draw)
                continue
            # a discarded draw waits for no vertex
            if draw.discard:
                mark = draw.seq
                continue
            slot = self.slots[draw.slot]
            taken = 0
            logged = False
            assembled = []
            ended = draw.count == 0
            while not ended:
                if position >= len(queue):
                    raise ValueError(f"draw {draw.draw_id} runs out of vertices")
                v = queue[position]
                diff = (v.seq - draw.seq) & 0xFFFF
                if diff == 0:
                    position += 1
                    taken += 1
                    if not behind_mark(v):
                        mark = None
                    reached = taken == draw.count
                    if bool(v.last) != reached and not logged:
                        self.result.errors["vertex_count"] += 1
                        logged = True
                    assembled.append(v)
                    ended = bool(v.last) or reached
                elif behind_mark(v):
                    position += 1
                elif 1 <= diff < 0x8000:
                    if not logged:
                        self.result.errors["vertex_count"] += 1
                        logged = True
                    ended = True
                else:
                    position += 1
                    mark = None
                    if not logged:
                        self.result.errors["vertex_count"] += 1
                        logged = True
            self.assemble(draw, slot, assembled)
            self.emit_marker(ITEM_DRAW_END, draw)
        while position < len(queue) and behind_mark(queue[position]):
            position += 1
        if position != len(queue):
            raise ValueError("vertices left over after the last draw")
        return self.result

    def emit_marker(self, kind, draw):
        self.result.prims.append({"kind": kind, "needs_clip": 0, "slot": draw.slot,
                                  "draw_id": draw.draw_id, "handle": [0, 0, 0],
                                  "pos": [(0, 0, 0, 0)] * 3})
        self.result.tris.append({"kind": kind, "front": 0, "clipped": 0, "slot": draw.slot,
                                 "draw_id": draw.draw_id, "handle": [0, 0, 0],
                                 "vertex": [(0, 0, 0, 0, 0, 0)] * 3})

    def assemble(self, draw, slot, vertices):
        run = []
        for v in vertices:
            if draw.restart and v.handle == RESTART_HANDLE:
                run = []
                continue
            run.append(v)
            k = len(run) - 3
            if draw.topology == TOPO_LIST:
                if len(run) % 3 != 0:
                    continue
                a, b, c = run[-3], run[-2], run[-1]
                provoking = 2 if slot.provoking_last else 0
            elif draw.topology == TOPO_STRIP:
                if k < 0:
                    continue
                if k % 2 == 0:
                    a, b, c = run[k], run[k + 1], run[k + 2]
                    provoking = 2 if slot.provoking_last else 0
                else:
                    a, b, c = run[k], run[k + 2], run[k + 1]
                    provoking = 1 if slot.provoking_last else 0
            else:
                if k < 0:
                    continue
                a, b, c = run[0], run[k + 1], run[k + 2]
                provoking = 2 if slot.provoking_last else 1
            wound = [a, b, c]
            tri = [wound[(provoking + i) % 3] for i in range(3)]
            self.triangle(draw, slot, tri)

    def triangle(self, draw, slot, tri):
        self.count("tri_assembled")
        flags = [vertex_flags(v, slot) for v in tri]
        if any(f["nonfinite"] for f in flags):
            self.count("tri_culled_nonfinite")
            return
        if any(all(f["outcode"][i] for f in flags) for i in range(6)):
            self.count("tri_culled_frustum")
            return
        same = lambda u, v: (u.x, u.y, u.w) == (v.x, v.y, v.w)
        if same(tri[0], tri[1]) or same(tri[1], tri[2]) or same(tri[2], tri[0]):
            self.count("tri_culled_degenerate")
            return
        if slot.cull == CULL_BOTH:
            self.count("tri_culled_facing")
            return
        det, bound = determinant(tri)
        sure = decisive(tri, det, bound)
        exact_det = exact_determinant(tri)
        if sure:
            self.result.notes["decisive"] += 1
            # the bound must make the sign certain
            if exact_det == 0 or (exact_det > 0) != (det >> 31 == 0):
                raise AssertionError(f"determinant bound unsafe for {tri}")
        if slot.cull in (CULL_FRONT, CULL_BACK) and sure:
            ccw = det >> 31 == 0
            front = ccw == bool(slot.front_ccw)
            if front == (slot.cull == CULL_FRONT):
                self.result.notes["early_facing"] += 1
                exact_front = (exact_det > 0) == bool(slot.front_ccw) and exact_det != 0
                if exact_front != (slot.cull == CULL_FRONT):
                    self.result.notes["visible_culled_early"] += 1
                snapped = self.snapped_front(slot, tri)
                if snapped is not None and snapped != (slot.cull == CULL_FRONT):
                    self.result.notes["snapped_front_lost"] += 1
                self.count("tri_culled_facing")
                return
        needs_clip = any(f["needs_clip"] for f in flags)
        self.result.prims.append({
            "kind": ITEM_TRIANGLE, "needs_clip": int(needs_clip), "slot": draw.slot,
            "draw_id": draw.draw_id, "handle": [v.handle for v in tri],
            "pos": [(v.x, v.y, v.z, v.w) for v in tri]})
        self.project(draw, slot, tri, needs_clip, exact_det)

    # projection
    def project(self, draw, slot, tri, needs_clip, exact_det):
        out = None if needs_clip else [project_vertex(slot, v) for v in tri]
        if out is None or any(not (-GUARD <= c < GUARD) for o in out for c in o[:2]):
            self.count("tri_needs_clip")
            self.clip(draw, slot, tri)
            return
        (x0, y0, _, _), (x1, y1, _, _), (x2, y2, _, _) = out
        area = (x1 - x0) * (y2 - y0) - (x2 - x0) * (y1 - y0)
        if area != 0 and exact_det != 0 and (area > 0) != (exact_det > 0):
            self.result.notes["flipped_by_snap"] += 1
        if area == 0:
            self.count("tri_culled_degenerate")
            return
        front = (area > 0) == bool(slot.front_ccw)
        if facing_culled(slot, front):
            self.count("tri_culled_facing")
            return
        self.result.tris.append({
            "kind": ITEM_TRIANGLE, "front": int(front), "clipped": 0, "slot": draw.slot,
            "draw_id": draw.draw_id, "handle": [v.handle for v in tri],
            "vertex": [out[i] + BARY[i] for i in range(3)]})

    def clip(self, draw, slot, tri):
        polygon = clip_polygon(slot, tri)
        self.result.notes.setdefault("clip_sizes", []).append(0 if polygon is None
                                                              else len(polygon))
        if polygon is None:
            self.count("tri_culled_degenerate")
            return
        points = []
        for v in polygon:
            x, y, z, rw = project_vertex(slot, Vertex(*v[:4], handle=0))
            x = max(-GUARD, min(GUARD - 1, x))
            y = max(-GUARD, min(GUARD - 1, y))
            if points and (x, y) == points[-1][:2]:
                continue
            points.append((x, y, z, rw, v[4], v[5]))
        if len(points) > 1 and points[-1][:2] == points[0][:2]:
            points.pop()
        n = len(points)
        area = sum(cross(points[0], points[j], points[j + 1]) for j in range(1, n - 1))
        if self.keep_polygons:
            self.result.notes.setdefault("polygons", []).append((draw.draw_id, points))
        if n < 3 or area == 0:
            self.count("tri_culled_degenerate")
            return
        front = (area > 0) == bool(slot.front_ccw)
        if facing_culled(slot, front):
            self.count("tri_culled_facing")
            return
        triangles, how = cut_polygon(points, 1 if area > 0 else -1)
        notes = {"fan": ["fan_moved"], "ears": ["no_fan"], "ears left_out": ["no_fan", "last_left_out"],
                 "ears culled": ["no_fan", "no_ear"]}.get(how, [] if how == "fan 0" else ["fan_moved"])
        for name in notes:
            self.result.notes[name] = self.result.notes.get(name, 0) + 1
        if how == "ears culled":
            self.count("tri_culled_degenerate")
        for corners in triangles:
            self.result.tris.append({
                "kind": ITEM_TRIANGLE, "front": int(front), "clipped": 1, "slot": draw.slot,
                "draw_id": draw.draw_id, "handle": [v.handle for v in tri],
                "vertex": [points[k] for k in corners]})

    def snapped_front(self, slot, tri):
        if any(vertex_flags(v, slot)["needs_clip"] for v in tri):
            return None
        hw, hh = halves(slot.width), halves(slot.height)
        cx, cy = halves(2 * slot.vx + slot.width), halves(2 * slot.vy + slot.height)
        points = []
        for v in tri:
            rw = recip(v.w)
            points.append((snap(add(mul(mul(v.x, rw), hw), cx)),
                           snap(add(mul(mul(v.y, rw), hh), cy))))
        (x0, y0), (x1, y1), (x2, y2) = points
        area = (x1 - x0) * (y2 - y0) - (x2 - x0) * (y1 - y0)
        if area == 0:
            return None
        return (area > 0) == bool(slot.front_ccw)


def facing_culled(slot, front):
    return slot.cull == CULL_BOTH or (slot.cull == CULL_FRONT and front) or \
        (slot.cull == CULL_BACK and not front)


def cut_polygon(points, sign):
    """Sub-triangles of a snapped polygon as vertex indices, and how they were found: "fan k" for
    the fan of apex k, else "ears" when the cut is complete, "ears left_out" when the last three
    vertices are left out and "ears culled" when no ear qualifies."""
    n = len(points)
    for k in range(n):
        fan = [(k, (k + j) % n, (k + j + 1) % n) for j in range(1, n - 1)]
        areas = [cross(*[points[i] for i in t]) * sign for t in fan]
        if any(a < 0 for a in areas):
            continue
        kept = [t for t, a in zip(fan, areas) if a > 0]
        if all(separated(points, sign, one, other)
               for one, other in itertools.combinations(kept, 2)):
            return kept, f"fan {k}"

    # ear clipping
    remaining = list(range(n))
    sent = []
    while len(remaining) > 3:
        m = len(remaining)
        for index in range(m):
            p, i, q = remaining[index - 1], remaining[index], remaining[(index + 1) % m]
            if cross(points[p], points[i], points[q]) * sign <= 0:
                continue
            if any(all(cross(a, b, points[v]) * sign >= 0 for a, b in
                       ((points[p], points[i]), (points[i], points[q]), (points[q], points[p])))
                   for v in remaining if v not in (p, i, q)):
                continue
            if not all(separated(points, sign, (p, i, q), other) for other in sent):
                continue
            sent.append((p, i, q))
            remaining.remove(i)
            break
        else:
            return sent, "ears culled"
    last = tuple(remaining)
    if cross(*[points[k] for k in last]) * sign > 0 and \
            all(separated(points, sign, last, other) for other in sent):
        return sent + [last], "ears"
    return sent, "ears left_out"


def separated(points, sign, first, second):
    """Two triangles of the polygon's sign, given by vertex indices, whose interiors do not meet:
    one of their six edges has the other triangle on its outer side or on its line."""
    for one, other in ((first, second), (second, first)):
        for k in range(3):
            a, b = points[one[k]], points[one[(k + 1) % 3]]
            if all(cross(a, b, points[v]) * sign <= 0 for v in other):
                return True
    return False


def cross(a, b, c):
    return (b[0] - a[0]) * (c[1] - a[1]) - (c[0] - a[0]) * (b[1] - a[1])


def project_vertex(slot, v):
    hw, hh = halves(slot.width), halves(slot.height)
    cx, cy = halves(2 * slot.vx + slot.width), halves(2 * slot.vy + slot.height)
    dz = sub(slot.far, slot.near)
    rw = recip(v.w)
    xw = add(mul(mul(v.x, rw), hw), cx)
    yw = add(mul(mul(v.y, rw), hh), cy)
    zw = add(mul(mul(v.z, rw), dz), slot.near)
    return (snap(xw), snap(yw), zw, rw)


def inside(distance):
    return distance >> 31 == 0 or distance & 0x7FFFFFFF == 0


def plane_distance(plane, v, scale_x, scale_y):
    x, y, z, w = v[:4]
    if plane == 0:
        return z
    if plane == 1:
        return sub(w, z)
    if plane in (2, 3):
        m, c = mul(w, scale_x), x
    else:
        m, c = mul(w, scale_y), y
    return add(m, c) if plane % 2 == 0 else sub(m, c)


def huge(distance):
    """At least 2^127 in magnitude, an infinity or a NaN, where a distance difference can overflow."""
    return distance & 0x7F000000 == 0x7F000000


def intersect(start, end, d_start, d_end):
    t = mul(d_start, recip(sub(d_start, d_end)))
    return tuple(add(a, mul(t, sub(b, a))) for a, b in zip(start, end))


def clip_polygon(slot, tri):
    """Clip-space polygon (x, y, z, w, bary0, bary1) of a triangle, or None when it is culled."""
    scale_x = from_float(2.0 ** guard_exponent(slot.width))
    scale_y = from_float(2.0 ** guard_exponent(slot.height))
    polygon = [(v.x, v.y, v.z, v.w) + BARY[i] for i, v in enumerate(tri)]
    for plane in range(6):
        d = [plane_distance(plane, v, scale_x, scale_y) for v in polygon]
        keep = [inside(x) for x in d]
        if all(keep):
            continue
        if not any(keep):
            return None
        n = len(polygon)
        result = []
        for i in range(n):
            j = (i + 1) % n
            if keep[i]:
                result.append(polygon[i])
            if keep[i] != keep[j]:
                a, b = (i, j) if keep[i] else (j, i)
                if not (huge(d[a]) or huge(d[b])) and d[b] & 0x7FFFFFFF < d[a] & 0x7FFFFFFF:
                    a, b = b, a
                result.append(intersect(polygon[a], polygon[b], d[a], d[b]))
        if len(result) > MAX_POLYGON:
            return None
        polygon = result
    for v in polygon:
        x, y, z, w = v[:4]
        if w >> 31 or exponent(w) in (0, 0xFF) or any(nonfinite(c) for c in (x, y, z)):
            return None
    return polygon
