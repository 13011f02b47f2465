Formal proofs
=============

Two blocks are proved with SymbiYosys at small sizes: the chunk allocator of the parameter-buffer
manager (``fsn_pbm``) and the quad interlock of one ordering lane (``fsn_qord_lane``). Each proof
puts the unit in a wrapper whose inputs are free, and a checker holds the properties and the
assumptions of the legal protocol. ``make formal`` runs every proof. The simulator runs the same
checkers in two tests of ``make test``, and a bind places them in every top-level test of both
builds.

Structure
---------

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - File (``dv/formal``)
     - Contents
   * - ``fsn_pbm_formal.sv``
     - Wrapper of ``fsn_pbm``, with the allocator registers tapped by hierarchical name
   * - ``fsn_pbm_alloc_check.sv``
     - Ownership model of the pool, allocator properties and protocol assumptions
   * - ``cut/fsn_pbm_pack.sv``, ``cut/fsn_pbm_burst.sv``
     - Port lists of the packer and the burst former without a body, for the allocator task
   * - ``fsn_qord_order_formal.sv``
     - Wrapper of ``fsn_qord_lane`` with an in-order stand-in for the depth unit
   * - ``fsn_qord_order_check.sv``
     - Tag model of the lane, interlock properties and protocol assumptions
   * - ``fsn_qord_order_inv.sv``
     - Invariants that tie the tag model of the interlock checker to the lane's registers, for
       the induction task
   * - ``pbm_alloc.sby``, ``qord_order.sby``
     - Proof tasks
   * - ``formal.mk``
     - Targets ``formal`` and ``formal-mutants``, and the two simulation tests
   * - ``run_mutant.sh``
     - Runs one proof on a copy of the ``rtl`` folder with a planted fault in one file
   * - ``tb_pbm_alloc.sv``, ``tb_qord_order.sv`` and their file lists
     - Random testbenches that run the two wrappers in the simulator
   * - ``dv/tb/fsn_tb_proof_binds.sv``
     - Binds of both checkers into ``fsn_pbm`` and every ``fsn_qord_lane`` of the top-level
       testbench

Both proof files copy the ``rtl`` folder and read the design through ``rtl/fsn_rtl.f``, so a
source file added to a unit is read without a change to the proofs. The allocator task drops the
packer and the burst former from that list and reads their cuts instead.

The units carry concurrent assertions with implications and ``$stable``, which the proof reader
(``read_slang``) does not take. The checker is therefore read first, on its own, and the RTL and
the wrapper are read after it with ``--ignore-assertions``, so that the wrapper instantiates the
checker that is already loaded. As a consequence the wrapper cannot override the checker's
parameters, and the sizes below are the checker's defaults.

Every property is written twice in its checker. The proof form is a clocked ``assert property``
of one expression, which the proofs and the simulator both run. Below ``ifndef FORMAL`` the same
property is written as concurrent SVA with implications and ``$past``, which only the simulator
runs. The assumptions are ``assume property`` statements in the checker, and the simulator checks
them against the testbench's stimulus.

Chunk allocator
---------------

The checker follows the responses of the manager with a model of the pool: the owner of each
chunk (none, block stream or segment stream), the number of chunks handed out, the current chunk
of each stream, the next segment of the segment chunk, the last block pointer and index, and
whether a reservation has failed or a triangle has been granted since the pool started. The model
restarts on ``pool_release`` and when ``phase`` enters ``PHASE_BIN`` from any phase but
``PHASE_PARTIAL``, taken from the control inputs, so binning that resumes after a partial render
keeps the pool of the release, as the manager does.

.. list-table:: Allocator properties
   :header-rows: 1
   :widths: 26 74

   * - Property
     - Statement
   * - ``inside_ok``
     - Every granted block or segment pointer lies in a chunk below ``pool_chunks``.
   * - ``exclusive_ok``
     - A granted chunk is free or owned by the same stream.
   * - ``order_ok``
     - A chunk that is handed out for the first time is the next one in order, starting at 0.
   * - ``once_ok``
     - A stream never returns to a chunk that it has left.
   * - ``segment_order_ok``
     - Segments are 64-byte aligned and handed out in address order within their chunk.
   * - ``block_order_ok``
     - A triangle joins the last block with the next index, or opens a block at index 0 at
       least 13 units (208 bytes) beyond it.
   * - ``sticky_ok``
     - After a failed reservation every reservation fails until the pool starts again.
   * - ``segment_exact_ok``
     - A segment reservation succeeds exactly when a segment is left in the current segment
       chunk or a chunk is free, and no reservation has failed.
   * - ``spare_ok``
     - After a successful triangle reservation a segment is still available.
   * - ``triangle_ok``
     - A triangle reservation does not fail while two chunks are free, or one chunk is free and
       the segment chunk has room.
   * - ``abort_ok``
     - A request decided during an abort is answered with ``fail``.
   * - ``unchanged_ok``
     - A failed reservation leaves every allocator register as it was, apart from the failure
       flag.
   * - ``quiet_ok``
     - A failed reservation queues no write.
   * - ``write_ok``
     - Every write burst of the manager lies inside one chunk of the pool that the block stream
       owns.
   * - ``first_ok``
     - A triangle response carries ``first`` exactly when no triangle has been granted since the
       pool started.
   * - ``restart_ok``
     - The first triangle granted after a start opens a block at index 0 in a chunk handed out
       for the first time, so a resumed primitive's block is written again in the new pool.
   * - ``record_ok``
     - The first triangle granted after a start queues a state record.
   * - ``flush_ok``
     - A flush is answered, outside an abort, only when no write of the manager is outstanding.

The first eight properties together state that no chunk has two owners, that each chunk is handed
out once between pool starts, and that a release returns every chunk, since the next pool hands out
chunk 0 again and a segment reservation must then succeed.

The environment assumptions are those of the binner and the front end: the binner takes every
response at once (``pbm_rsp_ready_i`` is tied high), requests carry a known ``kind``, the pool
starts only when the manager is idle, ``pool_base`` and ``pool_chunks`` change only when the pool
starts, ``abort`` stays asserted until the manager is idle, and a write response comes only for an
outstanding write. Request valid and data are otherwise free, which is a superset of the
handshake rules.

The pool has at most 8 chunks and a 4 KB aligned base. The vertices of a request are drawn from 8
values (``FSN_PBM_FEW_VERTICES``), which gives every pattern of sharing between two triangles,
and the barycentrics are either the plain pattern or not. The task ``bmc`` cuts the packer and the
burst former: their outputs (ready, done and busy flags, write requests) are free inputs, which
is a superset of their behaviour, and ``write_ok`` and ``flush_ok`` are left out. The task
``write`` keeps the whole manager and proves these two with the others.

Quad interlock
--------------

The checker keeps a model of the tags of the lane: taken by a late quad at the early stage, live
in a chain with its place (buffer and position) and its age relative to every other live tag,
sent to the shader, returned, and its generation. It follows these events inside the lane: tag
allocation at the early stage (``alloc_fire``), linking (``link_fire``), the return that is taken
(``ret_accept``), retirement (``chain_step``) and the reclaim of an abort (``reclaim``), and the
dispatch handshake at the ports (``early_valid_o``).

.. list-table:: Interlock properties
   :header-rows: 1
   :widths: 22 78

   * - Property
     - Statement
   * - ``order_ok``
     - A retiring quad is the oldest live quad at its place.
   * - ``take_ok``
     - A tag taken at the early stage is neither taken nor live.
   * - ``link_ok``
     - A tag that joins a chain is not live, and it was taken at the early stage exactly when
       the quad is late.
   * - ``send_ok``
     - A quad sent to the shader has a live tag with its current generation and is sent once.
   * - ``back_ok``
     - A return is taken only for a live tag that was sent and has not returned.
   * - ``step_ok``
     - A retirement names a live tag that has returned, so no quad retires twice.
   * - ``generation_ok``
     - A tag joins a chain with the generation of the model, which advances at retirement and at
       reclaim.
   * - ``drained_ok``
     - When the lane is idle no tag is taken or live, so every quad has retired or was
       reclaimed.
   * - ``progress_ok``
     - With every consumer ready and no abort, a returned quad that is the oldest live quad at
       its place leaves its chain (``chain_step``) at most 4 clocks after the clock in which it
       became so (task ``progress``).

The lane has 4 tags in the configuration of the wrapper (one lane, 16-pixel tiles), and quads
come at two positions in each of the two buffers. The wrapper, the checker and their testbenches
take this configuration (``FORMAL_CFG``) and the lane's struct types from
``dv/formal/fsn_formal_pkg.sv``, so a return carries the 2 tag index bits of the lane. The depth unit stand-in takes one operation at a
time, answers in order, and stalls at will. The shader is honest: a return names a tag that was
sent and has not returned, with its current generation. The wrapper follows the beat decode of
``fsn_qord``: quads and clears do not come together or during an abort, a quad is early only for a
draw that declares neither discard nor shader depth, and no quad has empty coverage. ``abort``
stays asserted until the lane is idle.

Results
-------

.. list-table:: Proofs of ``make formal``
   :header-rows: 1
   :widths: 22 28 12 8 15 15

   * - Proof
     - Properties
     - Engine
     - Depth
     - Processor time
     - Result
   * - ``pbm_alloc-bmc``
     - allocator, without ``write_ok`` and ``flush_ok``
     - abc bmc3
     - 12
     - 200 s
     - pass
   * - ``pbm_alloc-write``
     - allocator with ``write_ok`` and ``flush_ok``
     - abc bmc3
     - 12
     - 137 s
     - pass
   * - ``qord_order-bmc``
     - interlock
     - abc bmc3
     - 14
     - 168 s
     - pass
   * - ``qord_order-progress``
     - interlock with ``progress_ok``
     - abc bmc3
     - 15
     - 223 s
     - pass

``make formal`` is the target that CI runs. It runs the four tasks ``JOBS`` at a time and stops
each after ``FORMAL_TIMEOUT`` seconds of wall time (900 by default). A task passes only when sby
ends with ``PASS``, so a failed, undecided or stopped task fails the target. ABC's bmc3 is
deterministic, and the tasks have no random seed.

The processor times above are the sums that sby reports for each task, from runs of the single
tasks (``make formal-run-TASK FORMAL_TIMEOUT=3600``) on an 8-core host that other jobs kept at a
load average of 50 to 130. Their total is 728 s. Two otherwise idle cores, taking the tasks in
the order of ``make formal JOBS=2``, would finish them in about 7 minutes (423 s of the longer
pair). This is an estimate from the processor times, not a measured run. On the loaded host the
wall times were 1,661 s, 1,227 s, 1,120 s and 1,311 s, and a run of ``make formal JOBS=2``
failed every task at the 900-second limit. A later run, ``make formal JOBS=2
FORMAL_TIMEOUT=1500`` at a load average of 33 to 57, passed all four in 1,114 s (829 s, 611 s,
378 s and 283 s for the tasks in the table's order). CI on a shared host therefore needs a
larger ``FORMAL_TIMEOUT`` than the default. The time of one step roughly doubles beyond these depths.

After the interlock checker took the return tag as index and generation and gained its
progress input, ``qord_order-bmc`` and ``qord_order-progress`` were run again and passed, in
171 s and 351 s of processor time (955 s and 1,748 s of wall time at a load average of 55 to
90). The allocator tasks were not run again, because the proof form of their checker did not
change.

The bounded tasks use ABC. The conversion of its failure traces to signal names stopped with an
error on both designs, so ``aigsmt none`` is set and a failed task names only the assertion and the frame
(``run_mutant.sh`` shows how to find the source line). For a waveform, the task is run again with
the engine ``smtbmc bitwuzla``, which is slower but writes ``engine_0/trace.vcd``.

Every proof of ``make formal`` is bounded. The tasks ``pbm_alloc-prove``, ``qord_order-prove``
and ``qord_order-progress_prove`` run the same properties with abc pdr for an unbounded proof.
None of them decided within 15 minutes, and ``qord_order-prove`` was still undecided after 25
minutes in a later run, so they are not part of ``make formal``. k-induction (smtbmc with
yices, depth 6) on the interlock properties alone failed its induction step on ``drained_ok``
from a state that reset cannot reach, because the tag model of the checker was not tied to the
lane's registers.

Unbounded proof of the interlock
--------------------------------

The task ``qord_order-induct`` adds ``fsn_qord_order_inv.sv``, whose invariants tie the checker
to the lane. They are immediate assertions, so the induction step assumes them on the state it
starts from, and each is proved together with the properties.

.. list-table:: Invariants of the interlock
   :header-rows: 1
   :widths: 18 82

   * - Invariant
     - Statement
   * - ``state_ok``
     - A tag is taken in the model exactly when the lane holds it at the early stage, live
       exactly when it waits, has returned or is selected, and returned exactly when it has
       returned or is selected.
   * - ``gen_ok``
     - Every generation of the model equals the lane's.
   * - ``sent_ok``
     - A live tag has been sent unless it is the one in the dispatch register, and a sent tag is
       live.
   * - ``early_ok``
     - The dispatch register holds a waiting tag with its current generation.
   * - ``chain_ok``
     - A live tag has the place of the model, its place has a tail, and of two live tags at one
       place exactly one is older. The age order is transitive, the head is the oldest live tag
       at its place, the successor of a tag is the next younger one, and a selected tag is a
       head.
   * - ``tail_ok``
     - A valid tail names a live tag at its own place.
   * - ``pend_ok``
     - The early-stage queue and the answer queue have consistent counts and pointers. Every late
       entry holds a distinct tag that the lane holds at the early stage, and these are all such
       tags outside an abort. The queue holds as many entries as there are answers queued, early
       tests in the op register and answers in the depth unit.
   * - ``read_ok``
     - The selected tags on their way to retirement are distinct, selected in the table, and
       carry the table's late flag and place. Outside an abort they are all the selected tags.

An abort drains the queues without retiring their quads, and their tags wait for the reclaim.
The invariants allow fewer tags in the queues than in the table from an abort until the reclaim,
with the checker's assumption that ``abort`` is held until the lane is idle restated in the same
clock.

The task is run by hand (``make formal-run-qord_order-induct``) and is not part of ``make
formal``, because its induction step has not closed. With smtbmc and yices at depth 2, the base
case passes. Each earlier run of the induction step ended in a state that the invariants did not
yet exclude, which led to the present set: invariants written as clocked assertions, which the
step checks one clock late, queues drained by an abort, answers queued without an entry in the
early-stage queue, an answer queue count beyond its depth, and the selection arbiter in its
locked state, which the lane never uses. These runs took 44 s to 204 s of processor time each.
The run with every invariant above cleared the first of its two induction steps after 7 minutes
and was stopped, undecided, after a further 20 minutes on the second, with about 9 minutes of
the solver's processor time on a host at a load average of 55 to 90.

The task ``qord_order-induct_pdr`` runs abc pdr on the same properties and invariants.
Run with every invariant but the arbiter's, it reached frame 13 and was stopped, undecided,
at a wall-clock limit of 25 minutes, after 460 s of ABC's own time.

The bounded task ``qord_order-bmc`` therefore stays in ``make formal``. The allocator has no
invariants yet, so ``pbm_alloc-prove`` is as before.

Fault found
-----------

An earlier version of the lane failed ``send_ok`` at depth 7. A quad that waited in the dispatch
register when an abort started kept ``early_valid_o`` asserted, while the abort reclaimed its tag
and advanced the generation, so the shader could take a quad whose tag was no longer live. The
reclaim now waits until the offered quad has been taken, and ``send_ok`` is part of
``qord_order-bmc`` and of the simulation run ``qord_order_sim``.

Planted faults
--------------

``make formal-mutants`` applies each fault below to a copy of one RTL file and passes only when
the proof fails. These are deliberate test bugs, never switches in the design. All thirteen were
caught in 815 s with ``JOBS=2`` on the loaded host, and the table gives the first assertion that
failed.

.. list-table:: Deliberate test bugs
   :header-rows: 1
   :widths: 26 34 22 18

   * - Mutant
     - Fault
     - Proof
     - Caught by
   * - ``pbm_segment_chunk_kept``
     - a new segment chunk does not advance ``next_chunk_q``
     - ``pbm_alloc-bmc``
     - ``once_ok`` at frame 5
   * - ``pbm_no_spare_segment``
     - a triangle may take the last free chunk
     - ``pbm_alloc-bmc``
     - ``spare_ok`` at frame 4
   * - ``pbm_fail_forgotten``
     - a failed triangle reservation does not set ``fail_q``
     - ``pbm_alloc-bmc``
     - ``segment_exact_ok`` at frame 5
   * - ``pbm_write_outside_pool``
     - the packer drops ``pool_base`` from the record and header addresses
     - ``pbm_alloc-write``
     - ``write_ok`` at frame 6
   * - ``qord_every_quad_head``
     - every linked quad becomes the head of its position
     - ``qord_order-bmc``
     - ``order_ok`` at frame 11
   * - ``qord_generation_kept``
     - retirement does not advance the generation
     - ``qord_order-bmc``
     - ``generation_ok`` at frame 11
   * - ``qord_tag_left_free``
     - a linked tag stays in the free list
     - ``qord_order-bmc``
     - ``link_ok`` at frame 6
   * - ``qord_retire_waits_for_tick``
     - a ready quad is not selected in a clock with ``tick_i``
     - ``qord_order-progress``
     - ``progress_ok`` at frame 13
   * - ``pbm_abort_granted``
     - a segment request decided during an abort can succeed
     - ``pbm_alloc-bmc``
     - ``abort_ok`` at frame 5
   * - ``pbm_block_index_skipped``
     - a triangle that joins the open block gets the index after its own
     - ``pbm_alloc-bmc``
     - ``block_order_ok`` at frame 6
   * - ``qord_idle_with_tags``
     - the lane reports idle while tags are in flight
     - ``qord_order-bmc``
     - ``drained_ok`` at frame 6
   * - ``pbm_first_forgotten``
     - a triangle response never carries ``first``
     - ``pbm_alloc-bmc``
     - ``first_ok`` at frame 4
   * - ``pbm_restart_on_return``
     - the manager restarts its pool when binning returns from a partial render
     - ``pbm_alloc-bmc``
     - ``sticky_ok`` at frame 5

Simulation
----------

.. list-table:: Tests of ``make test``
   :header-rows: 1
   :widths: 22 78

   * - Test
     - Stimulus
   * - ``pbm_alloc_sim``
     - 40 passes of up to 900 random requests on pools of 0 to 8 chunks, with releases, aborts,
       flushes, and memory that answers writes 1 to 8 clocks after their request
   * - ``qord_order_sim``
     - 100,000 clocks of random quads at two positions in two buffers, an honest shader that
       returns in any order, random stalls of every consumer, and an abort every 500 to 6,000
       clocks

Each test fails when an assertion or an assumption of its checker fails, and when its stimulus
falls below a minimum count of grants, pool exhaustions, aborts or retirements. With the first and
the fifth fault above, each test fails on the corresponding assertion in both of its forms.

Top-level tests
---------------

``dv/tb/fsn_tb_proof_binds.sv`` binds the allocator checker into ``fsn_pbm`` and the interlock
checker into every ``fsn_qord_lane``, so both run as concurrent SVA in every top-level test of
both builds. The coverage build reads the same file list. A failed property or assumption fails
the test. The top
level breaks two assumptions of the proofs, and the properties are narrowed there to what the
design must still guarantee.

.. list-table:: Checkers at the top level
   :header-rows: 1
   :widths: 24 76

   * - Checker
     - Difference from the proof
   * - interlock, per lane
     - 64 tags (the lane's own share in both builds) and the lane's full set of positions. The
       testbench's shader returns unknown, stale, duplicate and wrong-lane tags, so the honest
       shader is not assumed (``HONEST_SHADER`` is 0). ``back_ok`` then states that the lane
       takes a return only for a live tag that was sent and has not returned, and drops every
       other one. A forged return that names a sent tag with its current generation cannot be
       told from the real one. It is taken, and the real return is dropped as a duplicate.
   * - interlock progress
     - Every consumer is not always ready here, so the checker counts only the clocks in which
       no output of the lane (retirement, depth request, error report) is held back and no abort
       runs. A returned quad that is the oldest at its place must leave its chain within 96 such
       clocks. The bound gives the round-robin selection one grant for each of the 64 tags and
       32 clocks for the read queue and the retirement path. It was chosen from that structure,
       not from a requirement.
   * - allocator
     - The ownership model holds 4,096 chunks, the largest pool of any top-level scene. The
       assumption ``pool_small`` is then a check that the pool fits the model, so a scene with a
       larger pool fails instead of leaving chunks unchecked. Within the model every property
       holds for every chunk of the pool.

The other assumptions (the pool starts only when the manager is idle, known request kinds,
``abort`` held until idle, a pool that changes only at its start, write responses only for
outstanding writes) are checked against the real binner, front end and AXI master. The
properties avoid ``or``, ``within`` and ``[->N]``, which Verilator accepts without checking.

With the binds, these top-level tests passed on seed 1 (``make test TESTS=...``):
``tb_smoke_large``, ``tb_bogus_large``, ``tb_bogus_small``, ``tb_lost_large``,
``tb_reverse_depth_large``, ``tb_reverse_depth_small``, ``tb_partial_midway_small``,
``tb_partial_reset_large``, ``tb_partial_small`` and ``tb_reset_large``. ``tb_rate_small`` failed
only on its listed shortfall of the quad rate (0.892 against 0.9 quads per clock, as in a run
without the binds). The suite has no scene named for quad ordering beyond these. In
Verilator the small build's coverage build (``make coverage-build-small``) compiled with the
binds, and its run of ``tb_bogus_small`` passed. The large build's coverage build was not run
with them.

Each planted fault below was applied to a copy of the repository, and one top-level test was run
there. These are deliberate test bugs, never switches in the design.

.. list-table:: Deliberate test bugs at the top level
   :header-rows: 1
   :widths: 30 20 50

   * - Fault
     - Test
     - First failure
   * - ``qord_every_quad_head`` of the proof's list
     - ``tb_reverse_depth_small``
     - the lane's own ``heads_unique`` assertion, then ``order_ok`` and ``a_oldest_retires``
       at time 7,693
   * - ``pbm_segment_chunk_kept`` of the proof's list
     - ``tb_smoke_small``
     - ``exclusive_ok``, ``once_ok`` and ``restart_ok`` in both forms at time 351
   * - M23 of the mutant table (``push_count`` counts down)
     - ``tb_smoke_small``
     - an assertion of the packer's op queue at time 2,579, then ``write_ok`` and
       ``a_write_owned`` at time 3,099
   * - a ready quad at the lane's highest tag is never selected (``fsn_qord_tags``)
     - ``tb_smoke_small``
     - ``a_progress`` at time 6,057
   * - M25 of the mutant table (the retiring queue pops only during an abort)
     - ``tb_smoke_small``
     - only the testbench's cycle watchdog. The quads stop after they leave their chains, and
       no checker follows a quad beyond that point.

Limits
------

* The proofs are bounded at the depths above. A depth of 12 reaches only the first requests
  of a pass, so the allocator properties are not shown at pool exhaustion for pools larger than
  two chunks, and only the simulation test covers that case. A depth of 14 holds a few quads per
  position. A quad can exceed the progress bound of 4 clocks within the depth of 15 only if it
  is due by the ninth clock after reset.
* The allocator task cuts the packer and the burst former, and only the ``write`` task runs them,
  at the same depth.
* The allocator proof does not check the byte layout inside a block or that vertex records fit
  in their chunk, beyond ``write_ok``.
* The lane proof has one lane with 4 tags. Wrong-lane returns, spoofed and stale returns, and
  hierarchical Z are outside it, and only the top-level tests run the lane's properties with
  them.
* No planted fault has been shown to fail ``inside_ok``, ``exclusive_ok``, ``order_ok`` of the
  allocator, ``segment_order_ok``, ``sticky_ok``, ``triangle_ok``, ``unchanged_ok``,
  ``quiet_ok``, ``take_ok``, ``back_ok`` or ``step_ok``, so it is not shown that these can fail
  within their depth.
* The proofs read the units with their own assertions removed, so those assertions are checked
  only in simulation.
* At the top level the progress property ends where a quad leaves its chain, so a stall in the
  retirement path behind it is caught only by the testbench's watchdog (M25 above). Its bound of
  96 clocks is not a requirement of the specification.
* A top-level scene with a pool of more than 4,096 chunks fails on ``pool_small`` until the bind
  gives the allocator checker a larger model.
* A task stopped at the time limit can leave its ABC process running after sby has ended,
  because ABC outlived the stop signal that sby passed on to it. Such a process was seen to run
  on for several minutes in an empty folder, until it was ended by its process id.
* The lane properties observe internal signals by name, so a renamed signal of the lane breaks
  ``make formal`` until the wrapper follows it.
