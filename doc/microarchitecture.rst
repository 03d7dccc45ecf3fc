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
region ready, next region     fetch, quadtree  quadtree, fetch    level, level, pulse
ready, release                                                      per tile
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
rdo data (dy_rdo_data_t)      RDO              quadtree           push, before rsp
rdo rsp (dy_rdo_rsp_t)        RDO              quadtree           push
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

On rdo data, a TU's recon beats come before its coefficient beats, each in beat
order, and beats of TUs from the two lanes can interleave.

The RDO store keeps two regions per tile. Region ready means the oldest region
of the tile is in the store and next region ready means the one after it is.
The quadtree's chroma reads the oldest region while the luma of the next
region reads the other slot, and a release frees the oldest. A read picks the
slot by the z-order index of the region that holds the request's block, which
differs between the two regions a tile holds.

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

4 Storage
=========

Arrays over 4,096 bits sit behind ``dy_ram_sp`` (single port) or
``dy_ram_1r1w`` (one read and one write port), whose simulation models are
plain arrays and whose synthesis mapping uses the ASAP7 fakeram macros.
