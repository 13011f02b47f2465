Quad ordering
=============

Every sample's color, depth and stencil updates land in submission order,
whatever order the shader returns quads in. The depth unit (``fsn_zs``)
decides at its early stage how each quad is tested, and the ordering unit
(``fsn_qord``) owns the tags, links the quads of each sample position into a
chain in submission order, holds returned payloads until their turn and
retires them. Quads at different positions retire in any order.

Tags
----

A tag names one quad between dispatch and retirement. It holds an index and a
generation.

.. list-table::
   :header-rows: 1

   * - field
     - large build
     - small build
     - use
   * - ``tag.idx``
     - 8 bits (256 tags)
     - 6 bits (64 tags)
     - index of the per-tag tables
   * - ``tag.gen``
     - 2 bits
     - 2 bits
     - generation, compared on every return
   * - lane
     - ``tag.idx`` modulo 4
     - 0
     - dispatch and return lane of the tag

Each lane allocates from its own free list, which holds the tags of that lane.
A quad is always dispatched on the lane of its color bank, so every quad of one
sample position uses one lane, and a position's chain, ready queue and bank
stay in one lane.

A late or demoted quad takes its tag at the early stage, when its mode is
decided, and an early quad takes its tag at dispatch, after the early test.
An early quad that no sample passed leaves the lane at the early stage and
never takes a tag. Every other quad waits for dispatch in the lane's hold
queue of 8 quads, in rasterization order, and joins its position's chain when
it leaves the queue. It then waits in the barycentric unit's queue of 32 quads
a lane until the dispatch port takes it. Tag exhaustion on a lane stalls the lane's dispatch at the
head of the hold queue, while the early tests and kills of the quads behind it
go on until the queue is full. A quad that the early test kills therefore never
waits for a quad that waits for a tag.

The late and demoted quads that hold a tag but are not yet dispatched sit in
the pending queue of the early stage (6 quads) or in the hold queue, so there
are at most 14 of them in a lane. This must stay below the lane's 64 tags,
because an early quad at the head of the hold queue takes a tag that a
dispatched quad gives back, and a lane whose tags were all held behind that
quad could never dispatch again. Elaboration of ``fsn_qord`` stops with an
error for a configuration that breaks this rule.

The generation of an index advances by one when its quad retires and when an
abort reclaims it. A quad that the early test culls after its tag was taken
gives the tag back unchanged, because the shader never saw it.

Depth modes
-----------

The early stage of the depth unit fixes the depth mode of each quad, in
rasterization order. It keeps a pending count per sample position, which
counts the late and demoted quads in flight there.

.. list-table::
   :header-rows: 1

   * - mode
     - condition at the early stage
     - depth and stencil test and update
   * - early
     - the draw declares neither discard nor shader depth, the early test is
       enabled, and the position's pending count is zero
     - at the early stage, before dispatch
   * - late
     - the draw declares discard or shader depth, or its early test is
       disabled
     - at retirement
   * - demoted
     - the draw allows early, but the position's pending count is not zero
     - at retirement, as a late quad

A late or demoted quad increments the pending count when its mode is decided.
The count reaches at most the 64 tags of one lane, so it is 7 bits wide in
both builds.
Its retirement decrements the count in the cycle its depth write lands, so an
early decision in the next cycle reads the written depth. An early quad's
color is still written at retirement, in its turn in the chain. The sample
depths of a late or demoted quad are computed at the early stage and kept in
the late depth storage of its tag until retirement.

Interlock tables
----------------

.. list-table::
   :header-rows: 1

   * - table
     - entries
     - contents
   * - tail table
     - one per buffer and quad position
     - valid bit and the tag of the youngest quad in flight at the position
   * - successor link
     - one per tag
     - valid bit and the tag of the next younger quad at the same position
   * - quad context
     - one per tag
     - position, buffer, coverage, draw, depth mode, facing, ``head`` (oldest
       in flight at its position), ``returned``
   * - reorder storage
     - one per tag, banked by lane
     - returned colors and keep mask
   * - late depth storage
     - one per tag
     - 16 sample depths written at the early stage
   * - ready queue
     - one per lane, as deep as the lane's tags
     - tags whose quad is both ``head`` and ``returned``, in the order they
       became so
   * - free list
     - one per lane
     - the lane's free tags

At dispatch, the new tag ``n`` reads the tail entry of its position. If the
entry is invalid, ``n`` is the head. Otherwise ``n`` is written as the
successor of the tail tag and is not the head. The tail entry then names
``n``.

A return with a live tag and its current generation writes the reorder
storage and sets ``returned``. The tag enters the ready queue if it is the
head.

Retirement
----------

Retirement takes the tag at the front of the lane's ready queue and runs two
stages. The first reads the depth and stencil bank, the color bank, the
reorder storage and the late depth storage. The second applies the late depth
and stencil test of a late or demoted quad with the keep mask, then blending
and the color write, frees the tag and unlinks it. If the tail entry names the
retiring tag, the entry is cleared. Otherwise the successor becomes the head,
and it enters the ready queue if it has returned.

A color bank is one-port, so a retirement that reads color starts only in a
cycle in which the previous one on the bank does not write (one retirement per
two cycles). The depth and stencil bank has one read and one write port shared
by the early stage and retirement. Retirement wins the read port, and the early
stage needs it only for an early quad, so a late or demoted quad can be
dispatched in the same cycle as a retirement. A stage whose read was issued
before the last write to the same position takes the written value by
forwarding.

Two same-cycle cases need a bypass, because each stage reads the tables as they
were at the start of the cycle.

* A quad dispatched behind the tail tag that retires in the same cycle becomes
  the head at once. Without this, the retirement finds itself in the tail
  entry and makes no successor the head, while the dispatch links the new tag
  behind it, and the new quad does not retire.
* A successor that is made head in the cycle its return arrives enters the
  ready queue. Without this, the return sees a quad that is not the head and
  the retirement sees a quad that has not returned, and neither queues it.

The ready queue therefore takes up to two entries per cycle, one from a return
and one from a retirement.

Returned keep mask and depth
----------------------------

A draw declares in its state whether its shader may discard and whether it
writes depth. Retirement uses the returned keep mask only if the draw declares
discard, and the returned depth only if it declares shader depth. Otherwise
all dispatched samples are kept and the interpolated depth is used, and a
keep mask with a cleared bit on a dispatched sample or a set ``depth_valid``
is logged as ``ERR_UNDECLARED``. The rule is the same for early and demoted
quads, so the image does not depend on whether a quad was demoted, which
depends on shader latency. A draw that declares shader depth and returns
``depth_valid`` clear uses the interpolated depth for that quad, without a log
entry.

Returned tags
-------------

.. list-table::
   :header-rows: 1

   * - return
     - action
   * - index not in flight
     - dropped, ``ERR_TAG_UNKNOWN``
   * - index in flight with another generation
     - dropped, ``ERR_TAG_GENERATION``
   * - index in flight with its generation, already returned
     - dropped, ``ERR_TAG_DUPLICATE``
   * - on a lane other than the tag's lane
     - dropped, ``ERR_TAG_LANE``
   * - index in flight with its generation, not yet returned
     - taken

A return that names a live tag with its current generation is taken, whether
the shader meant it for that quad or not. A spurious return of that kind, or a
late return of a quad whose index has since been reused until its generation
came round again (with 2 bits, on every fourth use of the index), therefore
replaces the live quad's payload. The live quad's own return then arrives as a
surplus and is dropped and logged. The error is logged once that return
arrives, which can be after the write-out of the tile that the wrong payload
reached.

Hierarchical Z
--------------

The rasterizer keeps a depth bound for every 8x8 block of each tile buffer and
rejects the quads that would fail the depth test against every depth the block
can hold. The bound is kept per bank, so a block has four bounds in the large
build (one for the four quads of each bank) and one in the small build. Each
rasterizer lane owns the bounds of its bank and tests its own quads, so the
lanes never wait for each other and the rasterizer keeps its rate.

Bounds and quad range
~~~~~~~~~~~~~~~~~~~~~

A bound is a pair ``[low, high]`` of 49-bit fixed-point depths, on the scale of
the interpolated depth (1.0 is ``2**48``). It is conservative when, for every
depth value ``v`` that the block holds or that a quad in flight can still write
there, ``low`` is at most the smallest interpolated depth that converts to
``v`` or more, and ``high`` is at least the largest interpolated depth that
converts to ``v`` or less. The conversion is the one of :doc:`numerics` for the
pass's depth format, and depth values compare as unsigned 32-bit integers, as
in the depth unit.

A stored value ``v`` is turned into a bound by its center ``c`` and a margin of
``2**25``, which exceeds the width of any rounding interval of either format.

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - format
     - ``c``
     - out of range
   * - D24S8
     - ``v * (2**24 + 1)``
     - ``v`` above ``0x00FFFFFF``
   * - D32F
     - ``v * 2**48`` rounded down, 0 below an exponent of 102
     - ``v`` above ``0x3F800000`` as an unsigned integer

The bound of ``v`` is ``[max(c - 2**25, 0), min(c + 2**25, 2**48)]``, and
``[2**48, 2**48]`` for a value out of range, which every incoming depth is
below. The bound with no information is ``[0, 2**48]``.

The rasterizer takes, for each quad, the smallest and largest interpolated
depth of its covered samples (``zmin`` and ``zmax``), after the clamp to
``[0, 2**48]``.

Rejection
~~~~~~~~~

A quad is tested when its draw has ``hiz_enable`` and the depth test enabled,
does not declare shader depth, and a failed depth test leaves its stencil
alone. The last condition holds when stencil is disabled, the format is D32F,
the face's write mask is zero, or the face's ``fail_op`` and
``depth_fail_op`` are both ``KEEP``. A tested quad is rejected as follows.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - compare function
     - rejected when
   * - ``NEVER``
     - always
   * - ``LESS``, ``LEQUAL``
     - ``zmin > high``
   * - ``GREATER``, ``GEQUAL``
     - ``zmax < low``
   * - ``EQUAL``
     - ``zmin > high`` or ``zmax < low``
   * - ``NOTEQUAL``, ``ALWAYS``
     - never

A rejected quad leaves the rasterizer with its lane's valid bit clear and is
counted in ``hiz_reject``. A beat keeps its place in the output stream when all
its quads are rejected, so rejection never stalls the rasterizer. The decision
is taken against the bound as it is when the beat is first offered, and kept
while the beat waits for ready, so a tightening that arrives meanwhile cannot
change an offered beat.

Loosening
~~~~~~~~~

Every loosening is applied when the beat that carries it leaves the
rasterizer, in rasterization order, whether or not the draw has
``hiz_enable``. A quad that is not rejected and whose draw writes depth (depth
test enabled, writes enabled, compare function other than ``NEVER`` and
``EQUAL``) loosens its bound:

* ``LESS``, ``LEQUAL``, ``NOTEQUAL`` and ``ALWAYS`` lower ``low`` to
  ``zmin - 2**25`` (at least 0) where that is below it,
* ``GREATER``, ``GEQUAL``, ``NOTEQUAL`` and ``ALWAYS`` raise ``high`` to
  ``zmax + 2**25`` (at most ``2**48``) where that is above it,
* a draw with shader depth uses 0 and ``2**48`` in place of the two ends, so
  it removes the bound in the directions its compare function can move.

Each such quad also increments the bound's 12-bit loosening count and leaves
with ``hiz_loosen`` set. The bit is the same for all quads of a beat, because
it follows from the draw's state alone. A quad counts whether or not it moves
the bound, because a quad that writes inside the bound can still write outside
a tightening that the depth unit computed before it landed.

Tightening
~~~~~~~~~~

Each bank of the depth unit folds every word it writes into a candidate for the
word's block: the smallest and largest depth of all 16 samples of the word,
and a bit per quad of the block in the bank. The same fold counts the written
quads whose ``hiz_loosen`` is set (an early quad at the early stage, also when
it is culled there, and a late or demoted quad at retirement). Once every quad
of the block in the bank has been written since the candidate started, the
bank sends the candidate's bound to the rasterizer lane with the count, the
buffer, the block and the buffer's tile parity, and starts a new candidate.

Reload writes are not folded. A reloaded tile is written into its buffer
before its tile start reaches the depth unit, while the candidates and the
parity still belong to the buffer's previous tile. A folded reload word would
complete a candidate of that tile and narrow its bound to depths it does not
hold. A reloaded block therefore keeps the bound ``[0, 2**48]`` until every
quad of the block in the bank has been written again by the tile's draws.

The rasterizer registers a tightening as it arrives and applies it in the
next cycle, only when its count equals the bound's loosening count and its
parity equals the buffer's, and then narrows the bound to the intersection of
both. Otherwise the tightening is dropped. It is also dropped when a loosening
of the same bound leaves in that cycle, which is safe because dropping a
tightening only keeps the bound wider.

Equal counts mean that every quad that could write the block had landed when
the candidate was sent, so the candidate covers all that the block can hold.
The number of loosening quads of one bound accepted and not yet folded stays
below the lane's tags plus the queues between the units, far below the 4,096
that the 12-bit count can tell apart.

Tile start and abort
~~~~~~~~~~~~~~~~~~~~

A tile start marker sets every bound of its buffer to the bound of the pass's
depth clear value, or to ``[0, 2**48]`` for a reloaded tile, clears the counts
and toggles the buffer's parity. The ordering unit sends the depth unit a clear
for every tile start, reloaded or not. The depth unit sets the clear flags only
for a tile that is not reloaded, and in both cases it restarts the candidates,
clears the counts and toggles the parity of the buffer. A tightening computed
for the buffer's previous tile therefore never applies to the new one.

An abort sets every bound to ``[0, 2**48]``, clears every count, candidate and
parity, and drops the tightenings in flight.

Watchdog and abort
------------------

The age of a tag starts when the dispatch port takes its quad, so a quad that
waits for the port does not age. The barycentric unit reports every handshake
of the port, with the tag and its generation, one cycle later. A report starts
the age of a tag only when the tag waits for its return, has that generation
and has not been reported before. Any other report comes from a quad whose tag
was freed or reclaimed since, and is ignored. A report changes no tag state,
and a return that the shader sends in the cycle after the handshake, no later
than the report, is taken as usual. Ages are counted in ticks of a quarter of ``AGE_LIMIT``
cycles. A reported tag that has not returned after five ticks, that is about
``AGE_LIMIT`` to 1.25 times ``AGE_LIMIT`` cycles after the handshake, is logged
as ``ERR_QUAD_LOST`` and aborts the pass. A dispatch port that stops taking
quads is therefore never logged, and the pass waits for it until it is
aborted.

During the abort, dispatch and retirement stop. Quad ordering hands the
barycentric unit the quad that it was offering when the abort rose and sends
no other. The barycentric unit withdraws its offer on the dispatch port, drops
every quad in its queues and arithmetic without a handshake and reports none
of them, so the drain does not wait for ``disp_ready_i``. The quads waiting
ahead of the early stage are discarded, and every tag in flight is reclaimed
with its generation advanced. A dropped quad is never reported, and neither
the reclaim nor the idle state of quad ordering waits for a report. Pending counts, tail entries and the hierarchical Z bounds of the pass
are cleared. The return port keeps accepting returns during and after the abort.
A return for a tag not yet reclaimed is checked as usual and its payload is
discarded with the tag, and a return for a reclaimed tag is dropped as
``ERR_TAG_UNKNOWN`` or ``ERR_TAG_GENERATION``.

Protocol models
---------------

Two Murphi models in ``dv/murphi`` check the protocol. ``make model`` runs them
with the rumur model checker and fails if a model reports an error, a deadlock
or a violated liveness property, or if a run exceeds five minutes. It does not
run in CI.

The message model (``qord_msg.m``) covers dispatch with tag and generation,
shader returns in any order, retirement, the early, late and demoted modes from
the pending count, tag reuse, hierarchical Z loosening and tightening on one
block, the age watchdog with abort and tag reclaim, and returns that arrive
during and after the abort. A return can carry any keep mask and depth for a
field the draw did not declare. In its run with bogus returns, one return
names any index and generation with any payload, which covers unknown,
duplicate and wrong-generation tags. Returns are the only messages that can
arrive in any state. Each is classified by the state of its tag, and a return
of a live quad that is dropped, without an earlier spoofed or stale return
having taken its tag, fails an assertion.

The pipeline model (``qord_pipe.m``) follows one lane cycle by cycle. It holds
the tail table, successor links, quad context with ``head`` and ``returned``,
reorder storage, the ready queue, the free list, the two early stages, the two
retirement stages, the shared depth bank with forwarding, the one-port color
bank and the return lane. It has only the stalls stated above (tag exhaustion,
the read port, the color bank) and the bypasses stated above.

.. list-table::
   :header-rows: 1

   * - property
     - message model
     - pipeline model
   * - a tag has one owner (free list, early stage or one chain)
     - yes
     - yes
   * - chains, successor links and tail entries follow submission order, and
       the head is the oldest quad at its position
     - chains only
     - yes
   * - a position retires in submission order
     - yes
     - yes
   * - the pending count equals the late and demoted quads in flight
     - yes
     - yes
   * - a quad waiting for its return is held by the shader
     - yes
     - yes
   * - a returned head is queued or retiring
     - no ready queue
     - yes
   * - a drained tile equals in-order application of the draws
     - yes, unless an error was logged
     - yes
   * - the maximum depth bound covers the in-order depth
     - yes
     - no
   * - every quad retires or is reclaimed (from every state a drained state
       is reachable)
     - yes
     - yes

.. list-table::
   :header-rows: 1

   * - run (``make model``)
     - size
     - states
   * - ``model-message``
     - 2 positions, 3 tags, 1 generation bit, 3 quads
     - 1,135,180
   * - ``model-message-bogus``
     - as above with 2 quads and one bogus return
     - 67,495
   * - ``model-pipeline``
     - 2 positions, 3 tags, 4 quads, one lane
     - 1,413,946

With two verifier threads (``MODEL_THREADS=2``) on a host that other jobs kept
at a load average of 60 to 90, the message model took 277 seconds and the
pipeline model 194 seconds. Every quad is one draw with its own state, drawn
from LESS or ALWAYS at depth 0 or 1 over a cleared depth of 2, with or without
declared discard or shader depth, and one LESS kind without depth writes.

The message model loosens the maximum bound as the rasterizer does. Every quad
whose draw writes depth counts as loosening, whether or not it moves the bound.
Only an ALWAYS quad raises the maximum, and a LESS quad with shader depth
leaves it alone, because its test can only lower the stored depth.

The models leave out the following.

* The message model runs bogus returns at two quads only, because at three
  quads the run comes close to the five-minute limit.
* The models have one lane and one buffer. Wrong-lane returns, chains across
  lanes and two tiles in flight are not modelled.
* A quad has one sample, and stencil, blending and the minimum bound with
  GREATER tests are not modelled. The maximum bound with LESS and ALWAYS is.
* The age limit is not timed. A return that the shader holds past the limit is
  marked overdue, and the watchdog fires only on an overdue quad.
* The pipeline model has an honest shader (each dispatched tag returns once),
  no generations, no abort, and no hierarchical Z.
* The pipeline model has no hold queue. A quad that passes the early test is
  dispatched from the early stage, and a kill waits behind it. The hold queue
  keeps the order of the quads that pass, so the chains that the model builds
  are the same.
* Progress is checked as reachability of a drained state from every state,
  without fairness.

Decisions
---------

The architecture left the following open, and the models were run with them.

* The generation advances at retirement and at reclaim, and a tag given back
  by a culled quad keeps its generation.
* A quad uses the lane of its color bank.
* The pending count falls in the cycle of the late depth write.
* Retirement has priority on the depth read port, which the early stage needs
  only for early quads.
* The two same-cycle bypasses of the interlock, and a ready queue that takes
  two entries per cycle.
* An undeclared keep mask or depth is ignored and logged, and a declared depth
  without ``depth_valid`` falls back to the interpolated depth.
* Loosening quads are numbered per block, and a tightening applies only when
  every numbered quad had been resolved when it was computed. Every quad whose
  draw writes depth is numbered, also one that does not move the bound at its
  acceptance. Numbering only the quads that move the bound fails: an ALWAYS
  quad accepted under the cleared maximum leaves the bound as it is, and a
  tightening computed before it lands then applies and drops the maximum
  below the depth that the quad writes (``model-hiz-unmoved``).
* A return with a live tag and its current generation is taken, and the
  surplus return that follows is logged.
* An abort reclaims every tag with its generation advanced and clears the
  pending counts, tail entries and hierarchical Z bounds of the pass.

Counterexamples
---------------

``make model`` replays each counterexample below on a copy of a model with the
decision undone, and passes only if the named property fails. Each must also be
carried as a test of the RTL testbench. The tests use depths in [0, 1] with
the buffer cleared to 1.0, and P is one quad position.

.. list-table::
   :header-rows: 1

   * - test
     - stimulus
     - expected
   * - ``qord_hiz_tighten``
       (``model-hiz-tightening``, ``model-hiz-unmoved``)
     - Hierarchical Z on, one 8x8 block cleared to 1.0. Draw 1 (LESS, z = 0.5,
       writes) covers the block. Draw 2 (ALWAYS, z = 0.9, writes) is accepted
       by the rasterizer before draw 1's tightening of the maximum to 0.5
       reaches it. Draw 3 (LESS, z = 0.7) covers the block.
     - Draw 1's tightening is dropped. Draw 3 is visible, with depth 0.7 and
       its color on every sample of the block.
   * - ``qord_undeclared_keep``
       (``model-undeclared-keep``)
     - Draw 1 (LESS, z = 0.5) declares discard and keeps all samples at P.
       Draw 2 (LESS, z = 0.3) declares neither discard nor shader depth, and
       its shader returns keep mask zero and a valid depth of 0.9 at P. Run
       once with draw 1's return held until draw 2 is demoted, and once with
       draw 1 retired before draw 2 reaches the early stage. Repeat with draw
       2 alone.
     - Every run gives depth 0.3 and draw 2's color at P, and one
       ``ERR_UNDECLARED`` entry per returned quad of draw 2.
   * - ``qord_spoofed_return``
       (``model-spoofed-return``)
     - A late quad Q (discard declared, keep mask zero) is the only quad in
       flight at its position. A return
       with Q's tag, its current generation and all samples kept is injected
       before Q's own return.
     - The injected return is taken and Q retires with it. Q's own return is
       dropped and logged (``ERR_TAG_UNKNOWN`` while the tag is free,
       ``ERR_TAG_GENERATION`` once it is reused), and the block reaches idle.
   * - ``qord_stale_return``
       (``model-stale-return``)
     - Quad Q1 (tag T) does not return within the age limit, and the watchdog
       aborts the pass. The next pass dispatches on T until T's generation
       equals Q1's again (the fourth dispatch on T after the abort), and Q1's
       return arrives before that quad's own.
     - Q1's return is taken for the live quad. The live quad's own return is
       dropped and logged, and the block reaches idle.
   * - ``qord_link_race``
       (``model-link-race``)
     - At P, an early quad A returns, and a discard quad B reaches dispatch in
       the cycle that A's retirement writes.
     - B becomes the head, retires after its return, and its update lands
       after A's.
   * - ``qord_ready_race``
       (``model-ready-race``)
     - At P, quad A retires, and the return of the next quad B arrives in the
       cycle that A's retirement makes B the head.
     - B enters the ready queue and retires.
   * - ``qord_forward``
       (``model-no-forwarding``)
     - Two early quads at P on consecutive cycles, LESS with z = 0.0 and then
       LESS with z = 0.5, over a depth of 1.0.
     - The second quad is culled. P holds depth 0.0 and the first quad's color.

The spoofed and stale returns are not faults of the design. They follow from
the rule that a live tag with its current generation is taken, and their tests
check that the surplus return is logged and that the block does not hang.
