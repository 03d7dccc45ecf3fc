==========================
Deyang-IMD Design Review
==========================

1 Method
========

The architecture was reviewed against the requirements before design work
began, and again later from the plan alone. Each finding below was shown with
a concrete failing case. The fix went into the architecture, the
specification or the interface document, and every finding names the test or
run that covers it. The status column says whether that test exists and
passes on the current design.

2 Findings
==========

The findings are listed in the following table.

======  ========  ============================================  ==========================================  ==========================================  ===============
ID      Severity  Failing case                                  Fix                                         Test or run                                 Status
======  ========  ============================================  ==========================================  ==========================================  ===============
DR-01   high      The bottom CTU row of a 2160-line picture     A forced node has no unsplit candidate and  Pictures with heights and widths that force  see README
                  has 32×32 nodes that cross the edge. They     resolves split once its present children    nodes (``make test`` partial-CTU cases)
                  wait for an unsplit cost that never comes.    resolve, without a flag rate.
DR-02   high      Thresholds that are on but never fire hold    Children are never held. Thresholded        Throughput run with thresholds off and on   not built
                  children until the unsplit cost is known,     levels' unsplit passes run in the chain     that never fire
                  which adds about 7,300 cycles per tile-CTU.   class, and firing cancels the subtree.
DR-03   high      A reset with bursts outstanding lets stale    ARID carries the job tag, beats of other    Reset under traffic with the environment    not built
                  beats be written as the new picture, and a    tags are dropped, packets start with a      not reset
                  cut packet merges with the next.              marked header.
DR-04   high      A 10-bit luma base 0x8000_0010 with stride    Row segments are split into two bursts at   Bases and strides across 4 KB, slave        see README
                  7,680 puts a 128-byte segment across a 4 KB   a 4 KB boundary.                            assertion on every burst
                  boundary.
DR-05   medium    960×540 with four tiles gives a column        The descriptor check rejects it (see        Descriptor check tests                      not built
                  narrower than the profiles allow.             DR-14 for the corrected rule).
DR-06   high      An unsplit pass that runs after a child's     Reference sets, modes and candidate lists   Top-level tests bit-exact against the       see README
                  commit reads the child's mode and samples.    of every level are captured at node open.   model under load from other tiles
DR-07   high      A child still in the RDO pipeline when its    Per-level epochs, stale results dropped,    Thresholds that fire with children in       not built
                  parent stops commits over the parent's        the parent's edge copy waits for the        flight, bit-exact against the model
                  edges.                                        cancelled subtree to drain.
DR-08   high      A winning 32×32 parent's interior copy is     Copies run from one queue, a region leaves  Flat content under stalled streams,         see README
                  still running when the region leaves, so      only when its copy count is zero, held      bit-exact against the model
                  the children's samples are streamed.          sets are double-buffered.
DR-09   medium    With a QP map of 30 then 34 and CTU n+1's     The packer tracks the predicted QP per      Delta QP changing every CTU with flat       see README
                  first region uncoded, the deblocker is told   tile and sends each region's CU tree and    regions, header QpY against the model
                  34 for a region the decoder codes at 30.      per-CU QpY in a recon header beat.
DR-10   high      A 32×32 TU in a single in-order RDO pipeline  Two RDO lanes, small TUs and large TUs,     RDO unit test of a 4×4 behind a 32×32       see README
                  delays every tile's 4×4 loop by about 236     results matched by tag.
                  cycles.
DR-11   medium    8×8 unsplit passes in the background class    8×8 unsplit passes in the chain class as    Throughput run reports late unsplit costs   not built
                  deliver their cost 90 to 170 cycles after     one burst, passes of at most 8 cycles.
                  the last 4×4 child commits.
DR-12   medium    With 17 CTU columns in four tiles, tile 2     A tile starts row r + 2 only after every    Tile-lead check in the stream sinks on a    not built
                  runs ahead of tile 3 without bound, and a     tile's row r has left.                      picture with unequal tile widths
                  deblocker sized for one row of lead
                  deadlocks the recon stream.
DR-13   high      Tag 1, reset, tag 2, reset, tag 1: beats      Read data is dropped while no job runs,     Two resets in mid-traffic with tags that    not built
                  still pending from the first job are taken    and software steps the tag by one per job.  return to an earlier value
                  as pixels of the third.
DR-14   medium    A 128×128 picture with one tile column is     The column minimum applies only with two    Descriptor check tests (128×128 one         not built
                  rejected as narrower than 256 samples.        or more columns and counts whole CTUs.      column, 1000 wide with four columns)
DR-15   medium    A reset released close to a clock edge       A reset synchronizer at the top drives      Reset-release check in the gate-level run   see README
                  leaves some control flops in reset one        every unit, and the raw reset pin is
                  cycle longer than others.                     constrained as asynchronous.
======  ========  ============================================  ==========================================  ==========================================  ===============
