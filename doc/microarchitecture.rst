================================
Deyang-IMD Microarchitecture
================================

1 Units
=======

The block is built from the units of the following table. Each unit is one or
more modules under ``rtl/``, and every inter-unit channel is a packed struct
of ``dy_pkg``.

=================  =========================  ===================================
Unit               Modules                    Job
=================  =========================  ===================================
Registers          ``dy_regs``                APB registers, job control,
                                              picture and tile geometry
Fetch              ``dy_fetch``,              AXI4 reads for four tiles, QP map,
                   ``dy_orig_store``          MD store, RDO store and its copy
Neighbor manager   ``dy_neighbor``            line, column and corner buffers,
                                              availability, substitution,
                                              filters, capture at node open
Predictor          ``dy_pred``, ``dy_satd``   candidate passes, 32 samples per
                                              cycle, SATD, shortlist
RDO datapath       ``dy_rdo``                 small-TU and large-TU lanes,
                                              transforms, quantization, recon,
                                              SSE, rate, J
Quadtree           ``dy_quadtree``            per-tile node state, decisions,
                                              held sets, commit, chroma pass,
                                              region store
Scheduler          ``dy_sched``               predictor pass arbitration over
                                              tiles and classes
Packer             ``dy_packer``              syntax and recon streams,
                                              decoder QpY tracking
Common             ``dy_ram_*``, ``dy_fifo``  RAM wrappers, FIFOs, reset
                   ``dy_rst_sync``            synchronizer
=================  =========================  ===================================

2 Channels
==========

2.1 Conventions
---------------

A channel named ``x`` has ``x_valid``, ``x_ready`` and the struct ``x``. A
transfer happens in a cycle where both are high. A channel marked *push* has
no ready: the producer sends only when the consumer has reserved room for it,
and the consumer asserts that it never overflows. Read ports marked *fixed
latency* accept a request every cycle and answer a fixed number of cycles
later with no valid on the answer.

2.2 Channel list
----------------

The following table lists every inter-unit channel.

============================  ===============  =================  =====================
Channel (struct)              From             To                 Protocol
============================  ===============  =================  =====================
job, weights, thresholds,     regs             all                static while busy
lambda table, geometry
start                         regs             all                one-cycle pulse
ctu valid and info            fetch            quadtree           level per tile
ctu release                   quadtree         fetch              pulse per tile
region ready, release         fetch, quadtree  quadtree, fetch    level, pulse per tile
md (dy_md_req_t)              predictor        fetch              valid/ready, answer
                                                                  two cycles after
                                                                  accept
rdo orig (dy_rdo_orig_*)      RDO, two ports   fetch              fixed latency 2
ctu ctx (dy_ctu_ctx_t)        quadtree         neighbor, pred,    level per tile
                                               RDO
nbr open (dy_nbr_open_t)      quadtree         neighbor           valid/ready, done
                                                                  pulse per tile
ref (dy_ref_req_t)            predictor        neighbor           fixed latency 1
nbr commit                    quadtree         neighbor           valid/ready
pass (dy_pass_t)              scheduler        predictor          valid/ready
pass done (dy_pass_t)         predictor        scheduler,         push
                                               quadtree
rmd (dy_rmd_rsp_t)            predictor        quadtree           push
pred wr (dy_pred_wr_t)        predictor        RDO                push
rdo req (dy_rdo_req_t)        quadtree         RDO                valid/ready
rdo data (dy_rdo_data_t)      RDO, one port    quadtree           push, before rsp
                              per lane
rdo rsp (dy_rdo_rsp_t)        RDO, one port    quadtree           push
                              per lane
region (dy_region_info_t)     quadtree         packer             valid/ready
region rd (dy_region_rd_t)    packer           quadtree           fixed latency 1
region free                   packer           quadtree           pulse, tile and
                                                                  buffer
rows done                     packer           quadtree           level per tile, CTU
                                                                  rows accepted on
                                                                  both streams
job done                      packer           regs               pulse
============================  ===============  =================  =====================

The RDO prediction slot of a luma 16×16 or 32×32 candidate is below R, so the
8-bit variant has one slot per tile and level, and a chroma slot is 0 (DM) or
1 (planar).

Each RDO lane has its own rdo data and rdo rsp port (index 0 for the small-TU
lane, 1 for the large-TU lane). A data beat carries recon beat ``b`` of a TU
(16 samples in raster order) together with coefficient beat ``b`` (16 levels
in scan order). Beats of one TU leave in beat order on consecutive cycles, and
the response of a TU follows its last beat on the same port.

2.3 Ordering rules of the neighbor manager
------------------------------------------

The neighbor manager relies on the following order from the quadtree.

* A tile is opened again only after the previous open of that tile has
  reported ``open_done``.
* Every luma commit of a CTU arrives before the first luma open of the tile's
  next CTU. ``ctu_start`` can come at any time after the old CTU's last luma
  open, and ``ctu_ctx`` must hold the new CTU when that first open arrives.
* Chroma opens and commits of a tile arrive in region order. Chroma of a
  CTU's last region can overlap luma of the next CTU.
* A commit and an open of one tile in the same cycle apply the commit first.

3 Flow of one PU
================

When a node opens, the quadtree sends an open request and the neighbor
manager captures the reference sets and candidate lists of the node's level
and of the first descendant at each smaller level. The scheduler then issues
the node's RMD passes to the predictor. The predictor reads the reference set
of the pass's tile and level, the original from the MD store, and
accumulates the SATD cost per candidate. RMD passes of 4×4 and 8×8 PUs also
write their predictions into the RDO prediction buffers. After a PU's last
pass the predictor sends the shortlist to the quadtree.

For 16×16 and 32×32 PUs the scheduler then issues one RDO prediction pass per
shortlisted candidate. The quadtree issues one RDO request per shortlisted
candidate once its prediction is in place. The RDO lane reads the prediction
buffer and the RDO store, and returns recon and coefficient beats followed by
the response with SSE, bits and J. The quadtree keeps the candidate's result
as a held set, decides, commits the bottom row, right column and mode to the
neighbor manager, and writes the final reconstruction and coefficients of the
region into the region store.

Chroma runs per final CU after its region is decided: two chroma passes per
candidate (Cb and Cr), then two RDO requests, then the decision and the chroma
commit.

4 RDO Datapath
==============

The RDO datapath has two in-order lanes. The small-TU lane takes luma 4×4
and 8×8 and chroma 4×4 TUs, and the large-TU lane takes every larger TU.
Requests share one port and are steered by size. A request waits at the
port while its lane's two-entry queue is full, and holds back any request
for the other lane behind it. Each lane ends in the
inverse row transform, which issues one beat per cycle. Every beat
reads its recon strip and the coefficient block of the same number together,
so a lane delivers 16 recon samples and 16 levels per cycle. The lanes have
separate result ports, and the quadtree accepts every beat, so neither lane
ever waits on the other's results.

Each lane holds a TU in three buffers between its stages, and every buffer
is divided into slots of the lane's largest TU. The slot counts in the
following table let a lane run back-to-back TUs of its largest size at one
beat per cycle, because a slot is held from its first write to its last read.

===================================  ==============  ==============
Buffer                               Small-TU lane   Large-TU lane
===================================  ==============  ==============
first transpose (row transform out)  8              3
second transpose and levels          16             3
prediction and original (side)       20             5
===================================  ==============  ==============

A smaller TU that follows a larger one in the same lane waits until the
inverse row transform has drained the previous strip. The wait is the
difference of the two sizes in 4-sample blocks (twice that in the column
stage).

The quadtree writes both lanes' beats of a tile in the same cycle. Its held
sets are split into three groups of RAMs, listed in the following table, so
that each group has one writer per cycle.

==================  ===============================  ==========================
Group               Held sets                        Written by
==================  ===============================  ==========================
small               luma 4×4 and 8×8                 small-TU lane
large               luma 16×16 and 32×32             large-TU lane
chroma              Cb and Cr, both candidates       the lane of the CU's size
==================  ===============================  ==========================

The chroma group is written by one lane at a time, because a tile decides
chroma one CU at a time and every chroma TU of a CU has the same size.

The lone 4×4 latency of the RDO datapath, measured by the RDO unit test
``dr10`` (``make test-unit``), is 52 cycles from request to the last data
beat and 56 cycles to the response. This alone is above the plan's budget of
40 cycles for the whole 4×4 loop.

5 Storage
=========

Arrays over 4,096 bits sit behind ``dy_ram_sp`` (single port) or
``dy_ram_1r1w`` (one read and one write port), whose simulation models are
plain arrays and whose synthesis mapping uses the ASAP7 fakeram macros.
