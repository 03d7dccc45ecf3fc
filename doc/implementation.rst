================================
Deyang-IMD Implementation
================================

1 Constraints
=============

The block is closed on ASAP7 at 575 MHz with one clock, in the OpenROAD
flow scripts found at ``$FLOW_HOME``. Synthesis, layout and whole-design
timing read the same constraint file, ``syn/constraint.sdc``, whose values
are given in the following table.

=========================  ===================  =================================
Constraint                 Value                Applies to
=========================  ===================  =================================
Clock ``clk_i``            1,739 ps             every flop and macro
Maximum port delay         522 ps (30 %)        every input and output
Minimum port delay         87 ps (5 %)          every input and output
Input drive                ``BUFx2_ASAP7_75t_R``  every input
Output load                3.898 fF             every output
=========================  ===================  =================================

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

2 Synthesis
===========

``make synth`` runs the flow's synthesis of every unit alone under the
10-bit configuration and times the netlist at the slow corner with
``syn/sta.tcl``. Each run has a limit of 2,400 s and 12 GB of virtual
memory, and a run that reaches either fails. ``make synth-<run>`` runs one.

2.1 RDO datapath parts
----------------------

The RDO datapath does not go through one run on this machine, so it is also
synthesized in parts. Each part has the parameters that its lane gives it,
as listed in the following table.

=============================  ==================  ==================================
Run                            Module              Contents
=============================  ==================  ==================================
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
``dy_rdo_lane_small``,         ``dy_rdo_lane``     each lane whole
``_large``
``dy_rdo``                     ``dy_rdo``          the datapath whole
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
netlist, links ``dy_imd_10b`` hierarchically, and reads the constraints
(``syn/sta_top.tcl``).

A module defined in two netlists fails the run before the link, because
OpenSTA would keep only one of them. The slang front end names every
submodule after its instance path under the unit, so unit netlists do not
share module names.

The report gives the worst slack, the total negative slack, the ten worst
endpoints and the worst path through the boundary of each unit. A path is
marked as crossing when its pins lie in more than one unit or in a unit and
the top. ``STA_SYNTH_DIR`` selects the folder of synth runs, and units named
in ``STA_TOP_OPEN`` are left unlinked, in which case the run reports what it
could time and fails as incomplete.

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
``MACRO_PLACE_HALO``        2 µm × 2 µm                 the platform's setting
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

5 Netlist reset check
=====================

``make reset-check-<unit>`` simulates the synthesized netlist of a layout
run in Icarus with the ASAP7 cell models of the platform and the macro
models of ``syn/models``. Every flop and every input starts at X, the
unit's control inputs (valid, start, ready and the like) are held low, and
reset is asserted for eight cycles. Every listed control output must then be
0 or 1 on each of the 32 cycles after reset. ``syn/reset_ports.py`` writes the
port hookup of the netlist for ``syn/tb/dy_reset_check_tb.sv``, and the
lists of control ports are in ``syn/pnr.mk``.

Icarus ignores the ``ifnone`` edge-sensitive paths of the sequential cell
models with a warning. They are delays only, and the check does not depend
on timing.

6 Results
=========

6.1 Layout
----------

The following table gives the state of each unit's layout. Cell counts are
those of ``make synth-<unit>``. The flow's guide is about 18 GB for 60,000
ASAP7 cells, and two heavy runs share the machine's 24 GB.

=================  =========  =================================================
Unit               Cells      Layout (``make pnr-<unit>``)
=================  =========  =================================================
``dy_sched``       2,199      routed with no violation, slack met at both
                              corners (see below)
``dy_regs``        18,893     did not finish: the kernel stopped detailed route
                              for lack of memory at 8.2 GB, 55 minutes in,
                              halfway through the first iteration with 1,403
                              violations. Placement, clock tree and global
                              route had finished with no setup or hold
                              violation after repair.
``dy_packer``      24,007     not run in the time available
``dy_fetch``       64,420     not run, above the 60,000-cell guide
``dy_pruner``      118,844    too large for this machine
``dy_pred``        301,765    too large for this machine
``dy_neighbor``    374,804    too large for this machine
``dy_quadtree``    676,355    too large for this machine
``dy_rdo``         not known  too large, never synthesized whole
``dy_imd_10b``     about 3    not run; at the guide's rate it would need some
                   million    900 GB
=================  =========  =================================================

The following table gives the summary of ``make pnr-dy_sched``, which took
2,529 s at a peak of 1.8 GB on two cores. The core is 635.9 µm², the cells
take 327 µm² (51 % utilization), and the router left no violation.

=======  ===============  ============  ==============  ============  ===========
Corner   Setup WNS (ps)   Setup TNS     Hold WNS (ps)   Hold TNS      Power (W)
=======  ===============  ============  ==============  ============  ===========
WC       +65.4            0.0           +19.1           0.0           5.95e-04
BC       +687.5           0.0           +44.7           0.0           9.40e-04
=======  ===============  ============  ==============  ============  ===========

6.2 Netlist reset check
-----------------------

``make reset-check-dy_regs`` and ``make reset-check-dy_sched`` pass on the
synthesized netlists of their layout runs, with 3,100 and 21 control bits
known on every cycle after reset. The packer's netlist was checked with the
same testbench from a hierarchical synthesis outside a layout run
(``make reset-check-dy_packer PNR_DIR=<folder>``), and its 34 control bits
pass.

6.3 Whole-design timing
-----------------------

``make sta-top`` has not run complete, because no netlist of ``dy_rdo``,
``dy_neighbor`` or ``dy_quadtree`` was available. With those three left open
(``STA_TOP_OPEN``), the other five units (about 530,000 cells) linked with no
module defined twice and timed in 597 s at a peak of 1.7 GB. The netlists of
the fetch, pruner and predictor in that run were synthesized from RTL newer
than this tree's, with the same ports. The worst slack
was +21.9 ps inside the predictor, with no negative slack, and the worst path
across a unit boundary had +424.0 ps (predictor to registers). Scaled by cell
count, the whole design needs about 10 GB.

6.4 RDO datapath parts
----------------------

The part runs of section 2.1 and ``make rdo-parts`` have not been run yet, so
apart from ``dy_rdo_xform_fwd32`` the RDO datapath has no synthesis figures,
and ``make sta-top`` cannot use the joined netlist.
