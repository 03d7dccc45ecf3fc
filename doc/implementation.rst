================================
Deyang-IMD Implementation
================================

1 Constraints
=============

The block is closed on ASAP7 at 575 MHz with one clock, in the OpenROAD
flow scripts found at ``$FLOW_HOME``. Synthesis, layout and whole-design
timing read the same constraint file, ``syn/constraint.sdc``, whose values
are given in the following table.

=========================  =====================  =================================
Constraint                 Value                  Applies to
=========================  =====================  =================================
Clock ``clk_i``            1,739 ps               every flop and macro
Maximum port delay         522 ps (30 %)          every input and output
Minimum port delay         87 ps (5 %)            every input and output
Input drive                ``BUFx2_ASAP7_75t_R``  every input
Output load                3.898 fF               every output
=========================  =====================  =================================

The port delays model APB, AXI4 and AXI4-Stream neighbours that launch and
capture in registers behind interconnect. The minimum delays set the hold
checks at the ports after placement.

The top's ``rst_ni`` only feeds the reset synchronizer, so it carries a false
path. A unit synthesized or laid out alone receives its reset from that
synchronizer, released on a clock edge, so ``rst_ni`` of a unit is timed
like a data input with the port delays above, and its recovery and removal
checks are kept in layout.

Before placement the reset net is unbuffered. Unit synthesis (``make synth``)
therefore times data pins only, and whole-design timing (``make sta-top``)
also leaves out the paths through the synchronized reset net, which end at
reset pins and at the port gating of the top. Both are timed in layout.
Whole-design timing gives the driver of that net the Liberty maximum
transition of 320 ps, the worst slew of the buffered net after placement.

2 Synthesis
===========

``make synth`` runs the flow's synthesis of every unit, or of its parts
where the unit is too large for one run, two runs at a time
(``SYNTH_JOBS``), times each netlist at the slow corner with
``syn/sta.tcl``, and then times the whole design by the link of those
netlists (``make sta-top``). Each run has a limit of 2,400 s and 12 GB of virtual
memory, and a run that reaches either fails. ``make synth-<run>`` runs one,
and ``SYNTH_TIMEOUT`` and ``SYNTH_MEMORY`` raise the limits. The part runs
of sections 6.1 and 6.5 used 2,400 s to 5,400 s and 11 to 12 GB. Yosys runs with a 1 GB
stack, so a virtual-memory limit of a few GB stops the slang front end when
it starts its threads ("Resource temporarily unavailable"), whatever the
size of the unit.

Every unit and part elaborates the default of its ``Cfg`` parameter, the
10-bit configuration ``DyCfg10bit`` of ``dy_pkg``. ``SYNTH_VARIANT`` selects
the configuration of a run, as given in the following table. The top
parameters of each run are written on the first line of its ``flow.log``.

==================  ======================  ===========================  ==========================
``SYNTH_VARIANT``   File list               Top parameters added         Run folder
==================  ======================  ===========================  ==========================
``10b`` (default)   ``rtl/dy_imd_10b.f``    none                         ``build/synth/<run>``
``8b``              ``rtl/dy_imd_8b.f``     ``Cfg=dy_pkg::DyCfg8bit``    ``build/synth/8b/<run>``
==================  ======================  ===========================  ==========================

The two file lists differ only in the variant top, so the 8-bit configuration
of a unit is set by ``Cfg`` alone. A module without ``Cfg`` (``dy_sched``,
``dy_rdo_xform``, ``dy_rdo_rate`` and ``dy_nbr_slot``) elaborates the same in
both configurations. Its 8-bit run is therefore not made, and
``make synth-<run> SYNTH_VARIANT=8b`` prints the summary of the 10-bit run
instead, or fails if there is none. ``make synth-check`` lists these runs.
``make synth SYNTH_VARIANT=8b`` writes its summary to
``build/synth/8b/summary.txt``.

A part run with black boxes (``synth_blackboxes_<run>``) stops at the
netlist, because the flow's database step needs a LEF view of every black
box. The black-box instances lose their parameters during elaboration
(``syn/blackbox_params.tcl``), because OpenSTA cannot read a parameter list
in a netlist, and the timing report counts them apart from the cells.

The quadtree controller, the predictor and the neighbor manager do not go
through one run on this machine either, so they are also synthesized in
parts, as listed in the following table. The tile number of a quadtree
tile sets constants of its logic, so each tile is its own run, and a link
that uses the netlist of tile 0 for the others is a stand-in (section 3.1).

=============================  ==================  ==================================
Run                            Module              Contents
=============================  ==================  ==================================
``dy_qt_tile``                 ``dy_qt_tile``      tile 0, hierarchical
``dy_qt_tile_1`` to ``_3``     ``dy_qt_tile``      tiles 1 to 3, hierarchical
``dy_quadtree_own``            ``dy_quadtree``     arbiters, scheduler, descriptor
                                                   registers, tiles as black boxes
``dy_pred_array``              ``dy_pred_array``   the prediction array
``dy_pred_own``                ``dy_pred``         context, issue, SATD and
                                                   shortlist, array as a black box
``dy_nbr_refs``                ``dy_nbr_refs``     reference slots, substitution,
                                                   smoothing and candidate lists,
                                                   hierarchical
``dy_neighbor_own``            ``dy_neighbor``     the unit with the reference logic
                                                   (``dy_nbr_refs``) as a black box
=============================  ==================  ==================================

2.1 RDO datapath parts
----------------------

The RDO datapath does not go through one run on this machine, so it is also
synthesized in parts. Each part has the parameters that its lane gives it,
as listed in the following table.

=============================  ==================  ==================================
Run                            Module              Contents
=============================  ==================  ==================================
``dy_rdo_dct_fwd32``,          ``dy_rdo_dct_fwd``  32-point forward or inverse
``_inv32``                     ``dy_rdo_dct_inv``  engine, a black box in the large
                                                   lane's stages and transforms
``dy_rdo_xform_fwd32``,        ``dy_rdo_xform``    forward or inverse transform,
``_inv32``, ``_fwd8``,                             32-point (large lane) or 8-point
``_inv8``                                          (small lane)
``dy_rdo_quant``               ``dy_rdo_quant``    quantization and dequantization
``dy_rdo_rate_small``,         ``dy_rdo_rate``     rate estimate, 16 or 3 slots
``_large``
``dy_rdo_load_small``,         ``dy_rdo_load``     load stage with the forward row
``_large``                                         transform
``dy_rdo_col_small``,          ``dy_rdo_col``      column transforms, quantization
``_large``                                         and rate
``dy_rdo_out_small``,          ``dy_rdo_out``      inverse row transform,
``_large``                                         reconstruction, SSE and results
``dy_rdo_lane_small_own``,     ``dy_rdo_lane``     the lane's buffers, queues and
``_large_own``                                     control, stages and 4×4 fast path
                                                   as black boxes
``dy_rdo_own``                 ``dy_rdo``          lane select and result
                                                   registers, lanes as black boxes
``dy_rdo_lane_small``,         ``dy_rdo_lane``     each lane whole, outside
``_large``                                         ``make synth``
``dy_rdo``                     ``dy_rdo``          the datapath whole, outside
                                                   ``make synth``
=============================  ==================  ==================================

A path into a black box ends untimed at its pins. The far side of every such
boundary is timed in the stage run, against the port delays, so every cell
of ``dy_rdo`` except the 4×4 fast path is timed in some run. The fast path
has its own run, ``make synth-dy_rdo_fast``.

3 Whole-design timing
=====================

The whole design is too large for one synthesis run, so ``make sta-top``
times it from the unit netlists of ``make synth``. Yosys synthesizes the
top's own logic (the reset synchronizer and the port gating) with every
unit as a black box under the unit's module name (``syn/top_own.tcl``).
OpenSTA then reads the Liberty files, the top's netlist and each unit's
netlist, links ``dy_imd_10b`` hierarchically, reads the constraints and
writes the report (``syn/sta_top.tcl``). The link and the joins read the
runs of the 10-bit configuration only, so ``make sta-top`` fails with
``SYNTH_VARIANT=8b``.

3.1 Units joined from parts
---------------------------

The quadtree controller, the predictor, the neighbor manager and the RDO
datapath have no whole run on this machine, so ``make sta-top`` first joins
each of them from the part runs of section 2 into one netlist, in the run
folder ``<unit>_parts``. The joins are given in the following table.

===============  ====================  ===================================================
Unit             Join                  Runs joined
===============  ====================  ===================================================
``dy_quadtree``  ``make qt-parts``     ``dy_quadtree_own``, ``dy_qt_tile``,
                                       ``dy_qt_tile_1``, ``dy_qt_tile_2``, ``dy_qt_tile_3``
``dy_pred``      ``make pred-parts``   ``dy_pred_own``, ``dy_pred_array``
``dy_neighbor``  ``make nbr-parts``    ``dy_neighbor_own``, ``dy_nbr_refs``
``dy_rdo``       ``make rdo-parts``    ``dy_rdo_own``, ``dy_rdo_lane_small_own``,
                                       ``dy_rdo_lane_large_own``, the load, column and
                                       output stages of each lane, ``dy_rdo_fast``,
                                       ``dy_rdo_dct_fwd32``, ``dy_rdo_dct_inv32``
===============  ====================  ===================================================

Every part netlist has its modules renamed with a prefix of its own
(``syn/netlist_rename.py``), and each black-box instance of an own-logic run
is given the module of the part run that has its parameters, chosen by
instance name. A join fails if a rule matches no instance or if an instance
of the black box is left without a part. The black box has lost its
parameters in the own-logic run (section 2), so a part links by module name
and ports alone. Its run must therefore be made with exactly the parameters
of the instance. The slang front end ignores a top parameter that the module
does not declare, so ``make synth-check`` fails on a run whose module,
parameter or black box is not declared in ``rtl/``.

The tile number of a quadtree tile sets the tile field of each request it
sends and the constant of each tile compare on the responses, so each tile
has a run of its own (``QT_TILE_RUNS``). With
``QT_TILE_RUNS="dy_qt_tile dy_qt_tile dy_qt_tile dy_qt_tile"`` the netlist
of tile 0 stands for all four. Its timing then differs from that of tiles 1
to 3 only in those constants, and such a run must be reported as a stand-in.
The reference slots of the neighbor manager are synthesized inside the
``dy_nbr_refs`` run. Every 32-point engine of one direction has the same
parameters, so one netlist serves all of them.

A unit that has a whole run is linked from it instead, for example with
``sta_top_run_dy_neighbor=dy_neighbor``.

3.2 Checks and report
---------------------

A module defined in two netlists fails the run before the link, because
OpenSTA would keep only one of them. The slang front end names every
submodule after its instance path under the unit, and the joins rename
their parts apart, so no two netlists share a module name. OpenSTA leaves
an instance of an undefined module empty with a warning, so such an
instance also fails the run unless it is an open unit.

The report gives the worst slack, the total negative slack, the ten worst
endpoints and the worst path through the boundary of each unit. It then
lists every endpoint below +174 ps (``STA_MARGIN``) of a path that runs
from one unit into another, or between a unit and the top, with its start
point, its end point and the units it passes through, worst first. Each
unit was closed against port delays of 30 % of the period (section 1), so
such a path must meet the margin, and the unit that launches it registers
its output. One such path fails the run, as does a negative worst slack.

``STA_SYNTH_DIR`` selects the folder of synth runs. Units named in
``STA_TOP_OPEN`` are left unlinked, in which case the run reports what it
could time and fails as incomplete. OpenSTA runs under ``STA_TOP_MEMORY``
kB of virtual memory, by default the 12 GB limit of one synthesis run
(``SYNTH_MEMORY``).

4 Layout
========

``make pnr-<unit>`` runs the stock flow on one unit from synthesis to the
final report (``syn/pnr_run.sh``), with ``syn/config.mk`` and the constraint
file above. The layout settings are given in the following table.

==========================  ==========================  ==========================
Setting                     Value                       Reason
==========================  ==========================  ==========================
``CORE_UTILIZATION``        40 %, 30 % for ``dy_regs``  ``dy_regs`` has 3,100
                                                        output pins
``CORE_ASPECT_RATIO``       1
``CORE_MARGIN``             2 µm
``PLACE_DENSITY_LB_ADDON``  0.20
``MACRO_PLACE_HALO``        2 µm × 2 µm, 4 µm × 4 µm    channels of the fetch's
                            for ``dy_fetch``            macro arrays hold rows
``PRE_IO_PLACEMENT_TCL``    clock pin in the middle     short clock root
                            tenth of the bottom edge
``CTS_BUF_LIST``            ``BUFx12f_ASAP7_75t_R``     clock insertion delay
``CTS_CLUSTER_SIZE``        30, diameter 80 µm          clock insertion delay
``PNR_MAX_CELLS``           70,000 cells                memory of detailed route
``CORNERS``                 WC BC                       slow and fast corners
``SKIP_LAST_GASP``          1                           run time
==========================  ==========================  ==========================

After the final report, ``syn/pnr_corners.tcl`` reloads the routed design
with its extracted parasitics and writes ``7_corners.rpt``, the setup and
hold slack of each corner over every endpoint, the core area and the macro
count. ``syn/pnr_report.sh`` then reads the figures of the following table,
each from its report. A missing report or line fails it, and so do negative
slack at either corner and a router violation.

==============================  =========================================
Figure                          Report
==============================  =========================================
Setup WNS and TNS, hold WNS     ``reports/.../7_corners.rpt``, per corner
and TNS
Core area, macro count          ``reports/.../7_corners.rpt``
Cell area, utilization          ``logs/.../6_report.log``, design area line
Router violations               ``logs/.../5_2_route.log``, last count
Total power                     ``reports/.../6_finish.rpt``, per corner
==============================  =========================================

``make pnr`` lays out the units of ``PNR_UNITS`` one after the other and
summarizes them. It is run outside CI.

5 Netlist checks
================

5.1 Reset check
---------------

``make reset-check-<run>`` simulates the synthesized netlist of a unit or
part in Icarus with the ASAP7 cell models of the platform and the macro
models of ``syn/models``. Every flop and every input starts at X, the
control inputs (valid, start, ready and the like) are held low, and reset is
asserted for eight cycles. Every listed control output must then be 0 or 1
on each of the 32 cycles after reset. ``PNR_DIR`` names the folder of the
flow runs (``build/pnr`` by default, ``build/synth`` for synthesis runs),
and a part run is found under the name of its module. With
``SYNTH_VARIANT=8b`` the check reads the 8-bit run from the folder ``8b``
under ``PNR_DIR``, or the 10-bit run where the module has no ``Cfg``
(section 2). ``syn/reset_ports.py``
writes the port hookup of the netlist for ``syn/tb/dy_reset_check_tb.sv``,
and the lists of control ports are in ``syn/pnr.mk``. A part run with black
boxes cannot be loaded, and the reference slot of the neighbor manager has
no reset and no control port, so neither has a reset check.

Icarus ignores the ``ifnone`` edge-sensitive paths of the sequential cell
models with a warning. They are delays only, and the check does not depend
on timing.

5.2 Top-level test on unit netlists
-----------------------------------

``make test-netlist`` builds the top-level testbench of ``dy_imd_10b`` with
the units of ``NETLIST_UNITS`` (by default the scheduler, registers, packer
and fetch) replaced by their synthesized netlists (``NETLIST_DIR``,
``build/synth`` by default) and runs ``smoke 1`` bit-exact against the
model. The build has a limit of 4 GB of virtual memory
(``NETLIST_MEMORY``), and its C++ is compiled at ``-O0``. Each netlist is renamed and wrapped in a module
with the unit's name, parameters and ports (``syn/netlist_wrap.py``), and
the wrapper stops the simulation if the parent passes other parameters than
those synthesized. The product RTL is not changed.

The combinational cells come from the platform's models. The sequential
cells come from ``syn/models/cells/asap7sc7p5t_seq.v`` instead, because
Verilator 5.052 runs the table primitives of the platform's sequential
models as blocking updates inside one process per clock. A flop whose D
pin is wired through buffers or inverters to another flop's output can
then capture that flop's new value at the same edge. The replacement
models have the same functions, written as flops and latches with
non-blocking updates. ``make test-cell-models`` runs each of the 33 cells
beside the platform's model in Icarus on random inputs and compares the
outputs every nanosecond. The models do not cover the release of one
asynchronous input of ``DFFASRHQNx1`` while the other is still asserted,
because synthesis ties ``SETN`` high. ``NETLIST_SEQ_CELLS`` selects the
platform's file again to show the fault.

5.3 Netlist beside its RTL
--------------------------

A unit of ``NETLIST_BESIDE`` (which must also be in ``NETLIST_UNITS``) runs
beside its RTL instead of in its place. The RTL drives the ports, the
netlist receives the same inputs, and every output of the two is compared
at each falling clock edge out of reset. The test fails on any difference,
and each differing port is reported with its count and first cycle. The
inputs and RTL outputs of every cycle are written to
``build/netlist/<unit>_trace.txt``, and ``make netlist-replay-<unit>``
replays that trace on the netlist alone in Icarus with the platform's cell
models, comparing every known output bit. Outputs that Icarus leaves at X
are counted apart, because the data outputs of flops without reset are X
until first written.

5.4 Interrupt pins
------------------

The interrupt pins ``irq_done_o`` and ``irq_error_o`` are level outputs. An
interrupt controller can sample them through its own synchronizer in
another clock domain, where an edge-configured input latches any pulse, so
each pin is driven by its own flop in ``dy_regs``. A zero-delay simulation
cannot show a glitch, and ``make irq-check`` checks the structure in the
synthesized netlist instead. It reads the netlist of ``dy_regs`` that the
reset check reads (``PNR_DIR``, section 5.1) in Yosys, with the flow's
Liberty files as black boxes, and follows each pin back through the cells
that drive it (``syn/irq_check.py``). A pin passes if the path holds only
cells of one input (buffers and inverters) and ends at an output of exactly
one flop, which is a Liberty cell with an ``ff`` group. The flow's flops
(``DFFHQNx*`` and ``DFFASRHQNx1``) have inverted outputs, so an inverter
normally follows the flop. A cell of more than one input, a latch or clock
gate, a net with no driver or with several, a constant or an input port
fails the pin. A missing or unreadable netlist, a connected cell that is not
in the Liberty files, or a pin that is not a one-bit output fails the check.
The tap and filler cells of a layout netlist have no Liberty view and no
connection, so they are passed over.

6 Results
=========

6.1 Synthesis
-------------

The synthesis runs of this release, and the state of ``make synth`` and
``make pnr``, are given in the README's measured results and known issues.
Where a run was repeated there, its figure replaces the one of sections
6.1, 6.5 and 6.7 below, which were made on the previous release's RTL.

The following table gives the runs of the units and parts on the previous
release's RTL, 10-bit configuration, slow corner, data pins only, before
placement. A part run times its ports against the port delays of section 1,
30 % of the period on each side, which is pessimistic where the port faces
a register of the neighbouring part. The ports on the worst paths are named
in the last column, with the register that drives them in the parent. Some
runs were made before the RTL was formatted with Verible, which changed
whitespace only. The logic of those units has not changed since.

==========================  =========  ==========  ========  ======  ===========  ======================================
Run                         Cells      Area (µm²)  Flops     Macros  WNS (ps)     Worst path
==========================  =========  ==========  ========  ======  ===========  ======================================
``dy_regs``                 18,287     2,469       3,202     0       +428.1       ``pred_busy_i`` to ``pred_busy_q``
``dy_fetch``                64,889     45,933      9,441     76      +171.5       ``geom_i``, from a register of
                                                                                  ``dy_regs``, +475.7 in the
                                                                                  partial links (section 6.4)
``dy_pruner``               119,754    19,561      14,570    9       +532.7
``dy_neighbor_own``         272,898    36,059      27,084    16      +305.6       ``geom_i``, from a register of
                                                                                  ``dy_regs``, run under a 5,400 s
                                                                                  limit (3,350 s)
``dy_nbr_slot_8``           1,669      179         170       0       +1,043.5     slot of the 8×8 level
``dy_nbr_slot_16``          2,024      264         330       0       +1,038.3
``dy_nbr_slot_32``          2,736      417         650       0       +1,025.0     also the chroma slots
``dy_nbr_slot_64``          4,157      720         1,290     0       +1,019.0
``dy_pred_array``           127,151    14,922      5,720     0       +12.6        beat ports, from the ``x_beat_q``,
                                                                                  ``p_beat_q`` and ``s_beat_q``
                                                                                  registers, register to register
                                                                                  +433.6
``dy_pred_own``             140,304    19,505      21,465    0       +6.2         ``ref_rsp_i``, from the neighbor
                                                                                  manager's ``ref_q`` register,
                                                                                  register to register +338.0
``dy_qt_tile``              169,119    32,624      25,303    42      +96.5        ``weights_i``, from ``weights_q`` of
                                                                                  ``dy_quadtree``, register to
                                                                                  register +410.4
``dy_quadtree_own``         22,197     2,455       1,746     0       +263.0       descriptor port to ``lead_rows_q``
``dy_sched``                2,199      258         125       0       +134.1       ``open_tile_i`` to ``lock_q``, laid out
                                                                                  (section 6.2)
``dy_packer``               23,689     3,779       3,956     7       +507.9
==========================  =========  ==========  ========  ======  ===========  ======================================

The row of ``dy_regs`` is ``make synth-dy_regs`` on the registers' current
RTL, which drives the interrupt pins from their own flops. The run took
40 s at a peak of 342 MB.

The neighbor manager's reference logic (``dy_nbr_refs``) is timed inside
``dy_neighbor_own``, where only the slots are black boxes. Its own run and
the whole hierarchical runs of ``dy_neighbor`` and ``dy_pred`` did not
finish on the previous release's RTL. ``dy_nbr_refs`` stopped at the
2,400 s limit in ABC, and the whole neighbor manager was stopped after
28 minutes with five modules mapped. The quadtree tile run is tile 0
(``make synth-dy_qt_tile``). Tiles 1 to 3 (``make synth-dy_qt_tile_1`` to
``_3``) differ only in the tile number's constants and were not run on the
previous release's RTL. The tile's other input ports below +174 ps are
``thresh_i`` (+106.5 ps, from ``thresh_q`` of ``dy_quadtree``) and
``rdo_data_i`` (+157.4 ps, from the result register ``data_o`` of
``dy_rdo``). Two port-to-port paths remain through the tile into the
scheduler, ``cand_num_i`` to ``pass_o`` (+210.3 ps) and ``pass_grant_i`` to
``pass_o`` (+339.0 ps). The RDO datapath's runs are given in section 6.5.

6.2 Layout
----------

The following table gives the state of each unit's layout. The flow's guide
is about 18 GB for 60,000 ASAP7 cells, and one layout runs at a time.

=================  =========  =================================================
Unit               Cells      Layout (``make pnr-<run>``)
=================  =========  =================================================
``dy_sched``       2,199      routed with no violation, slack met at both
                              corners (see below), before this release's
                              clock-pin and clock-tree settings
``dy_regs``        18,287     routed with no violation, slack met at both
                              corners (see below), before the same settings
``dy_packer``      23,689     routed with no violation, slack met at both
                              corners (see below)
``dy_fetch``       64,395     detailed route stopped at 21.3 GB in its first
                              iteration; −161.6 ps setup at the
                              ``prune_wr_data_o`` port after global route
``dy_pruner``      119,754    above ``PNR_MAX_CELLS``, stops after synthesis
``dy_neighbor``,   parts      laid out in the parts of their synthesis runs;
``dy_pred``,                  the parts above ``PNR_MAX_CELLS`` stop after
``dy_quadtree``,              synthesis, and the others were not run
``dy_rdo``
=================  =========  =================================================

The following table gives the summary of ``make pnr-dy_packer
PNR_CORES=5``, which took 3,414 s at a peak of 9.7 GB. The core is
9,744.0 µm², the cells take 4,340 µm² (45 % utilization) beside 7 macros,
and the router's violations fell from 6,158 after its first iteration to
620, 299, 2 and none.

=======  ===============  ============  ==============  ============  ===========
Corner   Setup WNS (ps)   Setup TNS     Hold WNS (ps)   Hold TNS      Power (W)
=======  ===============  ============  ==============  ============  ===========
WC       +69.8            0.0           +14.1           0.0           3.18e-02
BC       +672.6           0.0           +0.9            0.0           3.73e-02
=======  ===============  ============  ==============  ============  ===========

The following table gives the summary of ``make pnr-dy_sched``, which took
2,529 s at a peak of 1.8 GB on two cores, on the scheduler's current RTL.
The core is 635.9 µm², the cells take 327 µm² (51 % utilization), and the
router left no violation.

=======  ===============  ============  ==============  ============  ===========
Corner   Setup WNS (ps)   Setup TNS     Hold WNS (ps)   Hold TNS      Power (W)
=======  ===============  ============  ==============  ============  ===========
WC       +65.4            0.0           +19.1           0.0           5.95e-04
BC       +687.5           0.0           +44.7           0.0           9.40e-04
=======  ===============  ============  ==============  ============  ===========

The following table gives the summary of ``make pnr-dy_regs PNR_CORES=5``,
which took 2,266 s at a peak of 9.3 GB. The core is 8,195.9 µm² at 30 %
placement utilization, the cells take 2,965 µm² (36 % after the flow's
repair), and the router's violations fell from 6,361 after its first
iteration to 703, 396, 3 and none. The unit has 3,201 ports. The run's
synthesis netlist equals that of ``make synth-dy_regs`` on the same RTL
except for the source-file attributes.

=======  ===============  ============  ==============  ============  ===========
Corner   Setup WNS (ps)   Setup TNS     Hold WNS (ps)   Hold TNS      Power (W)
=======  ===============  ============  ==============  ============  ===========
WC       +268.9           0.0           +23.2           0.0           3.52e-03
BC       +763.2           0.0           +28.8           0.0           5.61e-03
=======  ===============  ============  ==============  ============  ===========

6.3 Netlist checks
------------------

The following table gives ``make reset-check-<run>`` on the netlists of
``make synth-<run>`` (``PNR_DIR=build/synth``), every flop and input from X
in Icarus. The unit netlists were made on the previous release's RTL. The
part netlists came from synthesis runs outside the tree's build folder,
recorded before the re-timing of the RDO load stage and quantizer, so they
are older than the previous release's RTL.

=======================  ==============  ======  ===================
Run                      Control bits    Result  Icarus peak (MB)
=======================  ==============  ======  ===================
``dy_sched``             21              pass
``dy_regs``              3,100           pass    275
``dy_packer``            34              pass
``dy_fetch``             20              pass    704
``dy_pruner``            5               pass    1,163
``dy_rdo_load_small``    6               pass    555
``dy_rdo_quant``         2               pass    684
``dy_rdo_col_small``     7               pass    1,748
=======================  ==============  ======  ===================

The part runs ``dy_qt_tile`` and ``dy_rdo_fast`` (168,143 and 180,260
cells in the netlists of an earlier release) were not checked, because Icarus would need about 2 GB for each,
from the figures above, which was not available beside the netlist test.
The own-logic runs with black boxes cannot be loaded (section 5.1).

The following table gives the same check on the netlists of the 8-bit
configuration, ``make reset-check-<run> PNR_DIR=build/synth
SYNTH_VARIANT=8b``, all made on the previous release's RTL (section 6.7).
The scheduler has no ``Cfg`` parameter, so its check reads the 10-bit
netlist. The load stage has one control bit more than the figure above,
which came from a netlist outside the tree.

=======================  ==============  ======  ===================
Run                      Control bits    Result  Icarus peak (MB)
=======================  ==============  ======  ===================
``dy_sched``             21              pass    47
``dy_regs``              3,100           pass    284
``dy_packer``            34              pass    288
``dy_fetch``             20              pass    640
``dy_pruner``            5               pass    1,068
``dy_rdo_load_small``    7               pass    518
``dy_rdo_quant``         2               pass    571
``dy_rdo_col_small``     7               pass    2,052
``dy_rdo_fast``          5               pass    1,727
``dy_qt_tile``           13              pass    2,444
=======================  ==============  ======  ===================

The 8-bit netlists of the 4×4 fast path and the quadtree tile were checked
while the machine had memory to spare, unlike their 10-bit netlists above.

The following table gives ``make test-netlist`` with the sequential cell
models of section 5.2, each run on ``smoke 1`` of the 10-bit top with the
listed units as netlists and every other unit as RTL, built with
``TB_OPT=-O0``.

=================================  =========  ==========  =========  ========  ===============================
``NETLIST_UNITS``                  Cells      Verilator   C++        Test      Result
=================================  =========  ==========  =========  ========  ===============================
``dy_sched dy_regs dy_packer``     109,670    15.6 min,   9.9 min,   237 s     pass, 5,499 beats compared,
``dy_fetch``                                  2.6 GB      0.6 GB               none differing, 35,440 cycles
``dy_pruner``                      119,754    21.0 min,   11.2 min,  131 s     pass, 5,499 beats compared,
                                              2.7 GB      0.6 GB               none differing, 35,440 cycles
``dy_regs``                        18,287     1.7 min,    1.1 min,   38 s      pass, 5,499 beats compared,
                                              0.9 GB      0.6 GB               none differing, 36,404 cycles
=================================  =========  ==========  =========  ========  ===============================

The five units were not built together. Verilator's peak grew with the
netlist cells in the two runs, so about 5 GB would be needed for the
229,424 cells of all five, more than one job's share of the machine. The
four largest units have no whole netlist. The ``dy_regs`` row is
``make test-netlist NETLIST_UNITS=dy_regs`` on the registers' current RTL,
3.5 min in all.

With the platform's sequential models (``NETLIST_SEQ_CELLS``) the fetch's
netlist fails ``smoke 1`` on the predictor's assertion ``a_md_answer``. The
fault is in the simulation of the cells, not in the netlist. The low two
bits of the fetch's write address register (``u_r.wr_addr_o``,
``DFFASRHQNx1``) take their D pins from the two low bits of the word
counter ``u_r.out_idx_q`` through buffers only. In the C++ that Verilator
5.052 generates, one process writes both flops' states at the clock edge
with blocking updates, and the address flops read the counter's state
after it has been updated. ``prune_wr_addr_o`` therefore leads by one word
within each group of four (RTL 0, 1, 2, 3, netlist 1, 2, 3, 0), from the
first pruner-store write at cycle 632. ``make test-cell-models`` shows the
same fault in a
shift register of six ``DFFHQx4`` and six ``DFFASRHQNx1`` cells, which
fails in 190 of 200 cycles with the platform's models and passes with
those of section 5.2.

With ``NETLIST_BESIDE=dy_fetch`` and the platform's models, the test ran
beside the fetch's RTL until it was stopped at its 600 s limit after
14,947 cycles. ``make netlist-replay-dy_fetch`` replayed those cycles on
the same netlist in Icarus with the platform's models, and no known output
bit differed from the RTL. The data outputs of the two stores
(``prune_wr_data_o``, ``md_rsp_o`` and ``rdo_orig_rsp_o``) had unknown
bits in 626, 3,119 and 3,248 of those cycles, which the replay counts
apart. A replay of the same trace with each line's outputs taken from the
next line failed on 1,219 port-cycles, so the replay detects a shift of
one cycle.

The following table gives ``make irq-check`` on the synthesis netlist of
``make synth-dy_regs`` (``PNR_DIR=build/synth``) and on the final netlist of
``make pnr-dy_regs`` (``RESET_NETLIST=6_final.v``).

==================  ===============  ======  ====================================================
Netlist             Pin              Result  Path from the pin
==================  ===============  ======  ====================================================
synthesis           ``irq_done_o``   pass    ``INVx1`` from the ``QN`` pin of ``DFFASRHQNx1``
                                             ``irq_done_o$_DFF_PN0_``
synthesis           ``irq_error_o``  pass    ``INVx1`` from the ``QN`` pin of ``DFFASRHQNx1``
                                             ``irq_error_o$_DFF_PN0_``
layout              ``irq_done_o``   pass    output ``BUFx2``, then the same ``INVx1`` and flop
layout              ``irq_error_o``  pass    output ``BUFx2``, then the same ``INVx1`` and flop
==================  ===============  ======  ====================================================

The reset check of section 5.1 also passes on the final netlist of
``make pnr-dy_regs`` (``make reset-check-dy_regs RESET_NETLIST=6_final.v``,
3,100 control bits known on the 32 cycles after reset).

6.4 Whole-design timing
-----------------------

The README's measured results give the whole-design link of this release,
which is ``make sta-top`` on the netlists of the README's synthesis table
with no unit open. The README's known issues list the paths that this link
leaves below the margin.

The partial links below were made before this release. Each left some units
open (``STA_TOP_OPEN``) and failed as incomplete. Where the link of this
release times the same path, its figure replaces theirs.

The most recent partial link, ``make sta-top STA_TOP_OPEN=dy_rdo`` with
``QT_TILE_RUNS`` naming tile 0 four times, was made on the netlists of
section 6.1, except that of ``dy_regs``, which came before the previous
release's change to the registers. It joined every unit but the RDO
datapath. Its worst slack is +160.2 ps and its total negative slack 0. The
268 endpoints below +174 ps are the neighbor manager's tile registers at
the end of paths from a quadtree tile's commit register
(``u_link.commit_valid_o``) through the quadtree's commit select. The worst
path through each other boundary is +329.2 ps (``dy_regs`` to the
quadtree's ``lead_rows_q``), +475.7 ps (``dy_regs`` to the fetch),
+540.0 ps (pruner to the fetch) and +446.2 ps (neighbor manager's
``ref_rsp_o`` to the predictor's ``x_beat_q``).

The partial links that follow were made earlier, on netlists from before
the re-timing of the quadtree PU engines, the neighbor manager and the
predictor. On that older RTL the neighbor manager's own logic finished only
under a 5,400 s limit (``make synth-dy_neighbor_own`` stopped at the
default 2,400 s in ABC), and the output stage of the small lane and the
three stages of the large lane of the RDO datapath had no run that
finished. The first of them therefore left ``dy_neighbor``, ``dy_pred`` and
``dy_rdo`` open. It also timed quadtree tiles 1 to 3 with the netlist of
tile 0 (section 3.1), which stands in for those tiles.
Its netlists came from ``make synth-dy_regs``, ``synth-dy_fetch``,
``synth-dy_pruner``, ``synth-dy_packer``, ``synth-dy_qt_tile`` and
``synth-dy_quadtree_own`` on the same older RTL.

The following table gives its result.

=========================================  ==========================================
Item                                       Result
=========================================  ==========================================
Units linked                               ``dy_regs``, ``dy_fetch``, ``dy_pruner``,
                                           ``dy_quadtree`` (joined), ``dy_packer``
Worst slack                                +54.8 ps, inside each quadtree tile, PU
                                           engine 2's ``cand_o`` to engine 0's
                                           ``cand_o``
Total negative slack                       0.0 ps
Endpoints below +174 ps                    8, all inside the quadtree tiles
                                           (+54.8 and +120.7 ps)
Paths between units below +174 ps          none
Worst path through a unit boundary         +279.7 ps, ``dy_packer`` (``rows_q``) to
                                           ``dy_quadtree`` (``lead_rows_q``)
OpenSTA time and peak memory               728 s, 3.0 GB
=========================================  ==========================================

The worst path through each boundary is +336.0 ps for ``dy_regs`` (to the
quadtree's ``lead_rows_q``), +475.7 ps for ``dy_fetch`` (from the tile
geometry of ``dy_regs``) and +540.0 ps for ``dy_pruner`` (to the fetch).
The fetch's input path that its own run puts at +171.5 ps (``geom_i``)
starts at a register of ``dy_regs`` and has +475.7 ps in this link.

A second partial link joined the neighbor manager (``make
synth-dy_neighbor_own``, 2,483 s under a 5,400 s limit, and the four slot
runs) and linked it with the quadtree, the pruner and the predictor, with
``dy_regs``, ``dy_fetch``, ``dy_packer`` and ``dy_rdo`` open. It took 404 s
and 4.4 GB. Its worst slack is the same +54.8 ps inside the quadtree
tiles, but 1,374 endpoints of paths between units are below +174 ps, all
launched in the quadtree, as the following table gives.

==========================================================  =========  ==========
Launching register in each quadtree tile, and endpoints     Endpoints  Worst (ps)
==========================================================  =========  ==========
``u_link.commit_valid_o`` to the neighbor tiles'            1,087      +73.8
``diag_c_o`` and ``diag_y_o``
``u_link.open_hold_q`` to the neighbor's capture and        252        +105.3
line-queue registers
``u_chroma.state_q`` to the neighbor's registers            26         +119.1
``u_chroma.state_q`` through the neighbor to the pruner's   9          +148.9
candidate RAM read data
==========================================================  =========  ==========

The commit and open requests of the four tiles are registered in each
tile, but the quadtree's own logic selects among them combinationally
before they leave the unit, and the neighbor manager uses them a deep cone
further. The last row passes through the neighbor manager from its open
port to the pruner, the port-to-port path of its own run on that RTL
(−36.2 ps). The neighbor's reference responses reach the predictor's
``x_beat_q`` at +426.9 ps, against +4.2 ps at ``ref_rsp_i`` in the
predictor's own run on that RTL.

The joined predictor was linked alone as well, on the same older netlists,
with every other unit open.
Its worst path is +296.0 ps, from the own logic's ``x_origin_x_q`` into the
offset registers of the prediction array, so the array's beat ports, at
+12.6 ps against the port delays of its part run, are not critical in the
link. OpenSTA took 133 s and 0.9 GB.

OpenSTA took 0.37 GB for ``dy_fetch`` alone (65,000 cells), 2.3 GB for the
joined quadtree alone (about 695,000 cells) and 3.0 GB for the first
partial link (about 922,000 cells), and 4.4 GB for the second link (about 1.46 million
cells). The time and peak memory of the whole-design link are given with
its figures in the README. Where the whole design does not load, the
boundary paths can be timed in links of a few units with the others open,
as above, so that the units of every path between units (two, or three
where a path runs through a unit from port to port) are linked together at
least once.

Before the reset net's slew was held at 320 ps (section 1), the first
partial link gave −49.4 ps from the packer's ``count_o`` register to
``rec_req_o`` and −46.3 ps to ``syn_req_o``. The AND gate of the top's port
gating passed on the 17 ns slew of the unbuffered reset net, and the output
buffer behind it took 1,030 ps. With the slew held, no endpoint at the top's
ports is below +174 ps in that link.

6.5 RDO datapath parts
----------------------

The following table gives the part runs of section 2.1 that finished on the
previous release's RTL. The quantizer and the rate unit are timed inside
the column stage run, and the path groups of that run are given below the
table.

==========================  =========  ==========  ========  ======  ===========  ======================================
Run                         Cells      Area (µm²)  Flops     Macros  WNS (ps)     Worst path
==========================  =========  ==========  ========  ======  ===========  ======================================
``dy_rdo_fast``             177,336    22,265      8,012     0       +177.2       ``orig_q`` to the ``data_o`` port,
                                                                                  register to register +248.0,
                                                                                  hierarchical run
``dy_rdo_own``              1,158      413         1,127     0       +1,065.5
``dy_rdo_load_small``       44,774     6,931       8,347     0       +614.6       ``orig_rsp_i`` to the row transform,
                                                                                  register to register +901.6
``dy_rdo_col_small``        179,137    24,896      22,005    0       +263.6       quantizer level to product register,
                                                                                  hierarchical run
``dy_rdo_out_small``        67,907     10,417      12,261    0       −112.4       ``rsp_entry`` register to the
                                                                                  ``rsp_o`` port
``dy_rdo_xform_fwd8``       42,405     6,634       7,640     0       +841.0
``dy_rdo_xform_inv8``       42,894     6,695       7,730     0       +788.8
==========================  =========  ==========  ========  ======  ===========  ======================================

In the column stage run the worst path of each group is +263.6 ps in the
quantizer, +345.0 ps in the rate unit (pair sums to the term sum), +837.8
ps in the inverse column transform, +868.8 ps in the forward column
transform and +389.3 ps at the ports. The flat column stage run stopped at
the 2,400 s limit in ABC, so both column stage runs are hierarchical. The
load stage has no path from ``job_i`` to ``ready_o`` any more (an OpenSTA
search from every input to every output of its netlist finds none), but the
column stage still has one through the shared sequencer, ``job_i`` to
``ready_o`` at +389.3 ps.

The following runs did not finish on the previous release's RTL:
``dy_rdo_col_large`` (hierarchical, stopped at the 2,400 s limit in ABC with
84 modules mapped), ``dy_rdo_xform_fwd32`` (flat, stopped at 2,400 s in ABC
at 1.8 GB), and ``dy_rdo_load_large``, ``dy_rdo_out_large``,
``dy_rdo_xform_inv32``, the two lanes whole and ``dy_rdo`` whole, which were
not started for the time available. The lanes' own-logic runs (+531.8 and
+551.2 ps) were made before the load stage's ready ports changed and are not
repeated here. The 4×4 fast path and the column stage ran on a machine
loaded to an average of 20 to 28 jobs, which is why their times exceed
those of earlier runs of the same parts.

6.6 Open items
--------------

The whole-design link of this release leaves 20 paths between units below
the margin of +174 ps, from the predictor's output queue read pointer
(``u_out_fifo.rd_ptr_q``) to the write address of the small lane's
prediction RAM macros in the RDO datapath. Their figures are given in the
README's measured results.

The 8-bit configuration has no whole-design link, and the runs that it
misses or did not make are given in section 6.7. In that configuration the
predictor's own logic has −22.8 ps at ``ref_rsp_i`` against the port delays
of its part run, on the previous release's RTL.

6.7 Synthesis of the 8-bit configuration
----------------------------------------

The following table gives the runs of sections 6.1 and 6.5 under the 8-bit
configuration, each made with ``make synth-<run> SYNTH_VARIANT=8b`` on the
previous release's RTL, with the same constraints, limits and flow settings,
slow corner, data pins only, before placement. The column 10-bit repeats the
worst slack of sections 6.1 and 6.5. The fetch's ``prune_wr_data_o`` and the
pruner's ``wr_data_i`` have 256 bits in these netlists against 320 in the
10-bit ones, which shows that ``Cfg`` was taken.

==========================  =========  ==========  ========  ======  ===========  ===========  ======================================
Run                         Cells      Area (µm²)  Flops     Macros  WNS (ps)     10-bit (ps)  Worst path
==========================  =========  ==========  ========  ======  ===========  ===========  ======================================
``dy_regs``                 18,425     2,479       3,202     0       +544.5       +505.6
``dy_sched``                2,199      258         125       0       +134.1       +134.1       10-bit run, no ``Cfg``
``dy_packer``               23,515     3,753       3,947     7       +432.0       +507.9       ``u_rec`` queue pointer to the
                                                                                               ``region_rd_o`` port
``dy_fetch``                57,594     36,062      8,176     32      +72.1        +171.5       ``geom_i``, from a register of
                                                                                               ``dy_regs``, to ``u_ar.luma_ctu_q``
``dy_pruner``               107,375    17,455      13,686    5       +583.8       +532.7       ``u_hist.delta_smp_q`` to the 8×8
                                                                                               accumulators
``dy_rdo_own``              1,158      413         1,127     0       +1,065.5     +1,065.5
``dy_rdo_xform_fwd8``       42,405     6,634       7,640     0       +841.0       +841.0       10-bit run, no ``Cfg``
``dy_rdo_xform_inv8``       42,894     6,695       7,730     0       +788.8       +788.8       10-bit run, no ``Cfg``
``dy_rdo_quant``            50,929     6,437       3,440     0       +345.1                    ``ctrl_q`` to the ``low_q`` product
                                                                                               register
``dy_rdo_load_small``       40,422     6,260       7,627     0       +618.9       +614.6       ``side_log2n_q`` to the
                                                                                               ``side_wdata_o`` port
``dy_rdo_out_small``        61,429     9,641       12,081    0       −118.5       −112.4       ``job_i`` to ``ready_o``, port to
                                                                                               port, −97.3 from ``rsp_entry`` to
                                                                                               ``rsp_o``, register to register
                                                                                               +418.6
``dy_neighbor_own``         274,239    36,145      27,084    16      +279.3       +305.6       ``geom_i``, from a register of
                                                                                               ``dy_regs``, to the line RAMs' read
                                                                                               enables
``dy_nbr_slot_8``           1,669      179         170       0       +1,043.5     +1,043.5     10-bit runs, no ``Cfg``
``dy_nbr_slot_16``          2,024      264         330       0       +1,038.3     +1,038.3
``dy_nbr_slot_32``          2,736      417         650       0       +1,025.0     +1,025.0
``dy_nbr_slot_64``          4,157      720         1,290     0       +1,019.0     +1,019.0
``dy_rdo_col_small``        178,581    24,841      22,005    0       +260.5       +263.6       quantizer level to product register,
                                                                                               hierarchical run
``dy_pred_array``           132,382    15,483      5,720     0       +109.7       +12.6        ``dc_value_i``, from ``s_beat_q``, to
                                                                                               the lanes' ``sample_o`` registers,
                                                                                               ``quad_i`` to ``shift_q`` +146.4
``dy_pred_own``             139,582    19,320      21,283    0       −22.8        +6.2         ``ref_rsp_i``, from the neighbor
                                                                                               manager's ``ref_q``, to ``x_beat_q``,
                                                                                               register to register +273.5
``dy_quadtree_own``         22,197     2,455       1,746     0       +263.0       +263.0       descriptor port to ``lead_rows_q``
``dy_qt_tile``              241,112    38,893      39,824    24      +56.2        +96.5        ``weights_i``, from ``weights_q`` of
                                                                                               ``dy_quadtree``, ``rdo_data_i`` +92.9,
                                                                                               ``thresh_i`` +178.8
``dy_rdo_fast``             161,862    20,304      7,368     0       +262.0       +177.2       ``dequant_q`` to the inverse column
                                                                                               transform, hierarchical run
==========================  =========  ==========  ========  ======  ===========  ===========  ======================================

``dy_rdo_fast`` and ``dy_neighbor_own`` ran under a 5,400 s limit
(``SYNTH_TIMEOUT=5400``) and took 630 s and 625 s at peaks of 0.7 and
1.7 GB, so both would also have finished under the default limit. The other
runs took 23 s to 451 s at peaks of 0.2 to 0.9 GB.

The rows of ``dy_sched``, the 8-point transforms and the reference slots
repeat the 10-bit runs of sections 6.1 and 6.5, because their modules have
no ``Cfg`` parameter (section 2). Of these only the scheduler's run was
repeated on the previous release's RTL, with the same result. The quantizer
has no 10-bit row in section 6.5, because it is timed there inside the
column stage. The own logic of the RDO datapath and of the quadtree passes
``Cfg`` only to its black boxes and assertions, and its figures equal the
10-bit ones.

The 10-bit runs of ``dy_packer``, ``dy_fetch``, ``dy_pruner``,
``dy_pred_array``, ``dy_pred_own``, ``dy_qt_tile`` and ``dy_rdo_out_small``
were repeated on the previous release's RTL and give the figures of sections
6.1 and 6.5.

Two runs miss timing against the port delays of their part run. The output
stage of the small lane has −118.5 ps from ``job_i`` to ``ready_o``, a path
from port to port that has 696 ps between the two port delays, and −97.3 ps
from its ``rsp_entry`` register to the ``rsp_o`` port. Its 46 failing
endpoints add up to −4,090.3 ps. The path from ``job_i`` to ``ready_o`` has
+147.3 ps in the 10-bit netlist of ``make synth-dy_rdo_out_small`` on the
same RTL, reported by OpenSTA (``report_checks`` from ``job_i`` to
``ready_o``) with the same libraries and constraints. The predictor's own
logic has −22.8 ps at ``ref_rsp_i``, which is driven by the neighbor
manager's ``ref_q`` register. The 10-bit paths from that register into the
predictor have at least +446.2 ps in the whole-design link (README, measured
results), but no link of the 8-bit configuration has been made. Below the
margin of +174 ps are the fetch's ``geom_i`` (+72.1 ps, driven by a register
of ``dy_regs``), the prediction array's ``dc_value_i`` (+109.7 ps, driven by
the predictor's ``s_beat_q`` register), and the quadtree tile's
``weights_i`` (+56.2 ps) and ``rdo_data_i`` (+92.9 ps, from the result
register ``data_o`` of ``dy_rdo``). Each is an input port whose driver is a
register of the neighbouring unit.

With one RDO candidate the held reconstruction and coefficient stores of
the quadtree tile (``u_store``) have half their 10-bit depth. The RAM
wrapper builds a store of 4,096 bits or less from flops, so in the 8-bit
tile the eight held reconstruction banks are flops instead of eight macros,
and the held coefficient stores take 8 macros instead of 18. The tile then
has 14,521 flops and about 72,000 cells more than the 10-bit one.

The following runs of the 8-bit configuration were not made. The whole
runs of ``dy_neighbor``, ``dy_pred``, ``dy_quadtree`` and ``dy_rdo``, the
neighbor manager's reference logic (``dy_nbr_refs``), the large lane's
stages, the two lanes' own logic and each lane whole were not started,
because none of them finished at 10 bits on the previous release's RTL or
was repeated on it (sections 6.1 and 6.5). The 32-point transforms and the
rate unit have no ``Cfg`` parameter, so their 8-bit runs are the 10-bit
ones, which have no figure on the previous release's RTL (section 6.5).
Quadtree tiles 1 to 3 and the variant top ``dy_imd_8b`` were not run.

``make sta-top`` links the 10-bit configuration only (section 3), and
``make test-netlist`` builds the 10-bit top (section 5.2), so neither has
been made for the 8-bit variant.

7 Area
======

7.1 Whole design
----------------

The block is synthesized unit by unit, so its size is the sum of the unit
and part runs of ``make synth-<run>`` (section 2), each under the 10-bit
configuration. The rows of ``dy_regs``, ``dy_fetch``, ``dy_pruner`` and
``dy_packer`` are the runs of section 6.1, on the previous release's RTL.
Those of ``dy_neighbor``, ``dy_pred`` and ``dy_quadtree`` were made on
older RTL, from before the re-timing of these units, and differ from
section 6.1. Area is the Liberty area of every cell, macros included, and
cells include the macros.
The scheduler is counted in ``dy_quadtree``, which contains it, and the
top's own reset synchronizer and port gating are left out.

The following table gives the runs that are summed. The quadtree controller
is four times the run of one tile plus the run of its own logic, which
holds the scheduler. The predictor is the sum of its two part runs. The
whole-unit run of the quadtree stopped after 65 minutes in ABC on the third
tile's store, and an earlier one gave 676,355 cells, 127,779 µm², 92,230
flops and 168 macros, both on RTL from before the re-timing of the
quadtree PU engines.

=================  ===========  ============  ==========  ========  ===============================
Unit               Cells        Area (µm²)    Flops       Macros    Measured by
=================  ===========  ============  ==========  ========  ===============================
``dy_regs``           18,287         2,469        3,202         0   ``make synth-dy_regs``
``dy_fetch``          64,889        45,933        9,441        76   ``make synth-dy_fetch``
``dy_pruner``        119,754        19,561       14,570         9   ``make synth-dy_pruner``
``dy_neighbor``      395,126        55,684       54,238        16   ``make synth-dy_neighbor``
``dy_pred``          268,513        34,524       27,151         0   ``make synth-dy_pred_array``,
                                                                    ``make synth-dy_pred_own``
``dy_quadtree``      694,769       132,319      102,190       168   ``make synth-dy_qt_tile``,
                                                                    ``make synth-dy_quadtree_own``
``dy_rdo``           none                                           not summed
``dy_packer``         23,689         3,779        3,956         7   ``make synth-dy_packer``
Sum                1,585,027       294,269      214,748       276
=================  ===========  ============  ==========  ========  ===============================

The RDO datapath has no whole-unit synthesis figure. Its part runs of this
release, given in the README, are not added here, so the sum leaves it out
and is a lower bound for the whole design. By flop bits at elaboration it
is the largest unit (section 7.2).

7.2 Largest units by submodule
------------------------------

The three largest units are the RDO datapath, the quadtree controller and
the neighbor manager. Where no hierarchical flow synthesis exists, their
submodules were sized by the generic Yosys synthesis of
``make size-<module>``, which counts generic cells (not ASAP7 cells) and
flops with the RAM macros as black boxes, and takes each module with its
default parameters, which are those of the instances listed. The figures
of this section were made on RTL from before the re-timing of these units
in the release before the previous one.

The following table gives the quadtree controller, from the hierarchical
flow synthesis of one tile (``make synth-dy_qt_tile``, ASAP7 cells) and of
the scheduler (``make synth-dy_sched``). The tile run of this table was made
before the re-timing of the quadtree PU engines (164,670 cells against
169,119 in section 6.1), and its split by submodule was not repeated. The
four tiles differ only in their tile number. Each submodule includes its RAM
wrappers and submodules.

=================================  ==========  ===========  ============  ========  ========
Module                             Instances   Cells        Area (µm²)    Flops     Macros
=================================  ==========  ===========  ============  ========  ========
``dy_qt_tile``                     4             164,670        31,515     23,024        42
``dy_qt_store``                    1 per tile    119,622        25,988     18,793        42
64 × 40 banks in flops             4 per tile     53,632         7,561     10,400         0
``dy_qt_walk``, four ``dy_qt_pu``  1 per tile     17,560         2,133      1,410         0
``dy_qt_region``                   1 per tile     15,437         2,074      2,501         0
``dy_qt_chroma``                   1 per tile      2,390           252        142         0
``dy_qt_link``                     1 per tile      1,532           138         12         0
Tile's own logic                   1 per tile      8,129           931        166         0
``dy_sched``                       1               2,199           258        125         0
=================================  ==========  ===========  ============  ========  ========

The store of reconstructions, coefficients and edges is 82 % of each tile's
area. Its four held reconstruction banks of 64 × 40 bits are built from
flops by ``dy_ram_1r1w``, because 2,560 bits is below the wrapper's
4,096-bit limit, and each takes 1,890 µm², against 229 µm² for one
``fakeregfile_64x64``. The generic run of the whole unit
(``make size-dy_quadtree``) counts 361,638 generic cells and 91,943 flops.
Four generic tile runs (``make size-dy_qt_tile``, 22,944 flops each) and the
scheduler (125) leave 42 flops for the four arbiters and the unit's own
logic.

The following table gives the neighbor manager, from generic runs.

=============================  ==========  ===========  ========  ========
Module                         Instances   Cells        Flops     Macros
=============================  ==========  ===========  ========  ========
``dy_nbr_refs``                1             125,196     31,614         0
``dy_nbr_tile``                4              12,132      5,342         0
``dy_nbr_gather``              1              21,152          0         0
``dy_nbr_line``                1               1,884        226        16
=============================  ==========  ===========  ========  ========

``dy_nbr_refs`` holds the 36 reference slots (24,040 bits, section 7.3) and
the substitution, smoothing and candidate logic. The four tiles hold 21,368
flops. ``make size-dy_neighbor`` stopped at its 600 s limit (peak 1.55 GB)
on a loaded machine, so the unit's own logic has no generic figure. The
flow run of the unit counts 54,238 flops, 1,030 more than the submodules.

The RDO datapath has no flow synthesis whole, and the part runs of section
6.5, on the previous release's RTL, do not cover every part, so its
submodules are given by generic size and by flop bits at elaboration (the
Yosys elaboration of section 7.3). ``make size-<module>`` takes a module's
default parameters, which are those of the small lane for ``dy_rdo_lane``
and of the large lane's forward transforms for ``dy_rdo_xform``. The large
lane whole has no generic figure.

The following table gives the RDO datapath.

===================================  ==========  ===========  ========  ========  ==============
Module                               Instances   Cells        Flops     Macros    Flop bits at
                                                                                  elaboration
===================================  ==========  ===========  ========  ========  ==============
``dy_rdo_lane``, small lane          1             497,364     54,092        24          61,095
``dy_rdo_fast``, in the small lane   1             177,370      8,967         0           9,855
``dy_rdo_lane``, large lane          1                                                  211,256
``dy_rdo_xform``, 32-point forward,  2             297,688     43,474         0
in the large lane
``dy_rdo`` own logic and arbiter     1                                                    1,137
===================================  ==========  ===========  ========  ========  ==============

The large lane holds 211,256 flop bits at elaboration, of which its column
stage (two 32-point transforms, quantization and rate) holds 103,050, its
load stage 53,068 and its output stage 54,109. The whole datapath holds
273,488 flop bits at elaboration, more than twice the quadtree controller
(102,145), so it is the largest unit.

7.3 Flop arrays
---------------

The RAM wrappers ``dy_ram_sp`` and ``dy_ram_1r1w`` map an array of more than
4,096 bits to the ASAP7 macros and build a smaller one from flops. The
macros are single port (``fakeram7_256x256``, ``fakeram7_64x256``,
``fakeram_256x128``, ``fakeram_256x64``, ``fakeram7_128x64``,
``fakeram7_256x32`` and ``fakeram7_2048x39``) or one read and one write port
with a bit mask (``fakeregfile_128x64``, ``_64x64`` and
``_32x46``). Every macro has a registered read and holds at least 32 words.

The following table lists every array of more than 1,024 bits that the RTL
of the 10-bit variant held in flops outside the wrappers before the
re-timing of the quadtree, neighbor manager, predictor and RDO datapath in
the release before the previous one. The rows of ``dy_rdo_fast`` and
``dy_rdo_out`` were not recounted after their later changes, and the delay
lines of the 4×4 fast path are now shorter (``pred_q`` of two stages and
``resid_q`` of six). Bits are those
left after unused bits are removed, per instance, and reads and writes are
the most that the RTL issues in one cycle. A read or write of a whole array
in one cycle is marked as whole.

=========  ===============================  ==============  ==========================  =============================================
Unit       Array                            Bits            Reads / writes per cycle    Reason it is not a wrapper RAM
=========  ===============================  ==============  ==========================  =============================================
fetch      ``dy_fetch_r`` ``row_q``,        2 × 8 × 80      1 beat / 1 beat per row,    A 1R1W wrapper would serve each row. At
           four rows                        = 1,280, ×4     four rows read together     1,280 bits it would also be built from flops.
pruner     ``dy_prune_hist`` ``acc8_q``     2 × 4 × 32      2 (all 32 bins of one       The bin update reads and writes one block in
                                            × 19 = 4,864    block, 4 bins of another)   the same cycle while the scan reads another,
                                                            / 1 (32 bins)               so it needs 2R1W with a same-cycle read.
pruner     ``dy_prune_grad`` ``band_q``     3 × 4 × 32      3 rows of 10 samples, each  Each output reads three rows across three
                                            × 10 = 3,840    across 3 words / 1 word     adjacent words, nine word reads per cycle.
pruner     ``dy_prune_hist`` ``acc16_q``    2 × 32 × 21     2 (4 bins each) / 1         Update and scan read in one cycle, so 2R1W.
                                            = 1,344         (4 bins)                    Below 4,096 bits.
predictor  ``u_ctx_fifo`` ``mem_q``         3 × 1,440       1 / 1, head read in the     A 1R1W wrapper would serve the ports with a
           (pass contexts)                  = 4,320         cycle of the pop            head register, but 3 words of 1,440 bits take
                                                                                        at least 23 register-file macros.
predictor  ``dy_pred`` ``orig_buf_q``       12 × 320        1 / 1, bypass when empty    A 1R1W wrapper would serve it with a head
                                            = 3,840                                     register. Below 4,096 bits.
predictor  ``dy_pred_short`` ``acc_q``      4 × 4 × 6 × 32  2 (one sum for the add,     The add reads and writes one sum in a cycle
                                            = 3,072         six sums at retire) / 1     while retire reads six, and every sum is reset.
predictor  ``u_out_fifo`` ``mem_q``         6 × 337         1 / 1                       A 1R1W wrapper would serve it. Below 4,096
                                            = 2,022                                     bits.
predictor  ``dy_satd`` ``coef_q``           64 × 17         whole / whole               Pipeline register of the Hadamard stage.
                                            = 1,088
neighbor   ``dy_nbr_refs`` ``ref_q``        2 × 1,290       whole / whole               Response register of the reference port
                                            + 57 = 2,637                                (raw line, filtered line, candidates).
neighbor   ``reference_left_q``,            1,200 each      whole / whole               Pipeline register of the substitution stage,
           ``reference_top_q``                                                          read by every slot write and filter.
neighbor   ``slot_offer_q``                 4 × 4 × 18 × 6  1 / up to 4 (all levels of  One capture writes the offers of up to four
                                            = 1,728         one tile)                   levels at once. Below 4,096 bits.
quadtree   ``dy_qt_region`` block records   2 × 16 × 76     whole buffer / up to 16     A CU writes the records of all its 8×8 blocks
           (``blk_q``), per tile            = 2,432, ×4     records                     in one cycle, and the output reads a whole
                                                                                        buffer.
quadtree   ``dy_qt_store`` edge sets        2,400 + 2,400   1 set, whole / 2 sets (one  Both RDO lanes write in one cycle, two
           (``bottom_q``, ``right_q``),     per tile, ×4    per lane), sample enables   writes against one write port.
           per tile
packer     ``dy_pack_syn`` ``blks_q``       16 × 76         1 record and the origin     A copy of one region's records from the block
                                            = 1,216         bits of all 16 / 4 records  RAM, scanned in parallel for the CU origins.
registers  ``lambda_q``,                    52 × 28         5 (one per tile controller  Each tile reads its own entry at CTU start.
           ``lambda_satd_q``                = 1,456,        and APB) / 1 (APB)          A 1R1W wrapper would serve it if those reads
                                            52 × 20                                     were taken in turn. Below 4,096 bits.
                                            = 1,040
RDO        ``dy_rdo_xform`` ``hold_q``,     4 × 32 × 29     1 block of 16 / whole       A strip is written in one cycle and read one
           large lane, 4 instances          = 3,712, ×4     strip                       4×4 block at a time.
RDO        ``dy_rdo_xform`` ``early_q``,    2 × 32 × 29     whole / whole               Pipeline register ahead of ``hold_q``.
           large lane, 4 instances          = 1,856, ×4
RDO        ``dy_rdo_gather`` ``gather_q``,  4 × 32 × 16     whole strip / 1 block of    Transposing gather, one 4×4 block in and a
           large lane, 3 instances          = 2,048, ×3     16                          whole strip out.
RDO        ``dy_rdo_load`` ``gather_*_q``,  4 × 32 × 10     whole strip / 1 word or     Gathers as above. The held copy is written
           ``held_*_q``, large lane         = 1,280, ×4     block, held written whole   whole and read 16 samples a cycle.
RDO        ``delay_data_q`` of              8 × 288         every stage shifts          A 1R1W ring of 8 words would serve it. Below
           ``dy_rdo_out``, large lane       = 2,304                                     4,096 bits.
RDO        ``dy_rdo_fast`` ``stage_q``      11 × 162        fields read at all 11       Job fields of each pipeline stage of the 4×4
                                            = 1,782         stages / all shift          fast path.
RDO        ``dy_rdo_fast`` ``pred_q``,      9 × 160, 8 ×    stages 2, 3 and 10, 3 and   Delay lines of the 4×4 fast path. A 1R1W ring
           ``orig_q``, ``resid_q``          160, 7 × 176    10, and 10 / all shift      would serve the part past the first reads.
                                                                                        Each is below 4,096 bits.
RDO        ``dy_rdo_out`` ``entry_job_q``,  16 × 96         5 (stages read their own    Five stages index it in one cycle.
           small lane                       = 1,536         entry) / 1
RDO        ``dy_rdo_col`` ``job_q``,        16 × 96         2, and mode bits and λ of   The rate units read every slot at once.
           small lane                       = 1,536         all slots / 1
RDO        ``dy_rdo_lane`` ``job2_q``,      16 × 96         1 / 1                       A 1R1W wrapper would serve each. Below 4,096
           ``rate_q``, ``dy_rdo_out``       = 1,536,                                    bits.
           ``entry_rate_q``, small lane     16 × 73
                                            = 1,168
fetch      ``u_burst_fifo`` ``mem_q``       16 × 68         1 / 1                       A 1R1W wrapper would serve it. Below 4,096
                                            = 1,088                                     bits.
=========  ===============================  ==============  ==========================  =============================================

The 36 reference slots of ``dy_nbr_refs`` are separate registers
(``dy_nbr_slot``, up to 1,290 bits each) that are read as one array by tile
and slot, 24,040 bits in all. One capture writes up to four raw and three
filtered lines of one tile in a cycle, more than the one write port of a
wrapper RAM, and a request reads one raw and one filtered line (2,580
bits). The region header of
``dy_qt_region`` (``header_q``, 1,248 bits) is not listed, because its block
records are constant zero and only 32 bits remain after synthesis.

The wrappers build two kinds of array from flops because they are at or
below 4,096 bits: the held reconstruction banks of ``dy_qt_store`` (16 of
64 × 40 and 16 of 20 × 40 bits, 53,760 bits in all, section 7.2) and the
candidate RAMs of the pruner (128 × 14 and 32 × 14 bits).

The arrays were found by elaborating ``dy_imd_10b`` in Yosys (``read_slang``
as in ``syn/elab.tcl``, ``proc``, ``memory_collect``, ``opt_mem``,
``splitcells`` and ``opt_clean``, with the macro models as black boxes), from
the ``$mem_v2`` cells and the flops grouped by signal, and were checked
against the RTL declarations. The reads and writes per cycle come from the
RTL, because Yosys counts a port per sample or field that is read.
