Geometry path
=============

Primitive assembly (``fsn_pa``) turns draw headers from the command front end and the vertex stream
from the shader cluster into triangles in clip space, culls what can be decided there, and marks the
triangles that need clipping. Projection (``fsn_clip``) takes each triangle to window space, snaps
it to the 16.8 fixed-point grid and makes the final facing and degeneracy decisions. A triangle
that needs clipping is cut in clip space into a convex polygon, which is projected, snapped and sent
as a fan of sub-triangles. Both units keep submission order, and the in-band markers
(``ITEM_DRAW_END`` and ``ITEM_PASS_END``) leave in order with the triangles.

Binary32 arithmetic is IEEE 754 round to nearest even, with no fused operation. ``fl(a op b)``
denotes one such rounding. Subnormal inputs and results are kept (no flush to zero). Comparisons of
binary32 values are exact, and ``+0`` equals ``-0`` in them.

Interfaces
----------

.. list-table:: ``fsn_pa`` ports
   :header-rows: 1

   * - port
     - direction
     - description
   * - ``draw_valid_i``, ``draw_i``, ``draw_ready_o``
     - in
     - draw headers (``fsn_draw_t``), one per draw
   * - ``vertex_valid_i``, ``vertex_i``, ``vertex_ready_o``
     - in
     - vertices (``fsn_vertex_t``), matched to draws by ``seq``
   * - ``state_i``
     - in
     - geometry state of every slot, read through the draw's ``slot``
   * - ``ctrl_i``
     - in
     - ``abort`` is used, other fields are ignored
   * - ``prim_valid_o``, ``prim_o``, ``prim_ready_i``
     - out
     - triangles and markers (``fsn_prim_t``)
   * - ``err_valid_o``, ``err_o``
     - out
     - one-cycle error pulses
   * - ``events_o``, ``status_o``
     - out
     - event counts and ``idle``

.. list-table:: ``fsn_clip`` ports
   :header-rows: 1

   * - port
     - direction
     - description
   * - ``prim_valid_i``, ``prim_i``, ``prim_ready_o``
     - in
     - triangles and markers from assembly
   * - ``state_i``, ``ctrl_i``
     - in
     - as for ``fsn_pa``
   * - ``triangle_valid_o``, ``triangle_o``, ``triangle_ready_i``
     - out
     - window-space triangles and markers (``fsn_tri_t``)
   * - ``err_valid_o``, ``err_o``
     - out
     - held at zero, since projection logs no error
   * - ``events_o``, ``status_o``
     - out
     - as for ``fsn_pa``

A geometry state slot must not change while a draw that uses it is in either unit. The slot is
released by the binner when it sees the draw's ``ITEM_DRAW_END``.

Draws and vertices
------------------

A draw header is taken when primitive assembly has finished the previous draw. A header with
``pass_end`` set is a marker only: it takes no vertices, its ``count``, ``topology`` and other flags
are ignored, and it produces one ``ITEM_PASS_END`` item carrying its ``slot`` and ``draw_id``. A
header with ``pass_end`` and ``discard`` set is dropped. Any other header without ``discard`` opens
a draw.

The vertices of an open draw are those whose ``seq`` equals the header's ``seq``. The draw ends at
the first of these events:

* a matching vertex with ``last`` set,
* the matching vertex that brings the number of vertices taken to ``count``,
* a vertex whose ``seq`` is ahead of the draw's (see below), which is left waiting for the
  following draws,
* a header with ``count`` equal to zero, which ends the draw at once.

When a draw ends, one ``ITEM_DRAW_END`` item with the draw's ``slot`` and ``draw_id`` follows its
last triangle, also for a malformed draw.

A header with ``discard`` set (and ``pass_end`` clear) is a discarded draw. It holds no state
slot, produces no item, logs nothing and waits for no vertex: it ends as soon as it is taken. Its
vertices are dropped through the discard mark.

Discard mark
~~~~~~~~~~~~

Primitive assembly keeps one discard mark, a sequence number that is either set or clear. It is
clear after reset. It is set to the ``seq`` of:

* a discarded draw, when its header is taken, also while ``ctrl_i.abort`` is asserted,
* any other header without ``pass_end`` that is taken and dropped while ``ctrl_i.abort`` is
  asserted,
* the draw that is open, or has ended without its ``ITEM_DRAW_END`` out yet, when
  ``ctrl_i.abort`` rises. When a header is taken in that cycle, the header's ``seq`` is kept.
* the draw that the vertex wait limit ends, in that cycle, because its ``ITEM_DRAW_END`` leaves
  before the abort that its error raises.

In the last two cases, a draw that has dropped a left-over vertex by the last vertex rule below sets
the mark to the ``seq`` of the newest such vertex instead, and its own ``seq`` becomes the cut
number. Its header may carry a number ahead of its vertices, and a mark at that number would
capture the next pass's vertices, which can arrive before their header is taken.

The mark is cleared when, with ``ctrl_i.abort`` low, a vertex is taken whose ``seq`` is ahead of the
mark, that is with ``m = vertex.seq - mark`` modulo 2\ :sup:`16` in 1 to 32,767. Because the
vertices arrive in the order of their ``DRAW`` packets, no vertex of a discarded draw can follow
such a vertex, and clearing the mark keeps an old mark from capturing later draws when the
numbers wrap. The cut number is cleared, for the same reason, when an open draw takes a vertex.

Vertex rules
~~~~~~~~~~~~

The vertex port takes vertices into a skid register of two entries, and ``vertex_ready_o`` is
driven from its registers. Each vertex at the head of the skid is handled by the first of these
rules that applies, one cycle after the port at the earliest. A vertex that waits holds the
head, so the port takes one more vertex and then drops its ready.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - condition
     - action
   * - ``ctrl_i.abort`` (``abort_o`` of the block) is asserted, or the vertex is marked by an
       abort (see below)
     - taken and dropped, whether or not a draw is open
   * - a draw is open and ``vertex.seq`` equals its ``seq``
     - taken by the draw
   * - the mark is set and ``m`` is 0 or 32,768 to 65,535, so the vertex belongs to a discarded
       draw or an older one, or the cut number is set and equals ``vertex.seq``
     - taken and dropped without a log entry, whether or not a draw is open
   * - no draw is open
     - waits at the head of the skid until a header is taken
   * - ``d = vertex.seq - draw.seq`` modulo 2\ :sup:`16` is 1 to 32,767, so the vertex belongs to
       a later draw and the open draw has lost vertices
     - the open draw ends and the vertex waits
   * - otherwise, the vertex is left over from an earlier draw
     - taken and dropped

The third rule drops the vertices of a stray or discarded ``DRAW`` packet whenever they arrive,
before, during or after the draws that follow it, so that they never end a draw of another pass
(:doc:`commands`, section Errors between passes). With ``DRAW`` packets numbered as the command
stream requires, the set of vertices that each draw takes does not depend on the timing of the two
streams, except where an abort drops them.

A draw is malformed when ``last`` and ``count`` disagree (``last`` on a vertex before the
``count``-th, or the ``count``-th vertex without ``last``), when it ends because a later vertex
arrived, when it drops a left-over vertex by the last rule, or when it reaches the vertex wait
limit. A malformed draw is reported once with ``ERR_VERTEX_COUNT`` and ``abort`` set,
``info[32]`` set only for the wait limit, ``info[31:16]`` holding ``draw_id`` and ``info[15:0]``
holding ``seq``. Its triangles assembled so far are still sent. The front end is expected to
abort the pass.

The wait limit keeps a draw whose vertices never come from holding the pass until a soft abort.
A draw reaches it when it is open, assembly has room for a vertex, and no vertex has been offered
on the port for ``VERTEX_LIMIT`` cycles in a row (:doc:`registers`). Cycles in which assembly has
no room do not count, and any vertex offered, also one dropped through the mark, starts the count
again. A value of 0 turns the limit off. The reset value of 4,096 cycles keeps the idle bound of
an injected error with room for the abort's drain, and a vertex source that may pause for longer
within a draw needs a larger value. Two cases reach the limit with numbered streams that break
the command stream's rules: a draw whose vertices stop short of its count with no later vertex,
and a pass whose early vertices were dropped through a mark that a corrupted ``seq`` set ahead of
them.

An abort cuts the draw in progress. Its triangles still in primitive assembly are dropped, it
produces no ``ITEM_DRAW_END`` and no log entry, and the headers taken during the abort are dropped.
Any vertex of the cut draw that the vertex source sends after the abort is dropped through the
mark.

An abort also drops every vertex that the port holds or takes while ``ctrl_i.abort`` is asserted,
and the vertex that is still presented on the port when it falls. The handshake keeps such a vertex
presented until the port takes it, which can be some cycles after the abort when the skid was
full. These vertices are always the oldest in the skid, so primitive assembly keeps a count of the
vertices at the head that are marked by the abort, at most two. While ``ctrl_i.abort`` is asserted
the count follows the number of vertices in the skid. After it falls, each marked vertex is dropped
at the head in its own cycle, and one more is counted when the port takes the vertex that waited on
it through the abort. The drop does not depend on the discard mark, so it also holds when no draw
was open at the abort and the mark stays clear. It drops a vertex of a later pass in the same way,
and the vertex source must therefore follow the rule of ``abort_o`` (:doc:`interface`).

Topologies
----------

Assembly restarts at the start of every draw and at every restart marker. A restart marker is a
vertex whose ``handle`` is ``32'hffff_ffff`` in a draw whose ``restart`` bit is set. It counts
towards ``count`` and ``last`` like any vertex, but its position is never used. Without the
``restart`` bit that handle is an ordinary vertex.

Let ``v[0]``, ``v[1]``, ... be the vertices since the last restart and ``k`` the triangle number
since then. Each triangle is first formed in winding order ``(a, b, c)``, and its provoking vertex
is chosen by ``provoking_last`` of the draw's state.

.. list-table::
   :header-rows: 1

   * - topology
     - triangle ``k``
     - winding order ``(a, b, c)``
     - provoking first
     - provoking last
   * - list
     - completed by ``v[3k+2]``
     - ``v[3k], v[3k+1], v[3k+2]``
     - ``v[3k]``
     - ``v[3k+2]``
   * - strip, ``k`` even
     - completed by ``v[k+2]``
     - ``v[k], v[k+1], v[k+2]``
     - ``v[k]``
     - ``v[k+2]``
   * - strip, ``k`` odd
     - completed by ``v[k+2]``
     - ``v[k], v[k+2], v[k+1]``
     - ``v[k]``
     - ``v[k+2]``
   * - fan
     - completed by ``v[k+2]``
     - ``v[0], v[k+1], v[k+2]``
     - ``v[k+1]``
     - ``v[k+2]``

The triangle leaves assembly rotated so that the provoking vertex is vertex 0: ``(a, b, c)``,
``(b, c, a)`` or ``(c, a, b)``. Rotation keeps the winding. Vertices that do not complete a list
triangle before a restart or the end of the draw are dropped without a report.

Assembly culling
----------------

Every assembled triangle is counted in ``tri_assembled`` and then goes through these tests in
order. The first test that culls it decides the counter.

1. **Non-finite.** A vertex is non-finite when any of ``x``, ``y``, ``z`` or ``w`` is a NaN or an
   infinity. A triangle with a non-finite vertex is culled (``tri_culled_nonfinite``). Nothing is
   logged.
2. **Frustum.** Each vertex gets six outcodes: ``x < -w``, ``x > w``, ``y < -w``, ``y > w``,
   ``z < 0`` and ``z > w``. A triangle whose three vertices share an outcode is culled
   (``tri_culled_frustum``).
3. **Repeated vertex.** A triangle in which two vertices have bit-identical ``x``, ``y`` and ``w``
   has zero area in every space and is culled (``tri_culled_degenerate``).
4. **Facing.** With cull mode ``CULL_BOTH`` the triangle is culled. With ``CULL_FRONT`` or
   ``CULL_BACK`` it is culled when the determinant test below is decisive and its facing matches
   the mode (``tri_culled_facing``). With ``CULL_NONE`` this test does nothing.

A triangle that survives is sent with ``needs_clip`` set when any vertex has:

* ``w`` negative, zero or subnormal (sign bit set, or biased exponent zero),
* ``z < 0`` or ``z > w``,
* ``|x| > 2^gx * w`` or ``|y| > 2^gy * w``.

The guard-band exponent ``gx`` is the largest integer in 0 to 14 with
``viewport_width * 2^gx <= 16384``, or 14 when the width is zero, and ``gy`` is defined the same
way from ``viewport_height``. The products with powers of two are exact, so these tests are exact
comparisons. For a viewport inside [0, 8192] every vertex that passes lands within
[-16384, 16384 - width/2] pixels after projection.

Determinant test
~~~~~~~~~~~~~~~~

The determinant of the triangle's clip-space ``(x, y, w)`` rows, taken in the order leaving
assembly (vertex 0 first), is evaluated in binary32 exactly as follows, with ``i, j, k`` the
cyclic triples ``(0, 1, 2)``, ``(1, 2, 0)`` and ``(2, 0, 1)``:

.. code-block:: text

   m_i  = fl(y_j * w_k)             n_i = fl(y_k * w_j)
   a_i  = fl(m_i - n_i)             s_i = fl(|m_i| + |n_i|)
   p_i  = fl(x_i * a_i)             q_i = fl(|x_i| * s_i)
   D    = fl(fl(p_0 + p_1) + p_2)
   T    = fl(fl(q_0 + q_1) + q_2)

With the unit roundoff ``u = 2^-24``, the standard error analysis of these five rounding steps
gives ``|D - det| <= gamma_5 * T_exact`` with ``gamma_5 = 5u / (1 - 5u)``, where ``T_exact`` is
``T`` without rounding. Because ``T`` is computed from non-negative terms through at most five
roundings, ``T_exact <= T / (1 - u)^5``, so the relative part of the error is below
``2^-21 * T``. With the input condition below, only the products ``p_i`` and ``q_i`` can
underflow. Gradual underflow adds at most half a subnormal unit to each, less than ``2^-146`` in
all, and an underflow in ``q_i`` lowers ``T`` by less than that.

The test is decisive when ``D`` and ``T`` are finite and

* every ``y`` and ``w`` of the triangle is zero or has a biased exponent of at least 64, so that
  no ``m_i`` or ``n_i`` underflows,
* the biased exponent of ``D`` is at least 27 (``|D| >= 2^-100``), and
* the biased exponent of ``D`` is at least the biased exponent of ``T`` minus 19.

Then ``|D| >= 2^(eT - 19) > 2 * 2^-21 * T`` and ``|D| >= 2^-100 > 2 * 2^-146``, so ``|D|`` exceeds
the whole error bound and the exact determinant has the sign of ``D`` and is not zero. The test is
never decisive for a triangle whose exact determinant might be zero or of the other sign.

For three vertices with positive ``w`` the sign of the determinant is the sign of the
normalized-device area. For any other triangle it is the sign of the projected area of its part in
front of the eye, so the same rule holds for triangles that need clipping. A decisive triangle is
counter-clockwise when ``D > 0``. It is front-facing when it is counter-clockwise and
``front_ccw`` is set, or clockwise and ``front_ccw`` is clear. This is the facing of the exact
triangle, which can differ from its facing after snapping when it covers a fraction of a pixel.

Projection
----------

Triangles without ``needs_clip`` are projected vertex by vertex. The viewport constants are exact
in binary32:

.. code-block:: text

   hw = viewport_width / 2          cx = viewport_x + viewport_width / 2
   hh = viewport_height / 2         cy = viewport_y + viewport_height / 2
   dz = fl(depth_far - depth_near)

and every vertex is transformed in this order:

.. code-block:: text

   rw = 1 / w                       correctly rounded
   xn = fl(x * rw)     xs = fl(xn * hw)     xw = fl(xs + cx)
   yn = fl(y * rw)     ys = fl(yn * hh)     yw = fl(ys + cy)
   zn = fl(z * rw)     zs = fl(zn * dz)     zw = fl(zs + depth_near)

Window y is not flipped: it grows with normalized-device y. The snapped coordinates are
``X = round(xw * 256)`` and ``Y = round(yw * 256)``, rounded to the nearest integer with ties to
even and saturated to the 24-bit range of ``fix_t``. The triangle record carries ``X``, ``Y``,
``zw`` and ``rw`` for each vertex.

Facing comes from the exact doubled area in units of 2\ :sup:`-16` square pixels, computed with
integers:

.. code-block:: text

   A = (X1 - X0) * (Y2 - Y0) - (X2 - X0) * (Y1 - Y0)

The triangle is counter-clockwise when ``A > 0``, and front-facing as defined for the determinant
test. A snapped ``X`` or ``Y`` outside [-16384, 16384) pixels, which is possible only with a viewport
outside [0, 8192], is first clamped to [-16384, 16384 - 2^-8] pixels, and ``A`` is taken from the
clamped coordinates. Such a triangle counts in ``tri_needs_clip`` and leaves with ``clipped`` set.
This is the result that the clipper below gives for a triangle that crosses no plane. The projected
triangle is then

1. culled when ``A = 0`` (``tri_culled_degenerate``),
2. culled when the cull mode is ``CULL_BOTH``, or ``CULL_FRONT`` and it is front-facing, or
   ``CULL_BACK`` and it is back-facing (``tri_culled_facing``).

A triangle that is not culled leaves with ``front_facing``, ``clipped`` clear unless it was clamped,
its three handles,
``slot``, ``draw_id`` and ``kind``, and the barycentrics of its vertices in the original
triangle. These are the weights of vertices 1 and 2 in the order leaving assembly (``bary[0]`` and
``bary[1]``): ``(0, 0)`` for vertex 0, ``(1.0, 0)`` for vertex 1 and ``(0, 1.0)`` for vertex 2.
The weight of vertex 0 is one minus their sum.

Triangles that need clipping
----------------------------

A triangle with ``needs_clip`` set is counted in ``tri_needs_clip`` and clipped. The polygon starts
as the three vertices in the order leaving assembly, each with the components ``x``, ``y``, ``z``,
``w`` and the two barycentrics, ``(0, 0)``, ``(1.0, 0)`` and ``(0, 1.0)``. It is clipped against
six planes in this order, with ``gx`` and ``gy`` as for ``needs_clip``:

.. list-table::
   :header-rows: 1

   * - plane
     - kept side
     - signed distance ``d``
   * - near
     - ``z >= 0``
     - ``z``
   * - far
     - ``z <= w``
     - ``fl(w - z)``
   * - left
     - ``x >= -2^gx * w``
     - ``fl(fl(2^gx * w) + x)``
   * - right
     - ``x <= 2^gx * w``
     - ``fl(fl(2^gx * w) - x)``
   * - bottom
     - ``y >= -2^gy * w``
     - ``fl(fl(2^gy * w) + y)``
   * - top
     - ``y <= 2^gy * w``
     - ``fl(fl(2^gy * w) - y)``

The product with the power of two is exact unless it overflows to an infinity. A vertex is inside a
plane when its distance is zero (either sign) or positive. x and y are never clipped to the
viewport, since the rasterizer limits coverage to it.

For each plane the distances of every vertex of the current polygon ``P0 .. Pn-1`` are computed.
When every vertex is inside, the plane is skipped. When none is, the triangle is culled. Otherwise
the new polygon is built by going round the edges ``(Pi, Pi+1)`` for ``i`` from 0 to ``n - 1``, with
``Pn = P0``. For each edge, ``Pi`` is appended when it is inside, and then, when exactly one of
``Pi`` and ``Pi+1`` is inside, their intersection is appended. The intersection is computed from
the endpoint ``S`` whose distance is smaller in magnitude towards the other endpoint ``E``, whatever
the direction of the edge. Magnitudes are compared as the low 31 bits of the distances, and on a
tie ``S`` is the inside endpoint. When either distance is 2^127 or more in magnitude, an infinity
or a NaN included, ``S`` is the inside endpoint too, because ``fl(dS - dE)`` could overflow. Two
triangles that share an edge therefore produce bit-identical vertices on it. With distances ``dS`` and ``dE``:

.. code-block:: text

   t = fl(dS * recip(fl(dS - dE)))
   c = fl(S_c + fl(t * fl(E_c - S_c)))     for x, y, z, w, bary[0] and bary[1]

where ``recip`` is the correctly rounded reciprocal. Starting from the endpoint nearer the plane
keeps ``t`` at most one half before rounding, so an endpoint whose coordinates are thousands of
times those of the other does not swamp it in the rounding. A triangle is cut into at most 9
vertices. A plane that would make the polygon longer than 9 vertices, which rounding can cause
only for a polygon that is not convex in binary32, culls the triangle.

After the last plane, the triangle is culled when any vertex has a ``w`` that is not a positive
normal number or an ``x``, ``y`` or ``z`` that is an infinity or a NaN. This covers a vertex at the
clip-space origin and a vertex exactly at ``w = 0`` while the others are behind the eye, so every
vertex that is sent has ``w > 0``.

Every polygon vertex is then projected and snapped as in the projection above and clamped to
[-16384, 16384 - 2^-8] pixels. Going round from ``P0``, a vertex whose snapped ``X`` and ``Y``
equal those of the last vertex kept is removed. Then the last vertex is removed when it equals
``P0``. A polygon left with fewer than 3 vertices is culled. The kept vertices, renumbered
``P0 .. Pn-1``, keep their own ``z``, ``rw`` and barycentrics.

The facing of the whole polygon comes from the sign of its exact snapped doubled area, the sum of
``A(P0, Pj, Pj+1)`` for ``j`` from 1 to ``n - 2``, with ``A`` the doubled area of a triangle as
defined above. A polygon whose area is zero is culled, and the cull modes then act on its facing as
for an unclipped triangle.

Snapping can bend the polygon and can make it cross or touch itself, so its diagonals are chosen
after snapping. The sub-triangles are chosen so that no two of them overlap. Two triangles
``(U0, U1, U2)`` and ``(V0, V1, V2)``, each with the polygon's sign in that vertex order, are
separated when one of the six directed edges ``(U0, U1)``, ``(U1, U2)``, ``(U2, U0)``,
``(V0, V1)``, ``(V1, V2)`` and ``(V2, V0)`` has the three vertices of the other triangle on its
outer side or on its line. That is, for that edge ``(E, F)`` and each vertex ``V`` of the other
triangle, ``A(E, F, V)`` is zero or of the sign opposite to the polygon. Two such triangles are
separated exactly when their interiors do not meet.

The polygon is sent as the fan of the first vertex ``Pk`` (lowest ``k``) that qualifies as the
apex. With indices modulo ``n``, ``Pk`` qualifies when no fan triangle ``(Pk, Pk+j, Pk+j+1)``,
``j`` from 1 to ``n - 2``, has an area of the sign opposite to the polygon, and every two fan
triangles of nonzero area are separated. The fan triangles are sent in the order of ``j`` with
their vertices in that order, and those of zero area are left out. A sub-triangle is never culled
on its own sign.

When no vertex qualifies, the polygon is cut by ear clipping. Among the remaining vertices, taken
in index order and cyclically, the ear of a vertex ``Pi`` is the triangle ``(Pp, Pi, Pq)`` of its
remaining predecessor and successor. An ear qualifies when

1. its area has the polygon's sign (not zero),
2. it contains no other remaining vertex, where a vertex ``V`` is contained when none of
   ``A(Pp, Pi, V)``, ``A(Pi, Pq, V)`` and ``A(Pq, Pp, V)`` has the sign opposite to the polygon,
   so the boundary counts as inside, and
3. it is separated from every sub-triangle of the polygon sent before it.

The qualifying ear of the lowest remaining index is sent with its vertices in the order
``(Pp, Pi, Pq)``, and ``Pi`` is removed. This repeats until three vertices remain. They are sent in
index order when their area has the polygon's sign and they are separated from every sub-triangle
sent before, and are left out otherwise without a count. If no ear qualifies while more than three
vertices remain, the rest of the polygon is culled and counted in ``tri_culled_degenerate``, and
the sub-triangles already sent stay.

Every two sub-triangles sent for a polygon are separated, so no sample is covered twice by the
sub-triangles of one clipped triangle. The cut is complete when the polygon is sent as a fan, or
as ears followed by its last three vertices. The signed coverages of the triangles of a complete
cut then add up to the winding number of the snapped polygon at every sample, and because they
have one sign and do not overlap, a sample is covered exactly when the polygon winds around it
once. Every polygon edge belongs to exactly one sub-triangle, so a clipped triangle meets each
neighbour on a shared edge, whose end points are bit-identical, with neither overlap nor gap.

A polygon that neither crosses nor touches itself is always cut completely, because it has an ear
that contains no other vertex, such an ear lies inside the polygon and so is separated from the
ears before it, and the last three vertices keep the polygon's sign. A polygon that crosses itself
after snapping can be cut incompletely, since a lobe wound against its sign cannot be covered by
triangles of one sign on its own vertices. When the last three vertices are left out for their
sign, a sample inside them is covered once, by an earlier ear, where the polygon winds zero times,
and is not covered where the polygon winds against its sign.

Every sub-triangle carries the polygon's facing, the three original handles in the order leaving
assembly, ``slot``, ``draw_id`` and ``clipped`` set. Each vertex carries its barycentrics in the
original triangle, so the barycentrics that setup interpolates (see :doc:`numerics`) are
perspective-correct weights of the three original vertices.

Every cull in this section counts once per triangle, in ``tri_culled_facing`` for a cull mode and
in ``tri_culled_degenerate`` for any other cause. A triangle is never reported as an error.

Reset and abort
---------------

While ``rst_ni`` is asserted and in the first cycle after it, neither unit asserts a ready output.

While ``ctrl_i.abort`` is asserted, both units take and drop every input, drop the work in their
pipelines, and send nothing new. An item already presented on the output stays until it is taken,
so the handshake stays legal. ``status_o.idle`` is asserted when no draw is open and every stage
and queue is empty. An abort that finds the clipper working on a polygon makes it wait 49 clocks,
for its arithmetic units to empty, before it reports idle or takes the next job. When ``abort`` is
released, assembly starts with no draw open.

Events and errors
-----------------

.. list-table::
   :header-rows: 1

   * - event
     - unit
     - counted once per
   * - ``tri_assembled``
     - ``fsn_pa``
     - triangle formed by assembly
   * - ``tri_culled_nonfinite``
     - ``fsn_pa``
     - triangle with a non-finite vertex
   * - ``tri_culled_frustum``
     - ``fsn_pa``
     - triangle outside one frustum plane
   * - ``tri_culled_degenerate``
     - both
     - repeated vertex in assembly, zero snapped area in projection, any other cull of a clipped
       triangle
   * - ``tri_culled_facing``
     - both
     - facing cull in either unit
   * - ``tri_needs_clip``
     - ``fsn_clip``
     - triangle clipped, or clamped to the guard band after snapping

Events and errors are not counted for work dropped during an abort.

.. list-table::
   :header-rows: 1

   * - error
     - unit
     - ``abort``
     - cause
   * - ``ERR_VERTEX_COUNT``
     - ``fsn_pa``
     - set
     - malformed draw, once per draw

Rates
-----

Assembly takes one vertex per clock within a draw and spends one further clock on each header and
one on each draw end. Projection accepts one triangle per clock while its output queue of 28
entries has room for every triangle in flight. Its pipeline is 40 clocks deep, so it sustains
about 28 triangles in 42 clocks when the output is never stalled.

A triangle that needs clipping goes down the same pipeline as a placeholder that holds its place in
the output queue, and its positions go to a queue of two clipping jobs. Triangles behind it keep
flowing into the output queue. The clipper works on one polygon at a time. With ``n`` the vertices
of the polygon before a plane, each plane takes ``n + 13`` clocks for the distances (``n + 2`` for
the near plane) and, when crossed, ``n`` clocks for the walk plus 44 for each of its two
intersections. The polygon's vertices are then projected by the projection pipeline, three at a
time. Each group takes the pipeline's input for one clock, in which no triangle is accepted, and
comes back 37 clocks later. Projection and the removal of repeated vertices take
``ceil(n / 3) + n + 39`` clocks in all. Each fan apex tried takes ``n + 4`` clocks for its fan
triangles and, when none of them has the wrong sign, ``(n - 2)(n - 3) / 2 + 6`` more for the pairs
of its rays. The sub-triangles of a fan then leave at one per clock, and a left-out zero-area
sub-triangle costs one clock. Ear clipping, which is rare, tests one candidate ear at a time in
about ``3 n + 11`` clocks, plus 18 for each sub-triangle already sent.

A triangle that crosses the near plane alone becomes a polygon of 4 vertices and reaches its first
sub-triangle 243 clocks after its job starts. Because one polygon is clipped at a time, a run of
such triangles is clipped at one per 245 clocks (264 over a list of 40, with its ends), and
projection keeps accepting the triangles behind a clipped one only until the output queue is full.
A strip in which 1% of the triangles cross the near plane passes projection at 0.259 triangles per
clock, and one with 5% at 0.077, against 0.661 with none. :doc:`performance` gives the clocks of
each step.

.. list-table:: Rates measured by ``make run-geom_rate``
   :header-rows: 1

   * - measurement
     - required
     - measured
   * - assembly, vertices per clock in a list draw of 3,000 vertices
     - 1
     - 1.000
   * - projection, triangles per clock in a strip draw of 3,000 vertices
     - 0.5
     - 0.667
   * - clipping, widest gap between sub-triangles of a polygon, 40 polygons of 9 vertices
     - 2 clocks
     - 1 clock
   * - clipping, clocks from the start of a polygon of 9 vertices to its first sub-triangle
     - none
     - 754
   * - clipping, clocks from the start of a polygon of 4 vertices to its first sub-triangle, 220
       triangles that cross the near plane alone
     - none
     - 243
   * - clipping, clocks per triangle in a list of 40 triangles that cross the near plane alone
     - none
     - 264
   * - projection, triangles per clock from the first triangle in to the last out, strip of 3,000
       vertices with none, 1% (30) and 5% (150) of its triangles crossing the near plane
     - none
     - 0.661, 0.259, 0.077

Verification
------------

The unit testbench (``dv/unit/geom``) runs assembly and projection together and compares every
item leaving each unit, the event totals and the error pulses with a model written from this
chapter, in which every binary32 operation is computed by softfloatpy and every exact part with
Python integers. The model also checks each decisive determinant against the exact rational
determinant of the same inputs, so a bound that allowed a wrong sign would stop vector
generation.

.. list-table::
   :header-rows: 1

   * - test
     - stimulus
   * - ``geom_basic``
     - every topology with and without restart, provoking first and last, every cull mode and
       front-face setting, non-finite components, frustum planes one by one, guard-band and near
       or far crossings, slivers that snap to zero area, a vertex at ``w = 0`` with the others
       behind the eye, repeated vertices, tiny and huge magnitudes, empty and discarded draws,
       and 300 random draws, with random input gaps and output stalls on three seeds
   * - ``geom_errors``
     - short and long draws, a lost batch, a left-over vertex and sequence numbers wrapping
       through zero
   * - ``geom_mesh``
     - four dense perspective meshes of sub-pixel triangles (down to about 0.002 pixels on a
       side) under back-face culling, one of them reversed. The vector generator also checks, at
       the 4x sample positions, that every sample inside a front-facing mesh is covered by exactly
       one surviving triangle and that the reversed mesh covers none.
   * - ``geom_abort``
     - abort raised in the middle of a draw, the rest of the stream drained, then a second stream
   * - ``geom_abort_late``
     - ``geom_abort`` with one vertex of the cut draw sent after the abort, which must be dropped
       without a log entry
   * - ``geom_abort_cut``
     - ``geom_abort_late`` with the abort in the last draw of the first stream, so that no header
       is dropped by the abort and only the cut draw sets the discard mark
   * - ``geom_abort_tail``
     - vertices of a later draw offered up to and in the last cycle of the abort, which the skid
       register takes and must drop, then a second stream that must render without a log entry
   * - ``geom_abort_skid``
     - the first stream run in full, then aborts of 1, 2 and 3 cycles, each with 0, 1 or 2
       vertices held in the skid and no draw open, and vertices presented in every abort cycle.
       The vertices are numbered one behind the second stream's first draw. The skid must be
       empty after each abort, and the second stream must render without a log entry.
   * - ``geom_limit_late``
     - the first stream's last draw ended by the vertex wait limit (64 cycles) while the vertex
       source pauses, the abort 4 cycles later, and one more vertex of that draw sent after the
       abort, which must be dropped without a log entry (a known issue)
   * - ``geom_limit_abort``
     - the same with the abort in the cycle in which the limit is reached, which must cut the
       draw without the limit's log entry
   * - ``geom_stray``
     - passes each followed by a discarded draw whose vertices arrive while the next pass's first
       draw is open, with counts and ``last`` that disagree, two discarded draws in a row, draws
       32,767 and 32,769 numbers past a discarded one, and 200 random draws whose discarded ones
       send their vertices, on two seeds
   * - ``geom_reset``
     - reset in the middle of a draw, then a second stream, with a check that no port is ready in
       reset or in the first cycle after it
   * - ``geom_clip``
     - a vertex at ``w = 0`` with the others behind the eye and with the others in front, in
       every position, strips and fans across the near plane and around the eye whose
       neighbours share cut edges, polygons of 9 vertices, triangles through every plane, and
       every cull mode on clipped triangles. The vector generator checks that vertices shared by
       clipped sub-triangles of a draw are bit-identical.
   * - ``geom_clip_reversed``
     - strips whose first triangle, clipped by the near plane, has a first fan that would reverse
       a sub-triangle after snapping, next to a neighbour that shares the cut edge. The vector
       generator checks at the 4x sample positions that every sample is covered by the sent
       sub-triangles as often as the winding number of the snapped polygons, and never twice.
   * - ``geom_clip_nofan``
     - strips as in ``geom_clip_reversed`` whose second triangle snaps to a polygon that crosses
       itself, so that no fan apex qualifies and it is cut into ears. The vector generator checks
       at the 4x sample positions that no sample is covered twice in a strip, and that every
       sample around which the strip's snapped polygons wind with their sign is covered.
   * - ``geom_clip_ears``
     - the strips of ``geom_clip_nofan`` without the coverage check, so that the sub-triangles
       of the ears are compared with the model
   * - ``geom_clip_cut``
     - the fan and ear stage (``fsn_clip_fan``) alone, on 3,000 snapped polygons of 3 to 9
       vertices: small-grid polygons that cross or touch themselves, near-convex polygons with
       clustered vertices and a few fixed cases, with output stalls. The vector generator fails
       unless some polygon takes each path: a fan from the first vertex or a later one, an apex
       refused for its ray pairs, a complete ear cut, an ear refused for overlap, last vertices
       left out, a cut with no ear, zero area and a facing cull.
   * - ``geom_rate``
     - the rate measurements above, with no stalls, in one stream: the list, the strip, 40
       polygons of 9 vertices, 40 triangles that cross the near plane alone, and the two strips
       with triangles behind the near plane
