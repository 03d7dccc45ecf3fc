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
Mode pruner        ``dy_pruner``              pruner store, Sobel gradients,
                                              histograms, top two modes,
                                              candidate store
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
prune claim, write, filled    fetch            pruner             section 2.4
prune ready, done             pruner, fetch    fetch, pruner      section 2.4
prune rd (dy_prune_rd_t)      neighbor         pruner             fixed latency 2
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
rdo req (dy_rdo_req_t)        quadtree         RDO, one port      valid/ready
                                               per lane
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

Each RDO lane also has its own rdo req port with the same index. A request
that is offered stays until it is accepted. Every tile keeps one request
channel per lane, and the quadtree merges the four tiles' channels of a lane
round-robin onto that lane's port. A 16×16 or 32×32 request that waits for a
full large-lane queue therefore holds back only other large-lane requests.
Luma 4×4 and 8×8 requests and chroma 4×4 requests use the small-lane port,
and every other request uses the large-lane port. The RDO datapath asserts
that every request arrives at the port of its lane.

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
* A commit and a held open of one tile in the same cycle apply the commit
  first.

The neighbor manager takes an accepted commit into ``write_q`` and writes
the working buffers and the picture line buffer from there in the next
cycle.

An accepted open is held in ``held_q``, and ``open_ready_o`` is low while it
is there. The held open is captured one cycle after its accept or later,
once the CTU change that it may need has finished and no commit of its tile
is offered or in ``write_q``. The capture runs in three stages (gather, substitution, filters
and slot write). ``open_done`` is pulsed in the second stage, one cycle
before the slots are written, so it follows the accept by two cycles or
more. A pass started on ``open_done`` must read its slot two cycles after
``open_done`` or later, which the scheduler's slot-ready register and pass
output register provide. The assertions ``a_ref_after_done`` and
``a_ref_after_write`` check that no slot is read in either of the two
cycles. The next open of any tile can be accepted in the cycle after the
held open is captured.

The pruner read of a held luma open is issued in every cycle in which the
open is held, because the held open does not change and the answer of the
read in the capture cycle is the one taken in the third stage. Commits are
accepted only while no CTU change is in progress in any tile, which keeps
the commit port off ``commit_ready_o``.

Every luma candidate list has six entries. Planar and DC are entries 0 and
1, and entries 2 to 5 are filled from the 18 further offers of the
specification, section 3.2. ``dy_nbr_cand`` forms the offers in the third
stage of a luma open, in the cycle in which the pruner answers, and marks
each offer that is absent, planar, DC or equal to an earlier offer. An
absent offer carries the mode value 63, which no other offer matches. The
offers, their marks and the MPMs are written with the reference slots, so
the lists of every level are captured in one step at node open (DR-06) and
no cycle is added to the capture. ``dy_nbr_pick`` compacts the list at the
read port, where each unmarked offer goes to the entry given by the count of
unmarked offers ahead of it, and the list enters ``ref_q`` with the
reference lines. The compaction is placed after the slots because the whole
list behind the pruner answer does not fit in one cycle. ``cand_num_o``
always reports six, and the assertion ``a_list_distinct`` checks every list
that is read.

2.4 Pruner channels
-------------------

The pruner has its own store of two CTUs of luma, shared by the four tiles,
and a candidate store that holds two CTUs per tile. The fetch claims a store
slot when it claims an MD store half, so a burst is only issued once both of
its destinations are reserved. The following table lists the ports of
``dy_pruner``.

====================  =====  ===================================================
Port                  Dir    Description
====================  =====  ===================================================
``start_i``           in     job start, empties both stores
``claim_ready_o``     out    a store slot is free
``claim_valid_i``     in     reserves a slot for the next CTU
``claim_tile_i``      in     tile of the claimed CTU
``claim_width8_i``    in     in-picture width of the CTU, 8-sample units, 1 to 8
``claim_height8_i``   in     in-picture height of the CTU, 8-sample units, 1 to 8
``wr_valid_i``        in     writes one luma word into the oldest unfilled claim
``wr_addr_i``         in     row group (bits 6:3, rows 4g to 4g+3) and column
                             (bits 2:0, samples 8c to 8c+7)
``wr_data_i``         in     32 samples of ``BitDepth`` bits, raster 8 wide,
                             sample s at bits ``s·BitDepth`` upward
``filled_i``          in     pulse, every word of the oldest unfilled claim is
                             written
``ctu_ready_o[t]``    out    the current CTU of tile t has its modes stored
``ctu_done_i[t]``     in     pulse, tile t releases its current CTU
``rd_valid_i``        in     candidate store read
``rd_i``              in     ``dy_prune_rd_t``, tile and luma position (x4, y4)
``rd_rsp_o``          out    ``dy_prune_rsp_t``, modes of the 8×8, 16×16 and
                             32×32 blocks that hold the position
====================  =====  ===================================================

Claims, writes and fills follow one order. Every word of the CTU's in-picture
part is written once, words outside it need not be, and ``filled_i`` comes in
the cycle of the last word or later and before the first word of the next
claim. A word can be written in every cycle.

CTUs are processed one at a time in claim order. A CTU of tile t starts once
the tile holds fewer than two CTUs that are ready and not done, and when it
finishes, its store slot is freed and its modes go to the free bank of the
tile. Each tile has two banks used in turn. ``ctu_ready_o[t]`` is high while
the current bank holds a finished CTU. ``ctu_done_i[t]`` may be pulsed only
while ``ctu_ready_o[t]`` is high, and it moves the current bank to the other
one, so ``ctu_ready_o[t]`` in the next cycle tells whether the tile's next CTU
is already finished.

A read may be issued in any cycle in which ``ctu_ready_o`` of its tile is
high, including the cycle of ``ctu_done_i``, and it then reads the CTU that
is current in that cycle. The answer is on ``rd_rsp_o`` two cycles after the
request and holds until the next answer. The position must lie inside the
CTU's in-picture part, and modes read at any other position are undefined.
In each ``dy_prune_modes_t``, ``mode[0]`` is P0 and ``mode[1]`` is P1, and
``valid[1]`` is never set without ``valid[0]``.

The fetch gives the quadtree a CTU as valid only when its MD store half is full
and ``ctu_ready_o`` of its tile is high, and a CTU release goes to both. Both
turn to the tile's next CTU in the cycle after the release. CTU valid is a
register, so it is low in that cycle and rises one cycle after the next CTU is
full and pruned, and a released CTU is never shown as valid again.

The claim also leaves the fetch from registers. It reaches the pruner one
cycle after the MD store half is reserved and before the first burst of the
CTU is on AR. The fetch claims again only after every burst of the CTU has
been issued, so the pruner's ready already shows the claim by then.

2.5 Paths from input to output
------------------------------

No combinational path runs from an input of ``dy_neighbor``, ``dy_pred`` or
``dy_pruner`` to one of its outputs. The following table lists the registers
that drive the handshake outputs of the neighbor manager and the predictor,
and the cycle that each adds.

==============================  =====================================  ======================
Output                          Driven by                              Cost
==============================  =====================================  ======================
``open_ready_o``                ``held_valid_q``, ``alive_q``          one cycle per open
``prune_valid_o``,              ``held_valid_q``, ``held_q``           none, the read is
``prune_rd_o``                                                         repeated while held
``commit_ready_o``              ``alive_q``, line buffer state         commits wait during a
                                (``dy_nbr_line``)                      CTU change of any tile
``ref_req_valid_o``,            ``request_valid_q``,                   one cycle per pass
``ref_req_o``                   ``request_pass_q``,
                                ``request_slot_q`` (``dy_pred``)
==============================  =====================================  ======================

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

3.1 Pass scheduling
-------------------

Every tile has five pass requesters: the PU engines of the four luma levels
and the chroma controller. The scheduler takes one pass per cycle into its
output register when the predictor can accept it. It serves the chain class
(0), RDO prediction passes (1), background RMD passes (2) and chroma passes (3)
in that order, round-robin over tiles inside a class and smaller blocks first
inside a tile. Inside the chain class the 4×4 passes of every tile go first,
because the 4×4 loop is the longest chain of a tile. A burst of 8×8 passes
keeps the predictor on its requester until its last pass and gives way only
to 4×4 passes. A pass is eligible only while the reference slot it reads is
captured, and the slots of a capture count as captured from the cycle of its
done pulse.

The grant is a register output, so no path runs from a requester through the
scheduler and back in one cycle. A grant names the pass that the scheduler
took in the cycle before, and in the cycle of the grant the requester already
shows its next pass, or drops its request after its last one. A requester can
therefore take a pass in every cycle. A PU engine starts in the cycle of the
capture's done pulse and offers its first pass in the next cycle, which is
the first cycle in which the scheduler counts the reference slot as captured.

3.2 Chain timing
----------------

The quadtree and the scheduler add the following cycles to the 4×4 loop of a
tile when no other tile competes for a resource. The passes of one PU follow
each other on consecutive cycles when the predictor accepts them.

======================================================  ======
Step                                                    Cycles
======================================================  ======
references ready to first pass taken by the predictor   1
shortlist to RDO request offered                        1
last RDO response to commit offered                     1
commit offered to commit sent by the tile link          1
commit accepted to next open offered                    1
======================================================  ======

The quadtree monitor prints every step of the loop in the throughput runs of
``make test-tb-long``. In the 8-bit ``perf_4k_off`` run of the previous
release, before the tile link registered its commit (section 10), the
medians of the other steps equalled the table. The first pass is taken after a median of
10 cycles there, because the passes of the other tiles compete for the
predictor.

The walk opens the next 4×4 PU in the cycle after the commit, and a resolved
node opens its next sibling two cycles after its commit or its split
decision, without passing through the advance state. It takes the advance
state instead when a stop rule may fire once the child's cost is added, which
it tests against the room left under the parent's unsplit J, registered one
cycle earlier. A stop rule that fires after a sibling has opened is taken
when the sibling's capture is done, and the sibling's engines are cancelled,
so decisions do not change.

A node whose stop rule fires while a child is in flight waits until the
cancelled child's jobs have drained. When the child has an RDO job in flight,
that wait is the rest of the job's RDO latency, which sets the longest node
resolution.

3.3 Timing
----------

The quadtree and the scheduler meet 575 MHz with logic that starts and ends
at registers wherever a long compare or a wide multiplexer would otherwise
meet a port. The registers of the following table exist for timing only and
change no decision. Each copy carries an assertion that it equals the value
it replaces whenever that value is read.

===================  ==================  =========================================
Register             Unit                Holds
===================  ==================  =========================================
``width_q``,         ``dy_quadtree``     picture size, copied from the descriptor
``height_q``                             in every cycle (``a_size_settled``)
``open_forced_q``    ``dy_qt_walk``      forced levels of the node being opened,
                                         valid from the state after the open
                                         request (``a_open_forced_valid``)
``pick_q``           ``dy_qt_pu``        winning candidate, from the cost and
                                         list index that the result registers
                                         take at the same edge (``a_pick_exact``)
``cost_pick_q``      ``dy_qt_pu``        cost of the winning candidate, taken with
                                         ``pick_q`` (``a_cost_exact``)
===================  ==================  =========================================

The descriptor is static while a job runs and settles at least three cycles
before START, so the registered picture size is exact from the start pulse
on. The forced flags keep the picture size and the node adders off the path
from the capture's done pulse to the engine starts. The registered pick keeps
the 48-bit cost compare off the path from the walk to the held-set edge
multiplexer, the commit port and the copy queue. The registered cost keeps
the pick's fanout off the stop-rule and split compares of the walk.

A PU engine's shortlist and result registers take their data even in the
cycle in which the walk cancels the engine, so the walk's stop rules do not
reach the pick. The walk reads an engine's result only after the engine's done
pulse, and the next start of the engine clears its done flags, so the values
of a cancelled job are overwritten before they are read.

An RDO request leaves a PU engine from its state registers. A 4×4 or 8×8
shortlist that finds its bank free claims the bank in its own cycle and
requests in the next, which adds one cycle to the 4×4 loop against an
offer in the shortlist's cycle. A PU engine offers its first pass in the
cycle after the capture's done pulse (section 3.1), so ``open_done`` reaches
no scheduler register.

Every output of the quadtree is driven from registers through the tile
arbiters and the per-tile channel multiplexers, so no path runs from an
input port of the quadtree to an output port.

4 RDO Datapath
==============

The RDO datapath has two lanes. The small-TU lane takes luma 4×4 and 8×8 and
chroma 4×4 TUs, and the large-TU lane takes every larger TU. Each lane has its
own request port, and a request waits at its port while its queue is full
without holding back the other lane. Inside the small lane every 4×4 TU, luma
or chroma, takes the fast path of section 4.1 and every 8×8 TU takes the
buffered stages. The large lane has the buffered stages only.

The buffered stages are in order and end in the inverse row transform,
which issues one beat per cycle. Every beat reads its recon strip and the
coefficient block of the same number together, so a lane delivers 16 recon
samples and 16 levels per cycle. The lanes have separate result ports, and
the quadtree accepts every beat, so neither lane ever waits on the other's
results.

The buffered stages hold a TU in three buffers between stages, and every
buffer is divided into slots of the lane's largest TU. The slot counts in the
following table let a lane run back-to-back TUs of its largest size at one
beat per cycle, because a slot is held from its first write to its last read.

===================================  ==============  ==============
Buffer                               Small-TU lane   Large-TU lane
===================================  ==============  ==============
first transpose (row transform out)  8               3
second transpose and levels          16              3
prediction and original (side)       20              5
===================================  ==============  ==============

Each lane also has one prediction buffer (``dy_ram_1r1w``) of 32-sample
words, filled by the predictor's write beats and read one word per cycle by
the load stage or the fast path. Its regions are given per tile in the following table.

==========================  ======  ===============  ============================
Region                      Lane    Words per tile   Word contents
==========================  ======  ===============  ============================
luma 4×4 list entries       fast    4                entries 2k and 2k + 1 in
                                                     samples 0 to 15 and 16 to 31
luma 8×8 list entries       small   2 per entry      raster, 32 samples a word
chroma 4×4 candidates       fast    4                one candidate of one plane
                                                     in samples 0 to 15
luma 16×16 RDO slots        large   8 per slot       raster, 32 samples a word
luma 32×32 RDO slots        large   32 per slot      raster, 32 samples a word
chroma 8×8 and 16×16        large   8 per candidate  raster, 32 samples a word
==========================  ======  ===============  ============================

A 4×4 RMD pass writes both of its list entries with one beat, so 4×4 passes
are written at one per cycle. The word is always written whole, and the
assertion ``a_quad_write_even`` checks that its list index is even. The fast
path takes the half that the low bit of the request's prediction slot
selects.

In the buffered stages, a smaller TU that follows a larger one waits until the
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

4.1 4×4 fast path
-----------------

A 4×4 TU is a single beat, so the fast path (``dy_rdo_fast``) carries the
whole block through every step at once, one step per pipeline register,
with no buffer and no stall. It takes one job per cycle from its own
two-entry queue. Every input port (prediction, original and weights) ends
in a register before any arithmetic, and the response leaves from a
register. Each step is listed in the following table, counted in cycles
after the job issues, and a mark in the last column shows a port register.
The original's register and the response register each add one cycle. The
prediction's register adds none, because the prediction's share of the row
transform still completes before the original arrives.

=====  ==========================================================  ==========
Cycle  Work                                                        Port stage
=====  ==========================================================  ==========
0      RDO store request, prediction buffer read
1      prediction half into its port register                      yes
2      original into its port register, prediction share of        yes
       the forward row transform
3      forward row transform (DST for luma, DCT for chroma),
       residual
4      forward column transform
5      magnitude times the quantizer scale with the rounding
       offset, reduced to two rows, and the carry out of the
       low 17 bits
6      upper 14 bits added, level magnitude, dequantization
       product
7      dequantization rounding and clip, level sign, scan
       order, level counts for the rate
8      inverse column transform and clip, weighted rate sum
       with mode bits
9      inverse row transform to the error ``orig − pred − r′``,
       λ partial products
10     recon as the original less the error, recon clip and
       the data beat, squared errors, λ term
11     SSE and J into the response register                        yes
12     response
=====  ==========================================================  ==========

The weights register is loaded in every cycle from the port, and a second
register holds each magnitude class weight plus the nonzero weight, because
every nonzero level falls in exactly one class. The weighted sum then has
four count products and the last-position product. The weights are static
while a job runs, so the two registers add no cycle to a TU.

A job issues only when three conditions hold. The load of the buffered
stages must be idle, because both share the lane's RDO store read
(``orig_req``, fixed latency 2) and the prediction buffer read. The
buffered stages' output sequencer must have no beat scheduled 10 cycles
ahead and no response 12 cycles ahead. Its slot stages hold every beat of
the next 12 cycles and every response of the next 16, so the fast path
reserves its two port cycles without a separate credit counter. A waiting
4×4 holds back the next load of the buffered stages, so a stream of 8×8 TUs
delays it by at most the TUs already loaded. The buffered stages never wait
for the fast path, and the assertions ``a_fast_read_alone``,
``a_fast_beat_alone`` and ``a_fast_rsp_alone`` check that the shared read
and the result ports carry one user per cycle.

A 4×4 result can therefore overtake 8×8 TUs of the same lane, but only at
TU boundaries. The beats of one 8×8 TU stay consecutive, and every TU's
beats come before its response. The quadtree writes each beat into the held
set that its tags select (tile, level or chroma plane, candidate, bank and
epoch), and matches each response by its tags, so it needs no order between
TUs. It does need a TU's beats before its response, because it commits the
held edge samples after the decision.

The request queue adds one cycle ahead of the issue, and the result
registers of ``dy_rdo`` one cycle after the lane. A lone 4×4 therefore takes
12 cycles from the request to the data beat and 14 cycles to the response,
one and two cycles more than before the port registers. The 4×4 loop's
steps then added up to 33 cycles in the 8-bit variant and 34 in the 10-bit
variant, counted from the done pulse of an open (design review DR-26), which
equals the shortest loop measured by ``make test-tb-long`` on the previous
release. The commit register of section 10 adds one cycle to both. The RDO unit test
``dr10`` (``make test-unit-rdo-8b`` and ``make test-unit-rdo-10b``)
measures both in both variants. The unit test ``quad_burst`` requests 40
4×4 TUs of all four tiles and all three planes on consecutive cycles, in
eight rounds, and receives their 40 beats in 40 consecutive cycles.

5 Storage
=========

Arrays over 4,096 bits sit behind ``dy_ram_sp`` (single port) or
``dy_ram_1r1w`` (one read and one write port), whose simulation models are
plain arrays and whose synthesis mapping uses the ASAP7 fakeram macros. Both
wrappers take the shape table and the tiling of ``dy_ram_pkg``, which picks,
among the macros of the wrapper's port kind, the shape with the smallest total
footprint, and on a tie the one with fewer macros. A read selects the row of
macros with ``dy_ram_row_mux``, which registers the row of each read and shows
that row's data until the next read.

The following table lists the stores of the mode pruner.

=================  ================  ============================================
Store              Wrapper           Organization
=================  ================  ============================================
Pruner store       ``dy_ram_sp``     256 words of one 8×4 luma block, two CTUs
Candidate store    ``dy_ram_1r1w``   one array per block size, per tile two
                                     banks of 64, 16 and 4 entries of
                                     ``dy_prune_modes_t``
=================  ================  ============================================

6 Predictor Pipeline
====================

The predictor takes one pass at a time. An accepted pass is registered with
its slot number, its reference set is read from that register in the next
cycle, and the context is built from the neighbor manager's response
register one cycle later. The context of a pass holds its projected main
reference (98 samples, indices −32 to 65), the short reference of the second
4×4 candidate, the decoded modes, the DC partial sums and the mode-bit
weights. A context starts in its build cycle when the issue stage is free
and the start conditions below hold, and otherwise waits in a three-entry
FIFO. A pass issues one beat of up to 32 samples per cycle through the
stages of the following table.

========  =================================  ======================================
Stage     Module                             Work
========  =================================  ======================================
issue     ``dy_pred_issue``                  beat order, origin, output credit,
                                             original prefetch
index     ``dy_pred_lane``                   per-lane reference index, offsets
                                             into the group windows, weights
tap       ``dy_pred_array``, ``dy_pred``     group window shifters, per-lane tap
                                             select, DC value, mode-bit rates
product   ``dy_pred_lane``                   four weight products per lane
sample    ``dy_pred_lane``                   rounding, shift, edge filters, clip
residual  ``dy_pred``                        residual against the original, SATD
                                             input, prediction write
========  =================================  ======================================

The 32 lanes form four groups of eight. Within a beat, lane k of a group
reads the main reference within k samples of the group's first lane, and the
side reference (left for vertical modes, planar and DC, top for horizontal
modes) within k samples as well. Each group therefore extracts a 16-sample
window of the main reference and an 8-sample window of the side reference
with one log shifter each, and lane k selects its two taps from the 2k + 2
window samples it can reach. The offsets are computed in the index stage from
the lane's own index and that of the group's first lane, and assertions check
that every offset stays within its reach.

A pass starts when its first write fits in the output FIFO and its first
original word has been requested. Every later beat issues in the cycle after
the one before it, unless its own original word has not been requested yet,
and that happens only in a cycle in which the MD store refuses the word
(assertion ``a_pass_wait_md``). A beat that has issued never waits inside the
pipeline. The following table lists the conditions.

=====================  ==========================================================
Consumer               Condition
=====================  ==========================================================
Output FIFO            the first write of the pass fits in the six-entry FIFO,
                       which drains one write per cycle, so every later write
                       of the pass fits
MD store               the word of the beat has been requested, at the latest
                       in the cycle of its issue
Original buffer        room for the words requested, 12 words
=====================  ==========================================================

Original words are requested in beat order, one word per cycle as the MD
store accepts them. The remaining words of the current pass go first, and
then those of the pass at the head of the context FIFO. A pass that follows
a shorter one therefore starts after one word and fetches the rest as it
issues, so the predictor has no idle cycle between passes while the MD store
accepts every request. The unit test ``mixed_stream`` (``make
test-unit-pred-8b`` and ``-10b``) checks this with one PU of every size and
six candidates each, back to back. The MD store answers a request in time
for the tap stage of a beat that issues in the request cycle. The words wait
in a 12-word buffer in beat order and are taken in the tap stage. A word
that arrives in its own tap stage passes the empty buffer. A 4×4 pass needs
one word, an 8×8 RMD pass two and a 16×16 or 32×32 RMD pass eight.

The residual stage pushes one write beat per pass beat into the output FIFO.
A 4×4 RMD pass is a single beat that predicts list entries cand and cand + 1.
Its write carries entry cand in samples 0 to 15 and, with the pair flag set,
entry cand + 1 in samples 16 to 31. Without a second entry the flag is clear
and samples 16 to 31 are zero.

The SATD takes four stages. A 4×4 block leaves it with its rate already
added (the final halving adds 2·rate + 1), and the shortlist merges the two
entries of each 4×4 pass at once into a running shortlist of the tile, so
the last pass of a 4×4 PU sends the shortlist one cycle after its SATD.
Larger PUs accumulate their costs per candidate and rank them in a retire
stage after the last block. When a larger PU's shortlist meets a 4×4 one,
the 4×4 shortlist goes first and the other waits in a register. The
following table gives the cycles from the issue of a pass's last beat.

=================================  ======  ==============
Output                             4×4     8×8 and larger
=================================  ======  ==============
Shortlist (``rmd_valid_o``)        10      11
``pass_done_valid_o``              11      11
Last prediction write, latest      10      10
=================================  ======  ==============

The predictor unit test ``quad_stream`` (``make test-unit-pred-8b`` and
``-10b``) checks that each 4×4 shortlist leaves 12 cycles after the accept of
its last pass, one read cycle, one build cycle and the ten of the table.

The predictor-busy output is high in the index stage of every beat, which is
the cycle after the beat issues.

7 Mode Pruner
=============

The pruner takes one CTU at a time and walks its in-picture 32×32 regions in
z-order. Inside a region it reads the store in 4-row bands, word by word from
left to right, and reads every word exactly once. Three band buffers hold the
band being output and the bands above and below it, so the outputs of a word
are computed once the word to its lower right has arrived. Store writes from
the fetch take priority over these reads.

Gradients are produced for four samples of one row of one 8×8 block per
cycle. The pipeline has the stages of the following table.

=====  =============================================================
Stage  Work
=====  =============================================================
1      three rows of six samples from the band buffers
2      Sobel ``gx`` and ``gy``, edge samples take their inner neighbor
3      magnitudes, weight, sign agreement
4      direction bin from eight shift-and-add comparisons
5      per-bin sum of the four weights
6      add into the 8×8 histogram
=====  =============================================================

The 8×8 histograms of one block row are kept in one of two buffers. When a
block row is complete, a scan reads its histograms four bins per cycle in
mode order, keeps the two largest bins, and adds each 8×8 into its 16×16
histogram. After the second block row of a 16×16 (or the last block row of
the region) the 16×16 histograms are scanned the same way and added into the
32×32 histogram, which is scanned after the region's last block row. The
gradient side waits before it starts a block row in a buffer whose scan has
not finished. Each scanned block writes one entry of the candidate store,
and the CTU is finished when the last 32×32 entry is written.

8 RDO Transforms
================

8.1 Structure
-------------

Every 1-D transform of an RDO lane is one ``dy_rdo_xform``. It loads a strip
of four vectors of N samples and returns the N-point transform of all four
vectors, 16 results per cycle over N/4 cycles. Each lane has the four
instances of the following table.

==================  ===========  =========  =====================================
Instance            Parent       Direction  Results of one cycle
==================  ===========  =========  =====================================
``u_row``           load         forward    four frequencies of each vector
``u_fwd``           column       forward    four frequencies of each vector
``u_inv``           column       inverse    four samples of each vector
``u_row``           output       inverse    16 consecutive samples in raster
                                            order
==================  ===========  =========  =====================================

The transforms are the even/odd decomposition (partial butterfly) of H.265.
A forward N-point stage adds and subtracts mirrored samples. The sums feed the
N/2-point stage and the differences feed the odd part, whose N/2 outputs are
the odd frequencies. The odd part multiplies each difference by the
magnitudes of its matrix column in a shift-and-add block
(``dy_rdo_dct_mcm``) and sums the signed products of each frequency in an
adder tree (``dy_rdo_dct_sum``). The inverse (``dy_rdo_dct_inv``) builds each
stage's odd part from the odd coefficients and combines it with the output of
the next smaller stage in a final butterfly. Every matrix entry is a constant
of the wiring, so the transform path has no multiplier and no coefficient
select.

A size below the largest one passes through the larger stages. The forward
butterfly adds zero in place of the mirrored sample, and the inverse feeds
zeros to the odd parts above the size. A 16-point transform therefore runs in
the even part of the 32-point engine, and every size leaves its results on
fixed engine outputs. Every 4×4 TU takes the fast path of section 4.1, so
neither lane builds 4-point outputs or a DST. The small lane's instances
handle the 8-point size only, and their engines see a constant size.

The lanes differ as shown in the following table.

=====  ==========  ==========  =================  ========================
Lane   MaxLog2n    Sizes       Vectors per cycle  Engines per instance
=====  ==========  ==========  =================  ========================
Small  3           8           4                  four 8-point
Large  5           8, 16, 32   2                  two 32-point
=====  ==========  ==========  =================  ========================

The large lane's engines take vectors 0 and 1 from ``strip_i`` in the load
cycle and vectors 2 and 3 from the strip register one cycle later. A strip
occupies them for two cycles, so the large lane does not accept a 4-point
transform. The dispatcher sends every 4×4 TU to the small lane, where the
fast path takes it, so neither lane's instances receive a 4-point strip.
The assertion ``a_size_in_range`` checks both.

8.2 Constant multiplication
---------------------------

Each constant is split into an odd fundamental and a power of two, and equal
fundamentals of one sample are built once. A fundamental below 128 has at
most four nonzero canonical signed digits. Its top two digits form a lead
term and the remaining one or two a tail term. A two-digit term is a basic
term ``(x << k) ± x`` shifted left. The first adder level forms each basic
term that a sample needs once, and the second level adds the lead and tail of
each fundamental. Both levels are registered.

8.3 Timing
----------

Results of all four vectors are captured in a hold register when the last
vector pair leaves the engines and stay there for N/4 cycles. A select by
size and output cycle then picks the 16 results of each cycle, which pass
through the rounding adder and the shift and clip stage. The load-to-output
latency is ``xform_latency`` (5 + MaxLog2n cycles) for every size, as shown in
the following table for a load in cycle 0.

===========================================  ===============================
Step                                         Cycle
===========================================  ===============================
Engine input, large lane vectors 0 and 1     0
Engine input, large lane vectors 2 and 3     1
Engine input, small lane                     1
Last engine adder                            MaxLog2n + 2
Hold valid                                   MaxLog2n + 3 to
                                             MaxLog2n + 2 + N/4
Rounding register                            MaxLog2n + 4 onward
``data_o``, ``valid_o``                      MaxLog2n + 5 onward
===========================================  ===============================

Each engine stage holds one carry-propagate adder. The first stage also has
the input selects, and the stage ahead of the rounding register has the
output select.

8.4 Cell count
--------------

The following table gives the generic cell count of one ``dy_rdo_xform`` for
each parameter set that the lanes instantiate. Each figure comes from Yosys
0.69 with yosys-slang, run on the module alone as

.. code-block:: text

   yosys -p "read_slang -D SYNTHESIS --top dy_rdo_xform -GMaxLog2n=<L>
             -GInverse=<I> -GRasterOut=<R> -GOutWidth=<W>
             rtl/pkg/dy_pkg.sv rtl/rdo/dy_rdo_pkg.sv rtl/rdo/dy_rdo_dct_*.sv
             rtl/rdo/dy_rdo_xform.sv;
             synth -flatten -noabc -top dy_rdo_xform; stat"

The matrix-product column is the same command on the earlier
``dy_rdo_xform``, which multiplied every operand by a selected coefficient
(16 slots times N general multipliers). The butterfly column is the same
command on the butterfly engines while the small lane still built its
4-point outputs and DST blocks, and the last column on the current small-lane
sets, which build neither. The large-lane sets lost only the unused DST bit
of their control stages and were not run again.

==========================  =====  =========  ==============  ===========  ========
Parameter set               Uses   Instances  Matrix product  Butterflies  Current
==========================  =====  =========  ==============  ===========  ========
L = 5, forward              large  2          544,380         297,688
L = 5, inverse              large  1          515,094         289,637
L = 5, inverse, raster      large  1          565,221         289,701
L = 3, forward              small  2          131,497         72,810       49,246
L = 3, inverse              small  1          130,214         72,762       49,948
L = 3, inverse, raster      small  1          149,268         73,140       50,012
All eight instances                           2,711,551       1,466,236
Small lane (four)                             542,476         291,522      198,452
==========================  =====  =========  ==============  ===========  ========

The raster sets use ``OutWidth`` 18 and the others 16. The matrix product
held 16 × N general multipliers per instance, 2,560 in all, and the synthesis
logs of the butterfly sets hold no multiplier cell.

8.5 Fast-path passes
--------------------

Each transform pass of the 4×4 fast path is one ``dy_rdo_fast_xform``,
which computes all 16 outputs of a 4×4 block in one cycle. Every output is a
single adder tree over the shifted inputs, one term for each nonzero
canonical signed digit of its matrix entries, plus an optional added term
and the rounding constant. The shift and the clip follow the tree, and the
result is registered. The clip tests the bits above bit 15 of the shifted
sum, so no comparator follows the carry-propagate adder. Term k of the DCT and term k of the DST share one
tree input, which the job's DST bit selects. A negative term enters
inverted, and the ones that complete its negation are added with the
rounding constant. A butterfly would put a carry-propagate adder ahead of
the constant products, which leaves no room for the tree in the same cycle,
so the fast path uses the direct form. The passes are listed in the
following table.

===============  ==============  ===================  ======================  ==============  ====
Pass             Instance        Input                Added term              Shift           Clip
===============  ==============  ===================  ======================  ==============  ====
prediction row   ``u_pred_row``  prediction           none, matrix negated    0               no
forward row      ``u_row``       original             prediction row result   BitDepth − 7    no
forward column   ``u_col``       row results          none                    8               no
inverse column   ``u_inv_col``   dequantized levels   none                    7               yes
inverse row      ``u_inv_row``   column results       residual shifted up,    20 − BitDepth   no
                                                      matrix negated
===============  ==============  ===================  ======================  ==============  ====

The forward row pass equals the transform of ``orig − pred``, because the
prediction's share is subtracted before the rounding. The forward column
pass needs no clip. Every row of the 4-point DCT and DST has magnitudes that
sum to at most 256, so the residual of at most 2^BitDepth − 1 leaves the row
pass below 2^15 after its shift of BitDepth − 7, and the column pass keeps
that bound after its shift of 8. Its largest output is 32,736, and the
assertion ``a_fast_coef_range`` checks that every output fits 16 bits.

The inverse row pass gives the error ``e = orig − pred − r′`` directly. Its
matrix is negated, the residual ``orig − pred`` enters shifted up by the
pass shift ``k``, and the rounding constant is 2^(k−1) − 1, so that the
floor of the negated sum equals the residual less the rounded ``r′``. The
recon stage forms ``orig − e`` with one short adder and clips it. A sample
clipped to 0 has the error ``orig``, and one clipped to the maximum has the
error ``orig − max``, whose square equals that of the bitwise inverse of
``orig``. The squares of ``e``, ``orig`` and the inverse of ``orig`` are all
formed from registers, and the clip selects one of them, so no adder sits
ahead of a square. The response stage sums the 16 squares in 24 bits, and
the upper 24 bits of J take the carry of that sum by selection.

Quantization uses ``|C| = (C XOR s) + s`` for the sign ``s``, and the
``+ s`` joins the product rows as a second copy of the scale. The 17 rows
(15 partial products, the scale and the rounding offset) are reduced to two
by six levels of full adders in cycle 5, which also resolves only the carry
out of the low 17 bits. The quantizer shift ``qbits`` always equals
``u − b + 3 + 17``, where ``u = qP / 6 + 4`` and ``b`` is the dequantization
``bdShift``. The scaled value has 31 bits, so only its upper 14 bits reach a
level, and the level never meets the clamp at 32,767. Cycle 6 adds the two
upper parts with that carry. The level magnitude is the upper part shifted
right by ``u − b + 3``, and the same upper part with its low ``u − b + 3``
bits cleared is the level shifted up by ``u − b + 3``. Dequantization
multiplies that by the 7-bit ``levelScale``, with no shifter, and cycle 7
adds the rounding constant 4, or 5 to the inverted product for a negative
level, shifts right by 3 and clips. The shift ``u − b + 3`` is between 0 and
10, and the result equals the specification's rounded right shift by
``b − u`` when ``u < b`` and its exact left shift otherwise. The elaboration
check ``gen_shift_check`` guards the constant 17.

The fast path, synthesized alone at 575 MHz by ``make synth-dy_rdo_fast``
(hierarchical, slow corner, 30 % of the cycle on every port), takes 177,336
cells (22,265 µm²) and 8,012 flops and meets timing with a worst setup slack
of +177.2 ps, on a port path. Its worst slack of each path group is given in
the following table.

====================================================  ==============
Path group                                            Worst slack
====================================================  ==============
inverse row pass (job's DST bit to the pass output)   +248.0 ps
inverse column pass (dequantized levels)              +262.0 ps
forward column pass                                   +293.5 ps
stage registers of the top (squares to the response)  +394.8 ps
rate estimate (class counts to the weighted sum)      +418.9 ps
prediction row and forward row passes                 +516.8 ps
original register to the data beat output port        +177.2 ps
====================================================  ==============

The size figure of ``make size-dy_rdo_fast`` has not been measured again
since this re-timing.


9 Port Paths
============

Every output of the fetch, the packer and the register block is driven from a
register, a FIFO entry or a macro, so no combinational path runs from an input
of these units to an output, and none of them lengthens a path between two
other units. The fetch registers three outputs for this reason, as listed in
the following table.

=========================  ==================  ===================================
Output                     Former input        Cost
=========================  ==================  ===================================
pruner claim (valid,       pruner's claim      the pruner sees the claim one cycle
tile, width, height)       ready, geometry     later, before the CTU's first burst
CTU valid                  pruner's CTU ready  one cycle of hand-over per CTU
ARID                       job tag             none, the tag is static in a job
=========================  ==================  ===================================

Each of the three units is synthesized alone with 30 % of the cycle on every
port by ``make synth-dy_fetch``, ``make synth-dy_packer`` and
``make synth-dy_regs``.

10 Re-timed Paths
=================

Paths that did not leave 174 ps (10 % of the cycle) in the synthesis of the
quadtree, predictor and RDO parts were re-timed as listed in the following
table. The top-level tests stay bit-exact with every change.

==================================  =====================================  ========================
Path                                Change                                 Latency
==================================  =====================================  ========================
Job descriptor to the tiles         thresholds, weights and candidate      none, static in a job
(``dy_quadtree``)                   counts are registered
Open to the scheduler's burst lock  the scheduler takes a slot out of use  none
                                    when an open is offered, not when it
                                    is accepted
Chroma response to its cost sum     the response is registered before the  one cycle per chroma
(``dy_qt_chroma``)                  48-bit add                             decision
Held-set edge select to the commit  the tile link registers the commit     one cycle per commit
port (``dy_qt_link``)               and offers it from there, and the
                                    owner sees the port's own handshake
Region record to the packer         the record leaves from a register      one cycle per region
                                    after the arbiter
Split and part flag rates           each product is two partial products,  one cycle per CTU
(``dy_qt_tile``)                    summed in a CTU state of their own
                                    (``StCtuRate``)
Node sums (``dy_qt_walk``)          carry-select add in two halves, and    none
                                    the held-set edge select from its own
                                    level register
Stop rules to the PU engines' pick  result registers ignore the abort,     none
(``dy_qt_pu``)                      and the picked cost is registered
                                    with the pick
Shortlist accumulators and retire   registered one-hot selects, decoded a  none
(``dy_pred_short``)                 cycle early from the SATD unit's
                                    ``tag_next_o``
Block SATD (``dy_satd``)            eight partial sums of eight, the last  none
                                    level in the block stage
λ times bits in the rate unit       the slot's λ is registered with its    none
(``dy_rdo_rate``)                   mode bits, a stage ahead of the
                                    multiply
Open to the pruner read and the     the open is held in a register and     one cycle per open
open ready (``dy_neighbor``)        captured from there (section 2.3)
Pass to the reference read          the pass and its slot are registered   one cycle per pass
(``dy_pred``)                       and the read leaves from there
Weighted rate sum                   the weights are registered from the    one cycle per TU, before
(``dy_rdo_rate``)                   port, and the six terms are added in   the inverse column
                                    pairs and then as three                transform ends
Last scan position                  the block's levels are put in scan     none
(``dy_rdo_rate``)                   order for a priority encoder, in
                                    place of a serial maximum
Quantizer scale product             the scale, rounding offset and         none
(``dy_rdo_quant``)                  dequantization constants are formed
                                    from qP at the input register, and
                                    the product is two partial products
                                    added in the next stage
Dequantization                      a short product with the level scale   none
(``dy_rdo_quant``)                  and one left shift replace the 48-bit
                                    rounding add and right shift
==================================  =====================================  ========================

An offered open is always accepted later, and its tile has no pass on the
reopened slots meanwhile, so taking the slots out of use one or more cycles
early removes no pass that could have run. The commit register takes a
commit only when empty, and a new open of the tile waits behind it, so the
neighbor manager still sees every commit before the open that follows it
(``a_walk_commit_direct``, ``a_nbr_open_commit``). The commit register adds
the fifth step of the table of section 3.2, and the held open and the
registered reference request add one cycle each, so the 4×4 loop's steps
add up to 36 cycles in the 8-bit variant and 37 in the 10-bit variant
(design review DR-28 and DR-30). The rate unit asserts that
the slot's λ has not changed when the product is formed (``a_lambda_held``).

The column stage's dequantizer has the form of the fast path's (section
8.5) with six guard bits in place of three, because ``u − b`` falls to −6
for a 32×32 TU at 10 bits. Its left shift is then at most 15. The rate of a
TU leaves the rate unit eight cycles after the TU's last level, and the
second transpose buffer is full no earlier than twelve cycles after it, so
the added sum stage never delays the output stage (``a_rate_before_t2``).

The load, column and output stages of each RDO lane share one strip and
block sequencer with its gap check (``dy_rdo_seq``). The column stage waits
twice the size difference after a larger TU, and the other two wait once.

The gap check depends on the size of the next TU, which in the load stage
would run from the lane's queue head straight to the stage's ready output.
The load stage therefore evaluates the check for every TU size from its own
registers and offers one ready bit per size (``ready_o``), and the lane
selects the bit of its queue head. The stage keeps its own copy of the
sequencer's idle counter for this, and the assertion ``a_ready_matches_seq``
checks that the selected bit equals the sequencer's ready.

The sequencer evaluates the gap check on its next state for every TU size
and registers the result, so the size of the next TU only selects a
register on its way to ``ready_o``. A further register holds ``ready_o``
while every size is ready, so an idle stage is ready whatever its job port
holds. The assertion ``a_ready_registered`` compares the registered bits
with the check on the present state. The output stage sums the cost beside
the SSE, starting from the TU's λ term, and loads its response register on
the TU's last beat, so ``rsp_o`` leaves a register in the cycle of
``rsp_valid_o``.
