Equivalence and gate level
==========================

Every netlist that comes back from layout is proved equal to the RTL it was
built from, unit by unit, and the small build's synthesized netlist
is simulated whole at gate level. The commands, options and settings of the
tools are given in ``tools/README.rst``.

Equivalence
-----------

``make eqcheck UNIT=fsn_NAME`` proves one unit's netlist equal to its RTL. The
unit is built at the configuration that ``pnr/units.mk`` gives its layout
(``PNR_CFG_NAME``), so that a routed netlist is always compared with the RTL at
its own configuration. A unit with no layout configuration is built at that of
``SYNTH_UNIT_BUILD`` (the large build by default), and a routed netlist of such
a unit is refused. The unit's top is written by ``syn/unit_top.py`` and
synthesized as for layout, and a flat reference of the same RTL is written
beside it. The memory macros are black boxes on both sides and are compared at
their pins. Registers need not pair one to one, because synthesis merges and
duplicates them, but every state that the netlist can power up in must act as
a state of the RTL. Where the RTL assigns ``x`` (default arms of case
statements), the netlist may hold any value there.

A routed netlist is checked by the same target with ``NETLIST=FILE``. The unit
is still synthesized, because the inner stages of that run guide the search.
Tap, filler and decap cells are dropped from a routed netlist, since they have
no function, and the buffers and resized cells that layout adds are part of the
proof. A netlist laid out from another commit is checked with ``make
eqcheck-commit COMMIT=HASH UNIT=fsn_NAME NETLIST=FILE``, which runs the same
check in a copy of that commit's tree, so that the RTL, the macro choice and
the configuration are those that the layout was built from.

``make pnr`` runs this check on the routed netlist of every unit as soon as
the unit's layout ends (:doc:`layout`), and fails unless every proof ends
equivalent. Its table takes each verdict from ``build/eq/fsn_NAME/result``,
which a run writes once its proof has ended. Every run first removes the
folder of the run before it, so a run that stops short of its proof, for want
of a netlist, a synthesis or a reference, leaves no result at all. A result
that is missing, that is not of the routed netlist, or that is older than that
netlist fails the unit.

Only a proof passes. A run that ends without an answer, or reaches its budget
of one hour, fails and is listed as undecided. The whole builds are not checked
in one run (1.5 million cells for the small build). Each unit is checked alone,
so the connections between units in ``fsn_top`` are covered by the gate-level
runs below and not by a proof.

.. list-table:: Equivalence runs
   :header-rows: 1

   * - Unit
     - Configuration
     - Netlist
     - Cells
     - Result
     - Time (s)
     - Target
   * - ``fsn_axi``
     - ``FSN_CFG_LARGE``
     - routed
     - 35,535
     - equivalent
     - 29
     - ``eqcheck``
   * - ``fsn_bary``
     - ``FSN_CFG_SMALL``
     - routed
     - 44,416
     - equivalent
     - 25
     - ``eqcheck``
   * - ``fsn_bin``
     - ``FSN_CFG_REDUCED``
     - routed
     - 106,602
     - equivalent
     - 97
     - ``eqcheck``
   * - ``fsn_cbe``
     - ``FSN_CFG_REDUCED``
     - routed
     - 387,881
     - equivalent
     - 673
     - ``eqcheck``
   * - ``fsn_cfe``
     - ``FSN_CFG_REDUCED``
     - routed
     - 49,915
     - equivalent
     - 45
     - ``eqcheck``
   * - ``fsn_clip``
     - ``FSN_CFG_REDUCED``
     - routed
     - 165,613
     - equivalent
     - 191
     - ``eqcheck``
   * - ``fsn_pa``
     - ``FSN_CFG_LARGE``
     - routed
     - 57,570
     - equivalent
     - 44
     - ``eqcheck``
   * - ``fsn_pbm``
     - ``FSN_CFG_LARGE``
     - routed
     - 43,714
     - equivalent
     - 119
     - ``eqcheck``
   * - ``fsn_qord``
     - ``FSN_CFG_REDUCED``
     - routed
     - 67,698
     - equivalent
     - 68
     - ``eqcheck``
   * - ``fsn_rast``
     - ``FSN_CFG_REDUCED``
     - routed
     - 161,105
     - equivalent
     - 136
     - ``eqcheck``
   * - ``fsn_setup``
     - ``FSN_CFG_REDUCED``
     - routed
     - 252,207
     - equivalent
     - 242
     - ``eqcheck``
   * - ``fsn_tsched``
     - ``FSN_CFG_REDUCED``
     - routed
     - 83,835
     - equivalent
     - 46
     - ``eqcheck``
   * - ``fsn_wout``
     - ``FSN_CFG_REDUCED``
     - routed
     - 83,901
     - equivalent
     - 98
     - ``eqcheck``
   * - ``fsn_zs``
     - ``FSN_CFG_SMALL``
     - routed
     - 48,503
     - equivalent
     - 3,070
     - ``eqcheck``

Cells are those of the netlist that was checked, without tap, filler and decap
cells. Times are wall-clock times of the proof alone, on a machine shared with
other jobs, and the synthesis before it is not counted. Every row is the routed
netlist of a unit's layout in :doc:`layout`, checked by ``make eqcheck
UNIT=fsn_NAME NETLIST=FILE`` on the tree that the layout was built from. The
synthesized netlists that the layouts read were not checked on their own.
The depth unit's proof took 3,070 s, far longer than those of larger units.

To show that the check can fail, one cell of the synthesized netlist of
``fsn_pbm`` was changed in a copy (a deliberate test fault, never part of the
product), and the copy was given as ``NETLIST``. The cell that drives
``pbm_req_ready_o`` was changed from an AO21 to an OA21, and the check
answered not equivalent (exit 1) after 656 s. A first copy, in which a
two-input AND deep in the unit was made an OR, had no answer after about 14
minutes and was stopped. A fault far from the outputs can therefore take the
whole budget and end undecided, which fails as well.

Gate level
----------

``make gate-test`` runs the top-level testbench on the synthesized netlist of
the small build (``make synth-small``) in place of the RTL. The standard cells
are the PDK's functional models with their timing paths and checks switched
off, so the run shows logic and reset behaviour and not timing. The memory
macros are the models of ``rtl/macro``. The scene is ``smoke``
(``GATE_SCENE``), the shortest that renders an image: one triangle in a pass
of 16 by 16 pixels, which is one tile of the small build. Its dispatches and
the image in memory are compared against the reference model, and the error
log, interrupt, epoch and counters are read back and checked. The
testbench's per-sample update log is not checked, because its probes read
signals inside the units that the netlist no longer has. The proof checkers
that the top-level tests bind into the ordering lanes and the chunk allocator
are left out for the same reason.

The scene runs twice. ``gate_smoke_small`` starts every flip-flop of the
netlist at a value drawn from the seed and every macro array at 0, so that
every bit is known from the start. ``gate_smoke_x_small`` starts them
all unknown, and fails where a control decision reads a register or memory word
before it was written. The RTL started the same way can hide such a decision,
because an ``if`` or ``case`` statement takes an unknown condition as false
where the gates carry the unknown on.

``make gate-reset`` starts the netlist with every register, memory and input
unknown. The valid and ready inputs are then set low, every data input is
left unknown, and from the next rising edge of the clock the reset is asserted
for the shortest time that :doc:`interface` allows. The check requires that the
registered control outputs are unknown before the reset, so that the run does
show the reset making them known. From the first cycle of the reset to the
end of the run every control output must be 0 or 1, and while the reset is
asserted and in the cycles up to the first one after the synchronized release
the outputs named low in :doc:`interface` must be low. After 300 idle cycles
an APB read of ``ID`` must return ``0x46534E01``.

.. list-table:: Control outputs of ``gate-reset``
   :header-rows: 1

   * - Output
     - Low in reset
   * - ``cmd_ready_o``, ``vertex_ready_o``, ``ret_ready_o``
     - yes
   * - ``disp_valid_o``
     - yes
   * - ``apb_rsp_o.pready``
     - yes
   * - ``apb_rsp_o.pslverr``
     - no
   * - ``axi_req_o.aw_valid``, ``w_valid``, ``ar_valid``
     - yes
   * - ``axi_req_o.b_ready``, ``r_ready``
     - no
   * - ``irq_o``, ``abort_o``
     - yes

Two deliberately broken copies of the testbench, run once by hand and not
kept, showed that its checks can fail. One kept the outputs required low to
the end of the run, and on the netlist with a reset of 10 cycles it failed at
cycle 13, when ``cmd_ready_o`` and ``ret_ready_o`` rose in the second cycle
after the synchronized release. The other was run on the RTL from a drawn two-
state start, and failed because the control outputs were known before the
reset.

.. list-table:: Gate-level runs of the small build (1,524,829 cells, 295,202 registers)
   :header-rows: 1

   * - Run
     - Target
     - Result
     - Cycles
     - Wall time
   * - ``gate_smoke_small``
     - ``make gate-test``
     - pass
     - 3,812
     - 28 s
   * - ``gate_smoke_x_small``
     - ``make gate-test``
     - pass
     - 3,812
     - 43 s
   * - ``gate_reset_small``
     - ``make gate-reset``
     - pass
     - 310
     - 11 s

The first runs from x stopped in the binner. The head of its empty read queue held an unknown
window, and the merge stage compared it with the window of its waiting headers, so the unknown
reached the close of a run and from there the writer and the front end. The compare now counts
only while a read is queued. With that change the binner's unit test ``bin_partial`` hung, because
a reservation failure that met a returned header of another line sent the binner into its
overflow flush without reporting the failure, and the front end never started the partial
render. The stale compare had closed merge runs early enough to keep that case away. The failure
is now reported whenever the flush starts, and an assertion in ``fsn_bin_tile`` requires it.

``make pnr`` runs ``make gate-test`` and ``make gate-reset`` once every unit
is laid out and proved, and fails if either fails. The netlist of an earlier
``make synth`` or ``make synth-small`` is used while its run finished, with
every report written whether or not it met the clock, and no file of
``rtl/fsn_small.f``, nested lists included, is newer than the netlist.
Otherwise the small build is synthesized again first. Its timing does not
decide the gate-level runs. In ``make pnr PNR_UNITS=axi SYNTH_UNITS=axi`` on a
current netlist of the design before the last change of the rasterizer, the
three runs passed in 28, 46 and 9 s.

The netlist is the one that ``make synth-small`` gives for this design, and the
table is of the last ``make pnr``. The wall times include the compilation of the
netlist and were taken on a machine shared with other runs. On a netlist of the design before the ``tile_rendered`` count
moved, 7,000 cells larger, the resident memory peaked at 3.2 GB in ``make
gate-test``, over its two runs, and at 2.2 GB in ``make gate-reset``. The synthesis of the
netlist took 4 minutes in ``make synth`` on 8 cores and reported a peak of
5,533 MB.
