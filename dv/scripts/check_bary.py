#!/usr/bin/env python3
"""Dispatched barycentrics against float64, within the bound of the numerics specification."""
import struct
import sys

import numpy as np

Q_MIN = 2.0 ** -126
Q_MAX = float(np.finfo(np.float32).max)


def f32(text):
    return struct.unpack('<f', struct.pack('<I', int(text, 16)))[0]


def area(ax, ay, bx, by, cx, cy):
    return (bx - ax) * (cy - ay) - (cx - ax) * (by - ay)


def limit_q(q):
    # setup's limits: small, negative or NaN to 2^-126, infinity to the largest binary32
    if np.isnan(q) or q < Q_MIN:
        return Q_MIN
    return min(q, Q_MAX)


def limit_b(b):
    return 0.0 if np.isnan(b) else min(max(b, 0.0), 1.0)


# A clipped vertex's barycentrics, taken through the original clip-space triangle and the
# viewport, must land within this many 1/256 pixel units of its snapped position. The
# specification states no bound for this, so one pixel only catches barycentrics that belong
# to another vertex or triangle, not the clipper's rounding.
TRACE_TOLERANCE = 256
FIX_MIN = -16384 * 256
FIX_MAX = 16384 * 256 - 1


def trace_vertex(b, original, viewport, snapped):
    """Distance in 1/256 pixel from the snapped vertex to its barycentrics in the original."""
    weights = np.array([1.0 - b[0] - b[1], b[0], b[1]], dtype=np.float64)
    point = weights @ np.array(original, dtype=np.float64)
    if not np.all(np.isfinite(point)) or point[2] <= 0.0:
        return None
    vx, vy, vw, vh = viewport
    window = [(point[0] / point[2] * (vw / 2.0) + vx + vw / 2.0) * 256.0,
              (point[1] / point[2] * (vh / 2.0) + vy + vh / 2.0) * 256.0]
    window = [min(max(c, FIX_MIN), FIX_MAX) for c in window]
    return max(abs(window[0] - snapped[0]), abs(window[1] - snapped[1]))


def parse(path):
    try:
        with open(path) as f:
            lines = f.read().splitlines()
    except OSError as e:
        sys.exit(f'FAIL cannot read {path}: {e}')
    if not lines or lines[0] != 'barycentrics 1':
        sys.exit(f'FAIL {path}: no header line')
    if not lines[-1].startswith('end '):
        sys.exit(f'FAIL {path}: no end line, the dump is cut off')
    quads = []
    for number, line in enumerate(lines[1:-1], start=2):
        words = line.split()
        if words[0] == 'untraced':
            sys.exit(f'FAIL {path}:{number}: triangle of a dispatched quad not found: {line}')
        if (words[0], len(words)) not in (('quad', 27), ('clipped', 40)):
            sys.exit(f'FAIL {path}:{number}: unparsable line: {line}')
        try:
            draw, qx, qy = (int(w) for w in words[1:4])
            x = [int(words[4 + 3 * v]) for v in range(3)]
            y = [int(words[5 + 3 * v]) for v in range(3)]
            q = [f32(words[6 + 3 * v]) for v in range(3)]
            b = [[f32(words[13 + 2 * v + k]) for k in range(2)] for v in range(3)]
            bary = [[words[19 + 2 * p + k] for k in range(2)] for p in range(4)]
            origin = None
            if words[0] == 'clipped':
                original = [[f32(words[27 + 3 * v + c]) for c in range(3)] for v in range(3)]
                viewport = [int(w) for w in words[36:40]]
                origin = (original, viewport)
        except ValueError:
            sys.exit(f'FAIL {path}:{number}: unparsable line: {line}')
        quads.append((number, draw, qx, qy, x, y, q, b, bary, origin))
    try:
        count = int(lines[-1].split()[1])
    except (IndexError, ValueError):
        sys.exit(f'FAIL {path}: unparsable end line')
    if count != len(quads):
        sys.exit(f'FAIL {path}: {len(quads)} quads, the end line says {count}')
    return quads


def main():
    if len(sys.argv) != 2:
        sys.exit('usage: check_bary.py DUMP')
    quads = parse(sys.argv[1])
    checked = outside = failures = clipped = 0
    for number, draw, qx, qy, x, y, q, b, bary, origin in quads:
        if origin is not None:
            clipped += 1
            for v in range(3):
                distance = trace_vertex(b[v], *origin, (x[v], y[v]))
                if distance is None or distance > TRACE_TOLERANCE:
                    failures += 1
                    print(f'line {number}: draw {draw} quad ({qx}, {qy}) vertex {v} with '
                          f'barycentrics {b[v]} is {distance} units from its snapped position '
                          f'in the original triangle')
        s = area(x[0], y[0], x[1], y[1], x[2], y[2])
        if s == 0:
            print(f'line {number}: draw {draw} quad ({qx}, {qy}) has a zero-area triangle')
            failures += 1
            continue
        qf = np.array([limit_q(v) for v in q], dtype=np.float64)
        bf = np.array([[limit_b(v) for v in row] for row in b], dtype=np.float64)
        ratio = qf.max() / qf.min()
        for p in range(4):
            cx = 256 * (2 * qx + p % 2) + 128
            cy = 256 * (2 * qy + p // 2) + 128
            # lambda_i from the exact edge opposite vertex i
            edges = [area(cx, cy, x[(i + 1) % 3], y[(i + 1) % 3], x[(i + 2) % 3], y[(i + 2) % 3])
                     for i in range(3)]
            if any(e * s < 0 for e in edges):
                outside += 1
                continue
            lam = np.array(edges, dtype=np.float64) / np.float64(s)
            denominator = np.sum(lam * qf)
            for k in range(2):
                b64 = np.sum(lam * bf[:, k] * qf) / denominator
                bound = 2.0 ** -21 * abs(b64) + 2.0 ** -37 * ratio
                got = np.float64(f32(bary[p][k]))
                checked += 1
                if not np.isfinite(got) or abs(got - b64) > bound:
                    failures += 1
                    if failures <= 10:
                        print(f'line {number}: draw {draw} quad ({qx}, {qy}) pixel {p} '
                              f'barycentric {k}: {bary[p][k]} = {float(got)!r}, float64 {float(b64)!r}, '
                              f'bound {bound:.3g}')
    print(f'{len(quads)} quads ({clipped} of clipped triangles), {checked} barycentrics inside '
          f'their triangle checked, {outside} pixel centers outside left to the bit-exact check')
    if failures:
        sys.exit(f'FAIL {failures} barycentrics outside the bound')
    print('PASS barycentrics')


if __name__ == '__main__':
    main()
