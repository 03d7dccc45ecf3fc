==========================
Deyang-IMD Design Review
==========================

1 Method
========

The architecture was reviewed against the requirements before design work
began, and again later from the plan alone. Each finding below was shown with
a concrete failing case. The fix went into the architecture, the
specification or the interface document, and every finding names the test or
run that covers it. The status column says whether that test exists and what
it gave on the current design. DR-16 to DR-19 come from the review of the
later changes that added the mode pruner, one RDO result port per lane and
the overlap of chroma with the next region's luma, and DR-20 to DR-22 from
the review of the shorter 4×4 loop: the 4×4 fast path of the RDO datapath
(microarchitecture document, section 4.1), the earlier open done of the
neighbor manager and the earlier grant of the scheduler. DR-23 to DR-27 come
from a review of four later changes from the documents alone: passes that
start on their first original word, the six-entry candidate list, one RDO
request port per lane with the registered ports of the fast path, and the
registered picture size, forced levels and candidate pick of the quadtree.
That review found no fault in the paused passes, the candidate list (every
combination of pruner and neighbor modes gives six distinct modes), the
held-set write ports or the quadtree registers. DR-28 and DR-29 come from a
review of the re-timed paths (microarchitecture section 10) from the
documents alone, which found no fault in the commit register's ordering, the
scheduler's early release of an offered open's slots, the per-CTU budget or
the rate unit's early λ. DR-30 records the cycles that two later registers
of the neighbor manager and the predictor add to the 4×4 loop, from the
throughput runs rather than a review. Test names refer to ``dv/tb/tests.list``
(``make test``), ``dv/tb/tests_long.list`` (``make test-tb-long``) and the
unit test lists.

2 Findings
==========

The findings are listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 6 7 30 27 20 10

   * - ID
     - Severity
     - Failing case
     - Fix
     - Test or run
     - Status
   * - DR-01
     - high
     - The bottom CTU row of a 2160-line picture has 32×32 nodes that cross
       the edge. They wait for an unsplit cost that never comes, and the tile
       hangs.
     - A forced node has no unsplit candidate and resolves split once its
       present children resolve, without a flag rate.
     - ``dr01_w104``, ``dr01_w104_th``, ``dr01_h112``, ``dr01_h112_th``,
       ``dr01_w1064``, bit-exact within the watchdog
     - passes
   * - DR-02
     - high
     - Thresholds that are on but never fire hold children until the unsplit
       cost is known, which adds about 7,300 cycles per tile-CTU.
     - Children are never held. Thresholded levels' unsplit passes run in the
       chain class, and firing cancels the subtree.
     - ``perf_4k_never`` against ``perf_4k_off``, each held to 4,600 cycles
       per CTU and 85 % predictor busy
     - passes in both variants on this tree (``make test-tb-long``)
   * - DR-03
     - high
     - A reset with bursts outstanding lets stale beats be written as the new
       picture, and a cut packet merges with the next.
     - ARID carries the job tag, beats of other tags are dropped, packets
       start with a marked header holding the tag.
     - ``reset_midway``, ``reset_twice`` with the AXI slave and sinks not
       reset
     - passes
   * - DR-04
     - high
     - A 10-bit luma base 0x8000_0010 with stride 7,680 puts a 128-byte row
       segment across a 4 KB boundary.
     - Row segments are split into two bursts at a 4 KB boundary.
     - ``dr04_cross4k``, and the slave's assertion on every burst
       (``axi_selftest`` shows it fires)
     - passes
   * - DR-05
     - medium
     - 960×540 with four tiles gives a column narrower than the profiles
       allow.
     - The descriptor check rejects it, with the rule of DR-14.
     - ``dr05_reject``, ``dr05_accept``
     - passes
   * - DR-06
     - high
     - An unsplit pass that runs after a child's commit reads the child's
       mode and samples.
     - Reference sets, modes and candidate lists of every level are captured
       at node open.
     - ``dr06_load`` bit-exact under load from other tiles, the
       scheduler's assertion that no pass precedes its open, and the pass
       task of ``make formal`` (test plan section 7.1), which proves for
       the luma walk of one tile that every pass starts from the slot
       captured for its own PU, after every block that PU reads is
       committed
     - passes, no directed ordering yet, and the proof passes
   * - DR-07
     - high
     - A child still in the RDO pipeline when its parent stops commits over
       the parent's edges.
     - Per-level epochs, stale results dropped, the parent's edge copy waits
       for the cancelled subtree to drain.
     - ``dr07_fire`` bit-exact, and the assertion that no stale-epoch result
       reaches a buffer
     - passes
   * - DR-08
     - high
     - A winning 32×32 parent's interior copy is still running when the
       region leaves, so the children's samples are streamed.
     - Copies run from one queue, a region leaves only when its copy count is
       zero, held sets are double-buffered.
     - ``dr08_flat_stall`` bit-exact, and the copy-count assertion at
       hand-off
     - passes
   * - DR-09
     - medium
     - With a QP map of 30 then 34 and CTU n+1's first region uncoded, the
       deblocker is told 34 for a region the decoder codes at 30.
     - The packer tracks the predicted QP per tile and sends each region's CU
       tree and per-CU QpY in a recon header beat.
     - ``dr09_qpy``, ``dr09_extremes``
     - passes
   * - DR-10
     - high
     - A 32×32 TU in a single in-order RDO pipeline delays every tile's 4×4
       loop by about 236 cycles.
     - Two RDO lanes, small TUs and large TUs, results matched by tag.
     - RDO unit test ``dr10``
     - passes; a lone 4×4 TU takes 12 cycles to its data beat and 14 to its
       response
   * - DR-11
     - medium
     - 8×8 unsplit passes in the background class deliver their cost 90 to 170
       cycles after the last 4×4 child commits.
     - 8×8 unsplit passes in the chain class as one burst, passes of at most 8
       cycles.
     - ``perf_4k_off`` and ``perf_4k_never`` count late unsplit costs through
       the quadtree monitor
     - fails: on this tree 199 of 13,091 nodes (8-bit) and 378 of 12,941
       (10-bit) are late in ``perf_4k_off``, and 1,979 of 9,209 and 2,375
       of 9,668 in ``perf_4k_never`` (``make test-tb-long``), listed in the
       README's known issues
   * - DR-12
     - medium
     - With 17 CTU columns in four tiles, tile 2 runs ahead of tile 3 without
       bound, and a deblocker sized for one row of lead deadlocks the recon
       stream.
     - A tile starts row r + 2 only after every tile's row r has left.
     - ``dr12_lead`` (1032×136, four tiles), checked by the sinks and by
       assertions in the packer and the quadtree
     - passes
   * - DR-13
     - high
     - Tag 1, reset, tag 2, reset, tag 1: beats still pending from the first
       job are taken as pixels of the third.
     - Read data is dropped while no burst is outstanding, and software steps
       the tag by one per job.
     - ``reset_twice``
     - passes
   * - DR-14
     - medium
     - A 128×128 picture with one tile column is rejected as narrower than
       256 samples.
     - The column minimum applies only with two or more columns and counts
       whole CTUs.
     - ``dr14_128``, ``dr14_1000``
     - passes
   * - DR-15
     - medium
     - A reset released close to a clock edge leaves some control flops in
       reset one cycle longer than others.
     - A reset synchronizer at the top drives every unit, and the raw reset
       pin is an asynchronous input in the timing constraints.
     - Every top-level test runs through the synchronizer. The recovery and
       removal timing of the synchronized reset across the units is not
       checked by the whole-design timing (``make sta-top``), because the
       link leaves out the synchronized reset net, which only a layout of
       the whole design would time (test plan section 9).
     - open, fix in place but its timing not checked
   * - DR-16
     - high
     - The pruner's candidate banks of a tile swap when the quadtree releases
       a CTU. A node open of that CTU after the release would read the next
       CTU's pruner modes, and the MPM-independent list entries would differ
       from the model's.
     - A CTU is released only after its last luma RMD pass, which follows
       every node open of the CTU. A read in the cycle of the release still
       reads the current bank.
     - Every top-level test, bit-exact with pruner modes in the list, and the
       pruner unit tests ``stall`` and ``restart``
     - passes
   * - DR-17
     - high
     - One pruner serves the four tiles in claim order. If a tile held two
       finished CTUs and the pruner started its third, the pruner would wait
       for that tile's bank and every other tile would starve.
     - The fetch claims a pruner slot only together with an MD store half,
       and a tile has two halves, so its third CTU is claimed only after its
       first is released.
     - ``tiles4``, ``dr12_lead`` and ``backpressure`` within the watchdog, and
       the pruner unit test ``stall``
     - passes
   * - DR-18
     - high
     - With chroma of region k overlapping luma of region k + 1, a refill of
       region k's RDO store slot for region k + 2 would give region k's late
       chroma reads the wrong originals.
     - The RDO store keeps two tagged region slots per tile. A slot is
       refilled only after its region is released, and the luma of region
       k + 1 starts RDO only when its own slot is loaded.
     - ``chroma_overlap`` bit-exact, and the fetch's assertion that every RDO
       read hits a live slot
     - passes; the assertion matches slots by z-order index, so it cannot
       tell region k from k + 2 of a two-region CTU
   * - DR-19
     - high
     - With one result port per RDO lane, both lanes can write the quadtree's
       held sets in the same cycle, and one RAM wrapper has one write port.
     - The held sets are split into three RAM groups (small-lane luma,
       large-lane luma, chroma), each written by one lane at a time, with an
       assertion on every group.
     - Default top-level list with assertions on, and the RDO unit test
       ``full_rate``
     - passes
   * - DR-20
     - medium
     - With the fast path, the 4×4 loop adds up to 33 cycles in the 8-bit
       variant (the step tables of microarchitecture sections 3.2, 4.1 and
       6, from the done pulse of an open), seven below the budget of 40. The 4×4
       request still shares the RDO request port. When the large lane runs
       tile B's 32×32 TU and tile C's chroma of a 32×32 CU issues its four
       16×16 requests, two fill the large queue and the third waits at the
       port. Tile A's 4×4 request behind it waits until the large lane takes
       its next TU, up to 64 cycles at one beat per cycle.
     - The RDO datapath has one request port per lane, and the quadtree
       merges the four tiles' requests of each lane on their own. A waiting
       large-lane request holds back only large-lane requests, and the
       quadtree's limit of three large-lane jobs in flight is removed.
     - RDO unit test ``dr20`` holds a 32×32 request at the large-lane port
       behind a full queue and requires a 4×4 request to be taken in its
       first cycle. ``perf_4k_off`` and ``chain_nxn`` print the wait from
       shortlist to RDO request of 4×4 and 8×8 PUs in their ``PERF`` lines.
     - ``dr20`` passes in both variants. The wait at the top level is
       open as DR-25.
   * - DR-21
     - low
     - Every 4×4 TU takes the fast path, so the small lane's transform
       instances receive 8-point strips only, yet their 4-point outputs and
       DST blocks are still built. They are logic that never carries a job.
     - Fixed: no ``dy_rdo_xform`` builds 4-point outputs or a DST, and the
       small lane's engines see a constant size of 8 points. The assertion
       ``a_size_in_range`` checks that no 4-point strip arrives.
     - Cell count of the small lane's ``dy_rdo_xform`` sets before and
       after, with the command of microarchitecture section 8.4 (four
       instances, 291,522 and 198,452 generic cells), and the RDO unit tests
     - closed
   * - DR-22
     - high
     - The neighbor manager pulses ``open_done`` one cycle before it writes
       the reference slots, which is safe only while the scheduler registers
       ``open_done`` before it offers a pass. A scheduler that lets a slot be
       used in the ``open_done`` cycle grants a pass that reads the old set.
       With both changes in one tree, ``chain_random`` seed 64 (992×8, four
       tiles, QP 31) fails the neighbor manager's read-after-write assertion
       in its first 1,000 cycles, and ``chain_fire`` seed 74 and
       ``chain_random`` seed 68 fail it too. With the neighbor change alone
       the three tests pass.
     - Fixed: the scheduler treats a slot as usable only from its registered
       ready bit, which is set in the cycle after ``open_done``, so the first
       pass reads the slot no earlier than the cycle after its write.
     - ``chain_random`` seeds 64 and 68, ``chain_fire`` seed 74
     - closed
   * - DR-23
     - medium
     - A pass that pauses twice lasts 10 cycles. If such a pass issues its
       first beat in the cycle in which a 4×4 PU's first pass is taken, that
       pass issues 9 cycles late, and the loop takes 42 cycles with no other
       4×4 PU and nothing queued in the predictor. With the plan's limit of 8
       cycles the same case takes exactly 40. The documents give no bound on
       the pause, so the 10 cycles of the README are the longest seen in one
       run, not a limit, and DR-11's fix (passes of at most 8 cycles) no
       longer holds.
     - None yet. A bound on the pause, or a larger loop budget, is a design
       change that has not been made.
     - The throughput runs report the longest pass but check no bound. A
       predictor unit test that refuses MD-store words should measure the
       longest pass against the bound once one is set.
     - open, listed in the README's known issues
   * - DR-24
     - medium
     - The scheduler's chain priority acts only ahead of the predictor's
       three-entry context FIFO (sections 3.1 and 6). Tile B's 16×16 node
       offers its six 8-beat RMD passes in the background class while tile A
       runs the only 4×4 loop. Tile B's first pass issues and the next three
       fill the FIFO, so tile A's first 4×4 pass is taken when the second one
       starts and issues after the fourth. The loop takes 64 cycles, or 72
       when the passes pause to 10 cycles. With two of tile B's passes
       queued ahead of it instead of three it takes 56. This holds if the predictor
       accepts a pass whenever its FIFO has room, which section 6 implies
       and no section limits. The measured median loop of 60 (8-bit,
       ``perf_4k_off``) exceeds the step sum by 27 cycles, and only 9 of them
       come before the first pass is taken.
     - None yet. Limiting what the predictor may queue ahead of a chain
       pass is a design change that has not been made.
     - Should be covered by a predictor unit test with 8-beat passes queued
       ahead of a 4×4 pass that limits the cycles from accept to issue, and
       by ``PERF`` lines that split the loop's wait at the first pass taken.
     - open, listed in the README's known issues
   * - DR-25
     - medium
     - The DR-20 case (a 4×4 request held for up to 64 cycles) is not gone at
       the top level. In the 10-bit ``perf_4k_off`` run a 4×4 shortlist waits
       up to 113 cycles for its first RDO request, where the chain timing
       table of section 3.2 gives 1 cycle. With one request port per lane
       the documents name only the bank claim of section 3.3 between the two,
       so the wait is not explained. The 8-bit maximum is 7.
     - None yet, because the documents do not show the cause.
     - ``perf_4k_off`` prints the wait but has no limit for it. ``dr20``
       tests the RDO datapath alone and cannot see waits in the quadtree.
     - open, listed in the README's known issues. On this tree the wait
       reaches 54 cycles (8-bit) and 99 (10-bit) in ``perf_4k_off``, and
       206 and 15 in ``perf_4k_never`` (``make test-tb-long``).
   * - DR-26
     - low
     - The status column of the design review disagrees with the measured
       results. DR-10 says a lone 4×4 takes 56 cycles, while ``dr10``
       requires 12 and 14 and passes. DR-11 says no unsplit J is late, while
       the throughput runs count 216 to 2,392 late nodes per run. DR-20
       gives a loop of about 37 cycles, and microarchitecture section 4.1
       about 39, while the step tables add up to 33, the measured minimum.
     - Set DR-10 to the 12 and 14 cycles, DR-11 to the late counts of the
       README with the status fails, and the estimates of DR-20 and section
       4.1 to the step sum.
     - The README results of ``make test-tb-long`` and ``dr10``
     - closed
   * - DR-27
     - low
     - The test plan predates the six-entry list. Section 6.2 still excludes
       the mode-34 bins as unreachable, and section 9 says mode 34 cannot be
       chosen at the top level. Specification section 3.2 offers mode 34
       (P0 = 2 gives the list 0, 1, 2, 34 and two more), the exclusion list
       no longer holds the rule, and the README counts 140 of 140 luma bins.
       Section 6.3 gives 177 excluded points and 223 of 255 bins, while the
       README gives 126 points and every bin. The RD-cost table of section 2
       differs from the README at every QP (8-bit QP 22: 5.28 % against
       4.78 %). Section 9 also says the unit testbenches do not interleave
       tiles, although ``quad_burst`` does.
     - Refresh sections 2, 6.2, 6.3 and 9 of the test plan from ``make
       coverage`` and ``make test-rdcost`` on this tree.
     - ``make coverage`` fails when an excluded bin is hit, so the exclusion
       list itself is right.
     - closed
   * - DR-28
     - medium
     - The commit register of ``dy_qt_link`` adds one cycle to every 4×4
       loop, so the 8-bit step sum rises from 33 to 34 cycles and the
       10-bit minimum from 34 to 35. Take the DR-23 case with passes held to
       the plan's limit of 8 cycles: another tile's pass issues its first
       beat in the cycle in which a 4×4 PU's first pass is taken, so that
       pass issues 7 cycles late. The loop was exactly 40 cycles and is now
       41 in the 8-bit variant and 42 in the 10-bit variant, with no other
       4×4 PU and nothing queued in the predictor. With the measured
       10-cycle passes it is 43. One pass already running when a 4×4 pass
       arrives is the normal case at 92 % predictor busy, so even a bound of
       8 cycles on the pause no longer closes DR-23, and the loop's margin
       with no competition at all is 6 cycles.
     - None yet. The cycle has to be won back elsewhere on the chain, or
       the pause bound of DR-23 set to 7 cycles. Offering the commit around
       the register would bring back the path that the register removed.
       Either change is a design change that has not been made.
     - The quadtree monitor's ``PERF`` lines give the loop minimum.
       ``perf_4k_two_rows``, ``perf_4k_off`` and ``perf_4k_never`` read 34
       (8-bit) and 35 (10-bit) before the changes of DR-30, and 36 and 37
       after them (``make test-tb-long``).
     - open, listed in the README's known issues
   * - DR-29
     - low
     - The chain timing table of microarchitecture section 3.2 still adds up
       to 33 cycles and says that the medians of its last three steps equal
       the table, while section 10 and the README add one cycle per commit.
       Neither says which step grows. From section 10 (the owner sees the
       port's own handshake) the step from last RDO response to commit
       accepted becomes 2 cycles, so the monitor's medians can no longer
       equal the table. DR-20, DR-23, DR-26 and section 4.1 also give 33 as
       the step sum.
     - Give the commit register its own row in the section 3.2 table (or
       set the step to 2 cycles) and carry the sum of 34 into section 4.1,
       DR-20 and DR-23. DR-26 keeps its figures as the state it closed.
     - ``perf_4k_off`` of ``make test-tb-long``, medians of the loop steps
       against the table
     - closed for section 3.2, which has the commit register's row, and
       section 10, which gives the sums of 34 and 35. In the
       ``perf_4k_off`` runs of this tree the medians of the table's steps
       after the first pass equal it (2 cycles from last response to commit
       accepted), and the loop minimums equal the sums.
   * - DR-30
     - medium
     - The neighbor manager now holds an accepted open in a register before
       its capture, and the predictor registers an accepted pass before its
       reference read, so that no input port of either unit reaches an
       output port. Each adds one cycle to every 4×4 loop, whose step sum
       becomes 36 cycles in the 8-bit variant and 37 in the 10-bit variant,
       and the margin of DR-28 with no competition is gone.
     - None. The two registers close the timing of the open handshake and of
       the reference request. The requirements' throughput is still met.
     - The loop minimums of ``perf_4k_two_rows``, ``perf_4k_off`` and
       ``perf_4k_never`` (``make test-tb-long``) are 36 (8-bit) and 37
       (10-bit), and the cycles per CTU stay below 4,600 with the predictor
       busy above 85 % in every run.
     - open, with DR-28, listed in the README's known issues
