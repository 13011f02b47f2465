Render numerics
===============

Every value that the render side writes to memory or dispatches to the shader
is defined here as an exact function of the snapped triangle, its state and the
shader's returns. No result depends on the tile size, the tile order, the
stepping order inside a tile or the timing of returns, so the large and small
builds produce the same bits. The geometry side (assembly, viewport transform,
snapping, facing and clipping) is specified in :doc:`geometry`.

Conventions
-----------

Floating-point values are IEEE 754 binary32 or binary16 with subnormals. Every
floating-point operation named here is a single operation rounded to nearest,
ties to even (RNE). There are no fused operations. A NaN result is always the
canonical quiet NaN (``0x7FC00000`` in binary32, ``0x7E00`` in binary16), and
NaN payloads are never carried through. The reciprocal ``recip(x)`` and the
square root ``sqrt(x)`` are correctly rounded binary32 operations, and a
division ``a / b`` in a floating-point expression means
``a * recip(b)``, which rounds twice.

Fixed-point results are rounded with

``round(x) = floor(x + 1/2)``

applied to the exact rational value ``x``, that is round to nearest with ties
towards plus infinity. ``clamp(x, lo, hi)`` limits ``x`` to ``[lo, hi]``.
Where a floating-point value is converted to a fixed-point format, a NaN is
taken as 0 and a negative zero as 0.

Sample positions and coverage
-----------------------------

Window x grows to the right and window y grows with the row number, row 0
being the first row in memory. Snapped vertex
coordinates are 16.8 fixed point (``fix_t``, 24-bit two's complement), so a
coordinate ``X`` is an integer in units of 1/256 pixel. Pixel ``(px, py)``
covers ``[px, px+1) x [py, py+1)``, and its center is at
``(256*px + 128, 256*py + 128)``.

Every pixel has four samples in the standard 4x pattern. The offsets below are
from the pixel center, in 1/256 pixel (the familiar values in 1/16 pixel times
16).

.. list-table:: Sample positions
   :header-rows: 1

   * - sample
     - offset in 1/16 pixel
     - offset in 1/256 pixel
   * - 0
     - (-2, -6)
     - (-32, -96)
   * - 1
     - (6, -2)
     - (96, -32)
   * - 2
     - (-6, 2)
     - (-96, 32)
   * - 3
     - (2, 6)
     - (32, 96)

A quad at quad coordinates ``(qx, qy)`` contains the pixels
``(2*qx + dx, 2*qy + dy)`` with ``dx, dy`` in {0, 1}. Within the quad,
pixel number ``p = 2*dy + dx``, and sample ``s`` of pixel ``p`` is bit
``4*p + s`` of every 16-bit coverage, keep and pass mask (``coverage_t``).
Per-pixel arrays (``bary``, ``color``, ``depth``) are indexed by ``p``.

A sample is covered when its position passes the fill rule of the next section
and its pixel lies inside the render target, inside the viewport rectangle and,
when ``scissor_enable`` is set, inside the scissor rectangle. A pixel lies
inside an ``fsn_rect_t`` when ``x0 <= px < x1`` and ``y0 <= py < y1``. These
rectangle tests act on whole pixels, never on samples.

Edge functions and fill rule
----------------------------

For vertices ``v0, v1, v2`` with snapped coordinates ``(Xi, Yi)`` the edge
function of edge ``i`` (from ``vi`` to ``vj``, ``j = (i+1) mod 3``) at the
point ``(X, Y)`` is

``Ei(X, Y) = (Xj - Xi) * (Y - Yi) - (Yj - Yi) * (X - Xi)``

and twice the signed area is ``S = E0(X2, Y2)``. Both are exact integers (49
bits are enough for any point within the guard band). ``S`` is the doubled
area ``A`` of :doc:`geometry`. A triangle that reaches setup always has
``S != 0``, because a zero area is culled after snapping. Let ``sigma`` be the
sign of ``S``. Rows are numbered downwards from the target base, so a top edge
is one with the triangle at larger y.

Edge ``i`` has the direction ``(dx, dy) = sigma * (Xj - Xi, Yj - Yi)``. It is a
top edge when ``dy = 0`` and ``dx > 0``, and a left edge when ``dy < 0``. A
sample at ``(X, Y)`` passes the fill rule when, for every edge,
``sigma * Ei(X, Y) > 0``, or ``sigma * Ei(X, Y) = 0`` and the edge is a top
or a left edge. Since the values are exact integers, the rule is the same as
``sigma * Ei + bias_i > 0`` with ``bias_i = 1`` on top and left edges and 0
elsewhere. Two triangles that share an edge and lie on opposite sides of it
see the same integers with opposite signs, and exactly one of them has it as a
top or left edge, so a sample on the shared edge is covered by exactly one of
them.

Plane arithmetic
----------------

Depth and the perspective interpolants are planes over the snapped triangle.
Each plane interpolates three vertex values ``f0, f1, f2``, which are integers
in ``[0, 2^48]`` (unsigned 1.48 fixed point). Vertex ``v0`` is
``fsn_tri_t.vertex[0]``, the provoking vertex. With ``dXi = Xi - X0``,
``dYi = Yi - Y0`` and ``dfi = fi - f0``:

``Nx = df1 * dY2 - df2 * dY1``

``Ny = df2 * dX1 - df1 * dX2``

The exact gradient of the plane is ``(Nx / S, Ny / S)`` per 1/256 pixel.
``Nx`` and ``Ny`` are exact integers, and so is the scaled plane

``V(X, Y) = |S| * f0 + sigma * (Nx * (X - X0) + Ny * (Y - Y0))``

which is ``|S|`` times the interpolated value. It equals
``sigma * (f0 * E1(X, Y) + f1 * E2(X, Y) + f2 * E0(X, Y))``, the weighted sum
of the edge functions, so an implementation can build it from the edge
constants. The perspective interpolants use ``V`` as it is, and ``S`` cancels
in their divide. Only depth needs the value itself, and it is divided by ``S``
through one reciprocal per triangle.

Let ``s`` be the bit length of ``|S|`` (``2^(s-1) <= |S| < 2^s``) and
``Sn = |S| * 2^(47 - s)`` the normalized area in ``[2^46, 2^47)``. The
reciprocal is the integer

``U = floor(2^86 / Sn)``

in ``(2^39, 2^40]``, so ``U * 2^-(39 + s)`` is ``1 / |S|`` to a relative error
below ``2^-39`` and never above it. The depth coefficients are rounded once per
triangle to 16 fractional bits:

``Cx = round(sigma * Nx * U * 2^-(23 + s))`` and
``Cy = round(sigma * Ny * U * 2^-(23 + s))``

except that a plane with ``|Nx| >= 2^48 * |S|`` or ``|Ny| >= 2^48 * |S|`` is
flat, with ``Cx = Cy = 0``. Such a gradient changes the value by more than the
whole range within 1/256 pixel, which only a sliver reaches. The depth plane at
``(X, Y)`` is the exact integer

``P(X, Y) = 2^16 * f0 + Cx * (X - X0) + Cy * (Y - Y0)``

in units of ``2^-64``. Because ``P`` and ``V`` are exact, evaluation relative
to a tile origin, by stepping or in any order gives the same integers.

Snapped coordinates inside the guard band keep ``|S| < 2^47``, so ``s <= 47``
and every shift above is to the right by at least 24 bits. A triangle with a
vertex outside [-16384, 16384) pixels, or with ``S = 0``, cannot come from the
geometry side and covers no sample. At a covered sample ``|P| < 2^65``, and
at the center of any pixel of a quad that has a covered sample ``|V| < 2^97``,
so an implementation can evaluate ``P`` modulo ``2^68`` and ``V`` modulo
``2^100``.

Depth
-----

The window z of each vertex (binary32, :doc:`geometry`) is clamped to
``[0, 1]`` and converted to ``zfix_t``, unsigned 1.48 fixed point:
``fi = round(2^48 * clamp(zi, 0, 1))``. The depth of a covered sample is

``zfix = clamp(round(Pz(X, Y) / 2^16), 0, 2^48)``

at the sample's position, where ``Pz`` is the depth plane of these values.
This is the value carried per sample in ``quad_t.depth``, and a sample
outside the coverage carries 0. It is converted once to the depth buffer's
format:

- D24 is ``round(zfix * (2^24 - 1) / 2^48)``, an integer in
  ``[0, 2^24 - 1]``;
- D32F is ``zfix / 2^48`` rounded to binary32 (RNE), a value in ``[0, 1]``.

Unless the depth plane is flat, the depth of a covered sample is within
``2^-38 + 2^-49`` of the exact interpolated value ``z*`` of the ``fi / 2^48``,
far below the D24 step of ``2^-24``. At a covered sample ``z*`` lies in
``[0, 1]``, because the sample is inside or on the triangle. The reciprocal
scales the whole difference from ``f0`` by a factor within ``2^-39`` of one,
which moves it by at most ``2^-39``. The two coefficient roundings add at
most ``2^-17 * (|X - X0| + |Y - Y0|) * 2^-48``, below ``2^-40``, and the final
rounding ``2^-49``.

A shader-written depth (``return_t.depth[p]`` with ``depth_valid``)
replaces the interpolated depth of all four samples of pixel ``p``. It is
clamped to ``[0, 1]`` (NaN and -0.0 become +0.0) and converted once. D24 is
``round(d * (2^24 - 1))`` of the exact binary32 value ``d``, and D32F is
``d`` itself.

Perspective interpolants
------------------------

Each vertex carries ``qi = inv_w`` (the correctly rounded binary32 reciprocal
of its clip w) and its barycentrics in the original triangle ``(bi1, bi2)``
(``fsn_snap_vertex_t.bary``, which is (0, 0), (1, 0) and (0, 1) for the three
vertices of an unclipped triangle). Setup first limits them to the values the
geometry side produces: a ``qi`` below ``2^-126`` (zero, subnormal, negative
or NaN) is taken as ``2^-126`` and an infinity as the largest finite binary32,
and each ``bik`` is clamped to ``[0, 1]`` with NaN taken as 0. Because a common
scale of the ``qi`` cancels in the divide, they are normalized by a power of
two. With ``E`` the exponent of the largest ``qi``
(``2^E <= max qi < 2^(E+1)``) and ``ti = qi * 2^-(E+1)``:

- the 1/w plane ``Vq`` has the vertex values ``fi = max(1, round(2^48 * ti))``;
- barycentric plane ``Vk`` (k = 1, 2) has ``fi = round(2^48 * bik * ti)``.

Each ``round`` acts on the exact product. At the center of each of the four
pixels of a dispatched quad, covered or not, the interpolants of
``fsn_pixel_interp_t`` are rounded once to binary32:

- ``inv_w = Vq(Xc, Yc) * 2^-96``
- ``bary_w[k-1] = Vk(Xc, Yc) * 2^-96``

``inv_w`` is therefore 1/w times a positive factor of the triangle
(``|S| * 2^-(E + 49)``), which cancels in the divide. Both values are exact
integers times ``2^-96`` before the rounding, and they are at least ``2^-96``
in magnitude or zero and below 16, so no subnormal or overflow occurs. The
dispatched barycentrics are

``bary[p][k-1] = bary_w[k-1] * recip(inv_w)``

a binary32 multiply (RNE) by the correctly rounded reciprocal. ``bary[p][0]``
is the weight of ``handle[1]`` and ``bary[p][1]`` the weight of ``handle[2]``.
The weight of ``handle[0]`` is left to the shader (one minus the other two).
A pixel center outside the triangle is extrapolated by the same rule. There
``inv_w`` can be zero or negative, and the IEEE results (infinity or the
canonical NaN) are dispatched as they are.

Barycentric error bound
~~~~~~~~~~~~~~~~~~~~~~~

The reference ``b64`` is the float64 evaluation of the same snapped triangle
at the pixel center, with the same binary32 ``qi`` and ``bik``:
``lambda_i = E_(i+1)(Xc, Yc) / S`` (the edge opposite ``vi``) and
``b64_k = sum(lambda_i * bik * qi) / sum(lambda_i * qi)``. For every pixel
center inside or on the triangle (every ``lambda_i >= 0``), with ``qi`` and
``bik`` inside the limits above, and with ``w_max / w_min`` the ratio of the
largest to the smallest vertex w,

``|bary[p][k-1] - b64_k| <= 2^-21 * |b64_k| + 2^-37 * (w_max / w_min)``.

The first term is four binary32 roundings (``inv_w``, ``bary_w``, ``recip``
and the multiply), at most ``4 * 2^-24`` relative, doubled to cover
second-order terms and the float64 reference's own error. The second term
comes from the vertex values alone, since ``V`` is exact. ``Vk / (|S| 2^48)``
is ``sum(lambda_i * fi) * 2^-48``, whose error against
``sum(lambda_i * bik * ti)`` is at most ``2^-49`` because the ``lambda_i`` sum
to one. The 1/w plane has at most ``2^-48``, as ``max(1, ...)`` adds at most
one unit. The denominator ``sum(lambda_i * ti)`` is at least
``w_min / (2 * w_max)``, and with ``b64_k <= 1`` the quotient moves by at most
``(2^-49 + 2^-48) * 2 * w_max / w_min < 2^-46 * w_max / w_min``. The stated
``2^-37`` keeps a wide margin over this. For pixel centers outside the triangle
no bound is stated, and the values are checked bit-exactly against the rule
above.

The vector generator of the rasterizer tests (``make test``, tests
``raster_*``) asserts the depth bound and this barycentric bound at every pixel
center of an expected quad that lies inside its triangle, with softfloatpy
for the reciprocal and the multiply and NumPy float64 for ``b64``.

Depth and stencil tests
-----------------------

The tests run per covered sample in the order stencil test, depth test, then
the stencil update, the depth update, and the color update for the samples that
passed both tests. A sample that the shader discards (keep bit 0 in a draw
that declares discard) makes none of these updates and does not run its
tests.

The depth test compares the new value with the stored one in the buffer's
format: D24 as unsigned integers, D32F as binary32 values (both are always in
``[0, 1]`` and never NaN). ``CMP_LESS`` passes when new < stored, and the other
``fsn_cmp_e`` functions follow the same pattern (``CMP_NEVER`` never passes,
``CMP_ALWAYS`` always passes). With ``depth.enable`` clear the depth test
passes and depth is not written. Otherwise the new value is written when the
depth test and the stencil test pass and ``depth.write`` is set.

The stencil test uses the face state that ``front_facing`` selects (``front``
or ``back`` of ``fsn_stencil_state_t``). It passes when
``(reference & read_mask) func (stored & read_mask)``, with the reference on
the left (``CMP_LESS`` passes when the masked reference is less than the masked
stored value). The operation applied is ``fail_op`` when the stencil test
fails, ``depth_fail_op`` when it passes and the depth test fails, and
``pass_op`` when both pass. The stored value becomes
``(stored & ~write_mask) | (result & write_mask)``.

.. list-table:: Stencil operations (8-bit values)
   :header-rows: 1

   * - operation
     - result
   * - ``STENCIL_KEEP``
     - stored
   * - ``STENCIL_ZERO``
     - 0
   * - ``STENCIL_REPLACE``
     - reference
   * - ``STENCIL_INCR``
     - ``min(stored + 1, 255)``
   * - ``STENCIL_DECR``
     - ``max(stored - 1, 0)``
   * - ``STENCIL_INVERT``
     - ``~stored``
   * - ``STENCIL_INCR_WRAP``
     - ``(stored + 1) mod 256``
   * - ``STENCIL_DECR_WRAP``
     - ``(stored - 1) mod 256``

With ``stencil.enable`` clear the stencil test passes and nothing is written.
D24S8 keeps 24 bits of depth and 8 of stencil per sample. D32F has no stencil,
so with it the stencil test passes and every stencil write is dropped, whatever
the stencil state.

Color conversion
----------------

The shader returns binary16 RGBA per pixel and render target. Channel ``c`` of
``return_t.color[t][p]`` is r, g, b, a for ``c`` = 0 to 3. For the
fixed-point formats a channel of ``n`` bits holds an integer ``u`` in
``[0, M]`` with ``M = 2^n - 1``, standing for ``u / M``.

.. list-table:: Channel widths
   :header-rows: 1

   * - format
     - r, g, b, a bits
     - alpha as a blend operand
   * - ``FMT_RGBA8``
     - 8, 8, 8, 8
     - stored
   * - ``FMT_RGB565``
     - 5, 6, 5, none
     - destination alpha is 1.0
   * - ``FMT_RGB10A2``
     - 10, 10, 10, 2
     - stored
   * - ``FMT_RGBA16F``
     - binary16 each
     - stored

A binary16 value ``x`` is converted to an ``n``-bit channel as
``round(clamp(x, 0, 1) * M)``. A binary32 constant color channel is converted
the same way. The reverse conversion, where a binary32 operand is needed, is
``u / M`` rounded once to binary32.

Blending of fixed-point formats
-------------------------------

Each channel is blended at its own width ``n``. Every operand is first made an
``n``-bit unorm: the source color and source alpha are converted from binary16
at width ``n``, the constant color likewise, and the destination alpha, stored
with ``m`` bits, is expanded to ``round(ad * (2^n - 1) / (2^m - 1))`` (exact for
the 2-bit alpha of RGB10A2, which becomes ``341 * ad`` at 10 bits). With source
``s``, destination ``d``, and factors ``fs`` and ``fd`` from the table below,
the equations are

.. list-table:: Basic equations
   :header-rows: 1

   * - equation
     - fixed-point result
     - RGBA16F result
   * - ``BLEND_ADD``
     - ``clamp(round((s*fs + d*fd) / M), 0, M)``
     - ``(s*fs) + (d*fd)``
   * - ``BLEND_SUBTRACT``
     - ``clamp(round((s*fs - d*fd) / M), 0, M)``
     - ``(s*fs) - (d*fd)``
   * - ``BLEND_REVERSE_SUBTRACT``
     - ``clamp(round((d*fd - s*fs) / M), 0, M)``
     - ``(d*fd) - (s*fs)``
   * - ``BLEND_MIN``
     - ``min(s, d)``
     - ``min(s, d)``
   * - ``BLEND_MAX``
     - ``max(s, d)``
     - ``max(s, d)``

For the fixed-point formats the products are exact integers of ``2n`` bits,
their sum or difference is exact, and the only rounding is the division by
``M``. Minimum and maximum ignore the factors. ``eq_rgb`` with ``src_rgb`` and
``dst_rgb`` applies to r, g and b, ``eq_alpha`` with ``src_alpha`` and
``dst_alpha`` to alpha.

.. list-table:: Blend factors (value for r, g, b and for alpha)
   :header-rows: 1

   * - factor
     - r, g, b
     - alpha
   * - ``FACTOR_ZERO``
     - 0
     - 0
   * - ``FACTOR_ONE``
     - 1
     - 1
   * - ``FACTOR_SRC_COLOR``
     - source channel
     - source alpha
   * - ``FACTOR_ONE_MINUS_SRC_COLOR``
     - 1 - source channel
     - 1 - source alpha
   * - ``FACTOR_DST_COLOR``
     - destination channel
     - destination alpha
   * - ``FACTOR_ONE_MINUS_DST_COLOR``
     - 1 - destination channel
     - 1 - destination alpha
   * - ``FACTOR_SRC_ALPHA``
     - source alpha
     - source alpha
   * - ``FACTOR_ONE_MINUS_SRC_ALPHA``
     - 1 - source alpha
     - 1 - source alpha
   * - ``FACTOR_DST_ALPHA``
     - destination alpha
     - destination alpha
   * - ``FACTOR_ONE_MINUS_DST_ALPHA``
     - 1 - destination alpha
     - 1 - destination alpha
   * - ``FACTOR_CONSTANT_COLOR``
     - constant channel
     - constant alpha
   * - ``FACTOR_ONE_MINUS_CONSTANT_COLOR``
     - 1 - constant channel
     - 1 - constant alpha
   * - ``FACTOR_CONSTANT_ALPHA``
     - constant alpha
     - constant alpha
   * - ``FACTOR_ONE_MINUS_CONSTANT_ALPHA``
     - 1 - constant alpha
     - 1 - constant alpha
   * - ``FACTOR_SRC_ALPHA_SATURATE``
     - min(source alpha, 1 - destination alpha)
     - 1

In fixed point, 1 is ``M`` and ``1 - u`` is ``M - u``, both exact. In binary32,
``1 - x`` is one RNE subtraction.

With blending disabled for a target (``enable`` clear) the converted source is
written as it is.

Blending of RGBA16F
-------------------

Source and destination are converted exactly from binary16 to binary32, and
the constant color is taken as given. Nothing is clamped. Each product, sum
and difference in the table is one binary32 operation (products first, then
the sum or difference), and the result is rounded once to binary16 (RNE,
overflow to infinity). ``min`` and ``max`` return the canonical NaN when either
operand is NaN, and otherwise the lesser or greater operand, with -0.0 less
than +0.0. With blending disabled the returned binary16 value is written
unchanged.

Advanced equations
~~~~~~~~~~~~~~~~~~

``BLEND_MULTIPLY`` to ``BLEND_HSL_LUMINOSITY`` are the advanced equations of
OpenGL ES 3.2. They are legal only when exactly one render target is enabled,
and then ``eq_rgb`` selects the equation for all four channels, and
``eq_alpha`` and the factors are ignored. They are evaluated in binary32 for
every format. Source and destination channels are converted to binary32 and
clamped to ``[0, 1]`` (NaN becomes 0), and the destination alpha of RGB565 is
1.0. Colors are taken as premultiplied, so first

``cs = rgb_s * recip(as)`` when ``as > 0``, otherwise ``cs = 0``, and
``cd = rgb_d * recip(ad)`` when ``ad > 0``, otherwise ``cd = 0``

per channel. Then ``p0 = as * ad``, ``p1 = as * (1 - ad)`` and
``p2 = ad * (1 - as)``, and the result is

``rgb = ((f(cs, cd) * p0) + (cs * p1)) + (cd * p2)`` and ``alpha = (p0 + p1) + p2``

with every operation rounded to binary32. The per-channel functions are
evaluated exactly as written, left to right within a parenthesis level.

.. list-table:: Per-channel functions f(cs, cd)
   :header-rows: 1

   * - equation
     - f
   * - ``BLEND_MULTIPLY``
     - ``cs * cd``
   * - ``BLEND_SCREEN``
     - ``(cs + cd) - (cs * cd)``
   * - ``BLEND_OVERLAY``
     - ``cd <= 0.5`` : ``(2 * cs) * cd``, else ``1 - ((2 * (1 - cs)) * (1 - cd))``
   * - ``BLEND_DARKEN``
     - ``min(cs, cd)``
   * - ``BLEND_LIGHTEN``
     - ``max(cs, cd)``
   * - ``BLEND_COLORDODGE``
     - ``cd <= 0`` : 0, else ``cs >= 1`` : 1, else ``min(1, cd * recip(1 - cs))``
   * - ``BLEND_COLORBURN``
     - ``cd >= 1`` : 1, else ``cs <= 0`` : 0, else ``1 - min(1, (1 - cd) * recip(cs))``
   * - ``BLEND_HARDLIGHT``
     - ``cs <= 0.5`` : ``(2 * cs) * cd``, else ``1 - ((2 * (1 - cs)) * (1 - cd))``
   * - ``BLEND_SOFTLIGHT``
     - ``cs <= 0.5`` : ``cd - (((1 - (2 * cs)) * cd) * (1 - cd))``,
       else ``cd <= 0.25`` : ``cd + ((((2 * cs) - 1) * cd) * ((((16 * cd) - 12) * cd) + 3))``,
       else ``cd + (((2 * cs) - 1) * (sqrt(cd) - cd))``
   * - ``BLEND_DIFFERENCE``
     - ``|cd - cs|``
   * - ``BLEND_EXCLUSION``
     - ``(cs + cd) - ((2 * cs) * cd)``

The HSL equations act on the color as a whole, with these helpers (the
constants are the binary32 values ``0x3E99999A``, ``0x3F170A3D`` and
``0x3DE147AE`` of 0.30, 0.59 and 0.11):

- ``lum(c) = ((0.30 * c.r) + (0.59 * c.g)) + (0.11 * c.b)``
- ``mn(c) = min(min(c.r, c.g), c.b)``, ``mx(c) = max(max(c.r, c.g), c.b)``,
  ``sat(c) = mx(c) - mn(c)``
- ``clipcolor(c)``: with ``l = lum(c)``, ``lo = mn(c)`` and ``hi = mx(c)``
  taken first, if ``lo < 0`` then every channel becomes
  ``l + (((c - l) * l) * recip(l - lo))``, and then, if ``hi > 1``, every
  channel of the updated color becomes
  ``l + (((c - l) * (1 - l)) * recip(hi - l))``
- ``setlum(c, cl) = clipcolor(c + (lum(cl) - lum(c)))``, the difference
  computed once and added to each channel
- ``setlumsat(c, cs, cl)``: if ``sat(c) > 0`` each channel becomes
  ``((c - mn(c)) * sat(cs)) * recip(sat(c))``, otherwise 0, and the result is
  ``setlum`` of that with ``cl``

``BLEND_HSL_HUE`` is ``setlumsat(cs, cd, cd)``, ``BLEND_HSL_SATURATION``
``setlumsat(cd, cs, cd)``, ``BLEND_HSL_COLOR`` ``setlum(cs, cd)`` and
``BLEND_HSL_LUMINOSITY`` ``setlum(cd, cs)``. ``min`` and ``max`` here return
the first operand when the two compare equal. The binary32 result is stored
as ``round(clamp(x, 0, 1) * M)`` for a fixed-point format (with the dither of
RGB565 below) and rounded once to binary16 for RGBA16F.

The equations are evaluated by ``fsn_cbe_advanced``, one sample per request.
It takes the shader's binary32 source as returned and the stored destination
converted exactly to binary32, applies the clamp above itself, and returns the
binary32 result before the store conversion. Responses leave in request order.

.. list-table:: ``fsn_cbe_advanced`` ports
   :header-rows: 1

   * - port
     - direction
     - meaning
   * - ``req_valid_i``, ``req_ready_o``
     - in, out
     - request handshake
   * - ``req_equation_i``
     - in
     - ``BLEND_MULTIPLY`` to ``BLEND_HSL_LUMINOSITY``
   * - ``req_source_i``
     - in
     - r, g, b, a of the source (``[0]`` is r), binary32, not clamped
   * - ``req_destination_i``
     - in
     - r, g, b, a of the destination, binary32 (1.0 for the alpha of RGB565)
   * - ``rsp_valid_o``, ``rsp_ready_i``
     - out, in
     - response handshake
   * - ``rsp_color_o``
     - out
     - r, g, b, a of the result, binary32

The unit runs a fixed program for each equation and issues one step of it per
clock. It has three lanes, each with an adder, a multiplier, a reciprocal, a
square root and a compare-and-select stage. A step that acts on every color
channel issues to all three lanes in the same clock, one channel a lane, and a
step on a single value (the alphas, the factors ``p0`` to ``p2``, and ``lum``,
``mn``, ``mx`` and ``sat`` of the HSL equations) runs in lane 0 alone. Each
operation is one of the binary32 operations written above, in the stated
order. Both sides of every condition are computed and the result is selected,
so the number of clocks depends on the equation and never on the operand
values. The unit holds two samples at once in both builds and issues for the
older one first. Each register context holds one sample and takes the next
request once it has issued the last operation of its current one. No request
is taken during reset or in the first clock after it. Equation codes outside
the advanced range must not be sent, and the unit runs the multiply program
for them.

The rates below are averages over 24 back-to-back requests of one equation with
the response always taken (``make test``, tests ``blend_advanced_large`` and
``blend_advanced_small``, which print them). Latency runs from the clock that
takes a request to the clock that delivers its response, on an idle unit. Since
a response is captured into a two-entry buffer, a response held back by
``rsp_ready_i`` stalls the unit only when that buffer is full. The program is
a chain of dependent steps for most of its length, so a sample takes about
half its latency even with three lanes.

.. list-table:: Clocks per sample of the advanced equations, the same in both builds
   :header-rows: 1

   * - equations
     - clocks per sample
     - latency
   * - ``BLEND_DARKEN``, ``BLEND_LIGHTEN``
     - 27.0
     - 57
   * - ``BLEND_MULTIPLY``
     - 28.9
     - 62
   * - ``BLEND_DIFFERENCE``
     - 31.0
     - 65
   * - ``BLEND_SCREEN``
     - 32.9
     - 71
   * - ``BLEND_EXCLUSION``
     - 36.4
     - 78
   * - ``BLEND_OVERLAY``, ``BLEND_HARDLIGHT``
     - 41.5
     - 87
   * - ``BLEND_COLORDODGE``, ``BLEND_COLORBURN``
     - 45.6
     - 93
   * - ``BLEND_SOFTLIGHT``
     - 62.1
     - 124
   * - ``BLEND_HSL_COLOR``
     - 106.3
     - 211
   * - ``BLEND_HSL_LUMINOSITY``
     - 106.6
     - 212
   * - ``BLEND_HSL_HUE``
     - 131.1
     - 258
   * - ``BLEND_HSL_SATURATION``
     - 131.2
     - 259

Write masks
-----------

Bit ``c`` of ``write_mask`` enables channel ``c`` (r is bit 0, alpha bit 3).
A disabled channel keeps its stored value. Bit 3 has no effect on RGB565.

Dither
------

When ``dither`` is set in the blend state, every channel of an RGB565 target
uses a position-dependent threshold in place of the 1/2 of ``round`` in its
final rounding: ``floor(x + (2*D + 1) / 32)`` with ``D`` taken from the matrix
below at ``(px mod 4, py mod 4)`` of the render-target pixel. The final
rounding is the conversion of the source when blending is off, the division by
``M`` of the add and subtract equations, and the conversion of an advanced
equation's result. Operand conversions, minimum and maximum are not dithered,
and the other formats are never dithered. All four samples of a pixel use the
same threshold.

.. list-table:: Ordered dither matrix D
   :header-rows: 1
   :stub-columns: 1

   * -
     - px mod 4 = 0
     - 1
     - 2
     - 3
   * - py mod 4 = 0
     - 0
     - 8
     - 2
     - 10
   * - 1
     - 12
     - 4
     - 14
     - 6
   * - 2
     - 3
     - 11
     - 1
     - 9
   * - 3
     - 15
     - 7
     - 13
     - 5

Color update rate
-----------------

The color back end has one tile-buffer bank per lane. Quads are spread over
the banks by the low bits of their quad coordinates (``{qy[0], qx[0]}`` in the
large build), and each bank starts at most one quad-word update per clock. A
quad with several enabled targets is updated one target after the other, the
lowest first.

.. list-table:: Bank time per quad and target
   :header-rows: 1

   * - update
     - clocks
     - write after start
   * - 32-bit format, every sample covered, blending off, every channel written
     - 1 (a write)
     - 5
   * - any other update of a 32-bit format
     - 2 (a read and a write)
     - 5
   * - RGBA16F, every sample covered, blending off, every channel written
     - 2 (two writes)
     - 5 and 6
   * - any other update of RGBA16F
     - 4 (two reads and two writes)
     - 28 and 29
   * - advanced equation, any format
     - the clocks per sample for each covered sample, and the reads and writes
     - after the last sample

A quad word whose flag still marks it clear is not read, so its first update
costs only its writes. An update of a quad word that still has a write
pending waits until that write is one clock away and then takes its data from
the write port instead of reading the buffer. Two updates of one 32-bit quad
word therefore start at least 4 clocks apart, and two of one RGBA16F quad at
least 27 clocks apart. Updates of other quad words pass a waiting one only in
the other banks.

The advanced equations are evaluated one covered sample at a time in the one
``fsn_cbe_advanced`` of the block, which the banks take in turn for a whole
quad. The bank first lets its pending writes land, reads the quad's words,
sends the covered samples, converts each result to the target's format, and
writes the words back, and it starts nothing else in the meantime. The clocks
per sample are those of the table in Advanced equations.

.. list-table:: Measured update rates, in quads per clock (``make test``, tests
   ``color_blend_large`` and ``color_blend_small``)
   :header-rows: 1

   * - stream of quads, one target, each lane on its own bank
     - large build
     - small build
     - the test fails below
   * - RGBA8, opaque and fully covered
     - 4.00
     - 1.00
     - 0.9 per lane
   * - RGBA8, blended
     - 1.99
     - 0.51
     - 0.45 per lane
   * - RGBA16F, opaque and fully covered
     - 2.01
     - 0.50
     - 0.45 per lane
   * - RGBA16F, blended
     - 0.93
     - 0.23
     - 0.22 per lane

Each stream is 128 quads per lane, measured after every quad of the stream
has been written once, so that no word is still clear.

Resolve
-------

A resolved target receives per pixel and channel the rounded mean of the four
samples. For the fixed-point formats this is ``floor((u0 + u1 + u2 + u3 + 2) / 4)``
at the channel's width. For RGBA16F it is
``((s0 + s1) + (s2 + s3)) * 0.25`` in binary32, rounded once to binary16, with
the samples converted exactly to binary32. A per-sample target receives the
samples unchanged.

Tile signature
--------------

The signature of a tile and render target is the CRC-32 of zlib (reflected
polynomial ``0xEDB88320``, initial value and final XOR ``0xFFFFFFFF``, so
``zlib.crc32`` with a start value of 0) over the bytes that the tile writes to
that target, taken in increasing address order. Only the pixels inside the
render target count, so the tiles on the right and bottom edges cover fewer
bytes. The layouts and the signature array are in :doc:`memory`.
