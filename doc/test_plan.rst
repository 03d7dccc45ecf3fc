=========================
Deyang-IMD Test Plan
=========================

1 Verification Environment
==========================

The engine is verified at the top level by a class-based, constrained-random
SystemVerilog testbench run in Verilator, and at unit level by testbenches of
the predictor, the RDO datapath and the mode pruner. Every expected value
comes from the
transaction-level reference model in ``dv/model``, which is written from the
specification, or from checks that derive the value independently of both the
model and the design. No testbench reads the RTL.

The top-level testbench (``dv/tb``) contains the agents and checkers of the
following table.

=====================  =========================================================
Component              Job
=====================  =========================================================
APB agent              programs the descriptor, λ table, weights and
                       thresholds, reads them back, writes START, checks
                       PSLVERR and the interrupt registers
AXI4 read slave        holds the planes and the delta-QP map at the job's bases
                       and strides, answers after 150 cycles with random RVALID
                       gaps, injects SLVERR and DECERR on chosen beats, checks
                       ARID and the outstanding count, and reports reads
                       outside the picture and the map
AXI4-Stream sinks      one per stream, random TREADY at a per-test rate and
                       optional long stalls, split packets by TDEST and check
                       the TUSER and TLAST framing
Scoreboard             compares every beat of both streams per tile with the
                       model and decodes header, CU and region beats field by
                       field on a mismatch
Structural checks      model-independent checks listed in section 1.2
Watchdog               fails a job with no AXI or stream transfer for a set
                       number of cycles (40,000 by default)
=====================  =========================================================

The interfaces carry concurrent assertions on the AXI4 read channel (4 KB
crossing, ARSIZE, ARBURST, ARLEN, alignment, zero ARLOCK to ARQOS, AR
stability, RREADY high outside reset), on both streams (TVALID held until
TREADY, stable payload, no TVALID in reset) and on APB. An assertion failure
counts as a test error, so every test ends with its summary line.

The whole job is randomized once per test, because ``randomize()`` is slow in
Verilator. Stimulus inside a job uses ``$urandom`` seeded from ``+SEED``, and
the simulator starts from random register contents
(``+verilator+rand+reset+2`` on benches built for it, section 10.2). The reset pin starts high and falls 1 ps later,
so every asynchronous reset sees an edge.

Reads outside the picture and the map are answered with 0xA5 bytes and
reported as warnings, because the interface document does not forbid them. A
design that uses such data fails on the stream comparison.

1.1 Test Pictures
-----------------

Pictures come from ``dv/tests/cases``, rendered by ``dv/scripts/gen_cases.sh``
from ffmpeg's lavfi sources (testsrc2, mandelbrot, smptehdbars, a noise filter
over a flat colour, flat colour, flat regions between smptehdbars regions, and
full-scale patterns: a 10-bit half picture, every sample at full scale, and
columns and rows alternating between 0 and full scale) and from ffmpeg's
expression filter (sinusoidal stripes along one angular mode per CTU row,
constant along the mode's direction). Sizes with partial
CTUs are used throughout. Larger pictures and special content (noise,
flat and noisy 8×8 blocks, ramps, saturated checkerboards) are synthesized by
the testbench from the seed.

1.2 Structural Checks
---------------------

The following properties are checked on the received records without the
model. They also hold the model to the interface document, because the
testbench self-test replays the model's own beats through them.

* The header carries the job tag, the tile equal to TDEST, the CTU QP equal to
  ``Clip3(−QpBdOffsetY, 51, picQP + map)``, and the 64×64 split flag.
* CTUs of a tile arrive in raster order inside the tile on both streams.
* Every region with an in-picture sample has one region beat, in z-order.
  The CUs of a CTU cover every in-picture 8×8 block exactly once, no CU leaves
  the picture, and the split flags of the region beats agree with the CU
  sizes, including forced nodes and absent nodes.
* The recon header equals the syntax header, and every recon region header
  repeats the split flags of the syntax region beat.
* The region QpY of every 8×8 block follows the H.265 QP prediction derived
  from the syntax record's cbf flags (specification section 8).
* Reconstructed samples outside the picture are zero.
* Another tile's packet cuts in only at a region beat or region header.
* A CTU of row r + 2 starts on a stream only after every tile's row r has left
  on both streams.

2 Top-Level Tests
=================

Tests are selected with ``+TEST=name`` on one model per variant. The default
list (``dv/tb/tests.list``) runs on both variants under ``make test-tb``. Every
test compares both streams beat by beat with the model and ends with the
checks of the done interrupt, BUSY, IRQ_STATUS and the write-one-to-clear.

The default tests are listed in the following table.

===================  ====================================================================
Test                 Stimulus
===================  ====================================================================
smoke                testsrc2 200×72, one tile, QP 22 to 37
partial              mandelbrot 72×136, partial CTUs at the bottom
noise_qp             noise 136×72 with weights scaled by 50 to 150 %
qpmap                noise 136×72 with a random delta-QP map of −6 to 6
backpressure         75 % TREADY on both streams, 30 % RVALID gaps
tiles2, tiles4       smptehdbars 1032×40 with two and four tiles, 75 % TREADY
saturated            samples at 0 and full scale, 10-bit samples with noise in
                     bits 15:10
regs                 ID, VERSION, reset values, PSLVERR on unmapped addresses and
                     on a configuration write while busy, START while busy
                     ignored with ERROR_STATUS.START_BUSY, write-one-to-clear,
                     every RW register read back after writes of the top bit
                     of each field, all ones and random values, cut to the field
                     widths of interface section 3.2, PIC_QP from −64 to 63
axi_errors           beats of several bursts answered with SLVERR or DECERR,
                     error interrupt, ERROR_STATUS.AXI_RESPONSE, ERROR_ADDR of
                     the first failing burst, output still bit-exact
reset_midway         reset under traffic with the AXI slave and sinks running, an
                     APB access in the first cycle after reset, next job with the
                     next tag
reset_twice          two resets under traffic before the final job
qpmap_reset          reset_midway with a delta-QP map that changes at every CTU
descriptor_errors    every invalid descriptor of specification section 9, each
                     with no traffic, ERROR_STATUS.DESCRIPTOR and the error
                     interrupt, then a valid job
idle_registers       width 6,765 with four tile columns held while idle, then 240
                     random and out-of-range values in the descriptor,
                     threshold, weight and λ registers with idle cycles after
                     each write, START on every descriptor that the model
                     rejects (ERROR_STATUS.DESCRIPTOR, no traffic, BUSY low,
                     DONE clear), then a valid job
stale_beats          read beats of every RID and RRESP, with and without RLAST,
                     while idle after reset and with JOB_TAG written, a reset
                     with four or more bursts outstanding whose beats still
                     arrive, then the next job with stale beats of its tag
                     before START and of other tags, some with SLVERR or
                     DECERR, while it runs (no error may be reported)
back_to_back         five jobs of different sizes, tile counts and QPs, each
                     with its done interrupt
dr*                  design-review cases of section 3
flat_blocks          flatmix 168×72, flat 32×32 regions and flat bars, so many
                     blocks have empty gradient histograms
saturated_full       every sample at 2^BitDepth − 1, 72×40, and in the 10-bit
                     variant noise in bits 15:10
saturated_alternate  columns and rows alternating between 0 and full scale,
                     one and two samples wide, 136×72
nxn_bottom_left      4×4 cells of random level and ramp at QP 12, four tiles, so
                     NxN CUs are chosen and their PUs 1 and 3 predict from
                     substituted bottom-left samples (fails with fewer than 16
                     NxN CUs or no such PU in planar or modes 2 to 9)
edge_modes           straight edges at 45° in both senses and steeper negative
                     angles across tile and picture edges, four tiles (fails
                     unless PUs on those edges choose mode 2, mode 34 and
                     modes 11 to 25)
chroma_overlap       smooth luma under dense chroma texture at QP 22, one tile,
                     eight regions, so chroma of a region runs while luma of the
                     next region is decided (checked through bit-exact output)
chain_nxn            1024×64 of mandelbrot and noise blocks with four tiles,
                     150-cycle latency and 70 % TREADY at QP 3 and 16 (8-bit)
                     or 13, 5 and −12 (10-bit), three seeds (fails unless
                     most 8×8 nodes, and at least 64, choose NxN)
chain_fire           the same content at QP 22 with 16×16 and 8×8 thresholds
                     that fire next to NxN CUs and stream stalls of up to
                     3,000 cycles (fails unless each threshold fires on some
                     but not all nodes and at least 16 CUs choose NxN)
chain_reset          a reset 3,000 to 23,000 cycles into an NxN-heavy job,
                     then a new job
cov_qp_sweep         4096×8 with four tiles and a map that raises the CTU QP by
                     one per CTU from one below the variant's minimum, so every
                     QP, the chroma QP table and both QP clips are used
cov_counters         a job, then JOB_CYCLES within 16 cycles of the testbench's
                     count and PRED_BUSY nonzero and at most JOB_CYCLES, then
                     both near zero 20 cycles into the next job
cov_angles           512×128 with two tiles and a random map, stripes along the
                     direction of one angular mode per 32×32 region, modes 2 to
                     34 in turn (written for the angular bins of 16×16 and 32×32
                     PUs)
modes_vertical       stripe picture of modes 18 to 34, 64×1088 at QP 27 (fails
                     unless every mode of the range is chosen by a 16×16 or
                     32×32 PU)
modes_horizontal     the same for modes 10 to 17, 64×512 at QP 32
modes_positive       the same for modes 2 to 9, 128×512 at QP 7, two CTUs per
                     row because these modes read below the block
===================  ====================================================================

The long list (``make test-tb-long``) holds four-tile pictures over several
CTU rows, random tests on eight seeds, ``chain_random`` on eight seeds (picture
size, tile columns, QP, delta-QP map, thresholds, backpressure, stalls and AXI
latency drawn per seed), the throughput runs and the RD-cost
runs. The throughput runs use a synthesized 3840-wide picture with four
tiles, 150-cycle latency and 25 % TREADY deassertion on both streams.
``perf_4k_two_rows`` is the measurement of the cycle target itself, two CTU
rows (3840×128) averaged over the whole job. ``perf_4k_off`` and
``perf_4k_never`` use 3840×256, with thresholds off and with thresholds on
that never fire. The steady-state window opens when the first CTU row has
left both streams and closes when the last row starts on a stream. At both points the
test reads JOB_CYCLES and PRED_BUSY over APB. It fails when the window takes
more than 4,600 cycles per CTU that left both streams, when the predictor is
busy in less than 85 % of the window's cycles, when a counter reads zero while
BUSY is high, and when JOB_CYCLES disagrees with the testbench's own count. The
cycles per CTU from START to the done interrupt are checked against 4,600 as
well. ``make test-tb-long`` collects these lines, and the design's ``PERF``
lines where they are printed, in ``build/tb/perf_summary_8b.txt`` and
``_10b.txt``.
``rdcost`` runs the testsrc2, mandelbrot, smptehdbars and noise pictures of
section 1.1 at QP 22, 27, 32 and 37 through the design, bit-exact against the
fast model, and prints the summed RD cost of every picture and QP against the
model's exhaustive search (all 35 luma modes, all five chroma modes, every
split, no early termination). It fails when the sum over the four pictures at
one QP is more than 8 % above the exhaustive sum. ``rdcost_model`` measures the
same gap on the model alone and also prints the fast search without the pruner
modes. ``make test-rdcost`` runs both tests in both variants and prints the
tables.

The following table gives the summed RD cost above the exhaustive search,
measured by ``make test-rdcost``. The design column comes from ``rdcost``,
whose streams matched the model on every beat, and the second column from
``rdcost_model``, the same fast search with the pruner modes left out of the
six-entry list.

=====  ==============  ==============  ==============  ==============
QP     8-bit design    8-bit without   10-bit design   10-bit without
=====  ==============  ==============  ==============  ==============
22     4.78 %          5.11 %          3.86 %          5.06 %
27     3.54 %          4.54 %          2.64 %          3.37 %
32     2.48 %          3.95 %          2.57 %          2.89 %
37     3.40 %          4.78 %          2.78 %          4.41 %
=====  ==============  ==============  ==============  ==============

The sums are dominated by the noise picture, whose fast search is within 2 %
of the exhaustive search. Single pictures are further away: smptehdbars by
17.00 % (8-bit) and 8.24 % (10-bit) at QP 22 and by 8.62 % (10-bit) at QP
37, and testsrc2 by 8.86 % (8-bit) at QP 22.

Covergroups (``dv/tb/dy_tb_cov.svh``) are sampled from every syntax record the
scoreboard receives: the luma mode at every PU size and its MPM index, the
chroma mode, its syntax value and block size, the split flag of every unforced
32×32 and 16×16 node, the partition of every 8×8 CU, and every forced node with
the number of its children inside the picture. ``make test-tb-cov`` runs the
default list in both variants, merges the coverage files with
``verilator_coverage`` and prints the empty bins with
``dv/scripts/cov_report.py``.

The self-test list (``make test-tb-selftest``) checks the testbench itself.
``replay_*`` plays the model's beats into the sinks in place of the design and
must pass every check, ``replay_corrupt`` flips one reconstructed sample and
must report exactly that beat, and ``axi_selftest`` drives a burst across a
4 KB boundary, which the slave's assertion must fail on.

3 Design-Review Tests
=====================

The design-review findings are covered by the tests of the following table.

======  ==========================================================================
ID      Test
======  ==========================================================================
DR-01   ``dr01_w104`` and ``dr01_h112`` (widths 40 and 8 above a multiple of 64,
        heights 56 and 112, so forced 32×32 and 16×16 nodes), each also with
        random thresholds (``_th``), and ``dr01_w1064`` with four tiles and
        firing thresholds. Bit-exact against the model within the watchdog.
DR-02   ``perf_4k_off`` and ``perf_4k_never`` report cycles per CTU and
        predictor busy in steady state.
DR-03   ``reset_midway`` and ``reset_twice``. Cut packets are dropped by the
        sinks, stale read data of the earlier job keeps arriving after the
        reset, and the next job must be bit-exact.
DR-04   ``dr04_cross4k`` starts every plane 16 to 112 bytes below a 4 KB
        boundary with strides of odd multiples of 16, so segments cross
        pages at many offsets. The slave's assertion fails on any crossing, shown by
        ``axi_selftest``.
DR-05   ``dr05_reject`` (960 wide, four tiles) expects the error interrupt and
        no traffic, ``dr05_accept`` (1024 wide, four tiles) must run.
DR-06   ``dr06_load`` loads four tiles with flat and noisy blocks at QP 22, so
        4×4 children commit while parents' passes wait. Checked through
        bit-exact output only.
DR-07   ``dr07_fire`` runs four tiles of 16×16 patches (flat, ramp, weak and
        strong noise) at QP 27 with thresholds that fire on part of the nodes
        of every level. The test fails unless every level fires on some but
        not all of its nodes, counted from the model's decisions. Whether a
        child is in flight when its parent resolves is not visible at the
        ports.
DR-08   ``dr08_flat_stall`` streams a flat picture with one noisy 8×8 block
        in about 24, with both streams held off again and again for 1,000
        to 4,000 cycles. It fails unless at least a quarter of the 32×32 and
        16×16 nodes resolve unsplit without a threshold, and unless each
        stream was held off with TVALID high for at least 4,000 cycles.
DR-09   ``dr09_qpy`` alternates the map between 0 and +4 at every CTU on
        content with flat regions, and ``dr09_extremes`` drives the QP clip.
        The region QpY is compared with the model and with the structural
        QP prediction of section 1.2.
DR-10   RDO unit test ``dr10`` (section 4.2).
DR-11   ``perf_4k_off`` and ``perf_4k_never`` count the nodes whose unsplit J
        arrives after the last child's commit, per level and on both RDO
        lanes (``PERF`` lines of the quadtree monitor).
DR-12   ``dr12_lead`` (1032×136, four tiles of four and five CTUs) with the
        tile-lead check of section 1.2.
DR-13   ``reset_twice`` with the tag stepped by one per job.
DR-14   ``dr14_128`` (128×128, one tile) and ``dr14_1000`` (1000 wide, four
        tiles) must be accepted.
DR-20   RDO unit test ``dr20`` (section 4.2). ``perf_4k_off`` and
        ``chain_nxn`` print the wait from shortlist to RDO request in their
        ``PERF`` lines.
DR-22   ``chain_random`` seeds 64 and 68 (long list) and ``chain_fire`` seed
        74 trip the neighbor manager's read-after-write assertion if a pass
        reads a reference slot in the cycle of its write.
======  ==========================================================================

4 Unit Testbenches
==================

4.1 Predictor
-------------

``dv/unit/pred`` drives ``dy_pred`` with passes, answers reference requests one
cycle later and MD-store requests two cycles after the accept, and compares the
shortlist and every ``pred_wr`` beat with the model's prediction, SATD, cost and
shortlist functions. Every luma mode is forced into the candidate list at
every PU size (4 to 32), and every mode is run as a chroma pass at 4, 8 and
16. ``modes`` issues passes back to back, ``serial`` waits for each pass to
finish, and ``stall`` also drops MD-store ready to 40 %. ``quad_stream``
sends the RMD passes of one 4×4 PU in every tile back to back with the MD
store always ready. The predictor must accept a pass and send one write in
every cycle of the stream, and both must span as many cycles as there are
passes. ``mixed_stream`` sends the RMD passes of one PU of each size, each in
its own tile, back to back with the MD store always ready, and requires the
predictor to be busy in every cycle from the first beat to the last.

The testbench assumes the following protocol, taken from the package and the
microarchitecture document: reference slot equals the PU level for luma and 4
or 5 for chroma, a 32×32 candidate takes four strip passes, a 4×4 pass covers
list entries ``cand`` and ``cand + 1`` and writes them in one beat (``cand``
in lanes 0 to 15, ``cand + 1`` in lanes 16 to 31 when the pair flag is set,
zeros otherwise), and beat ``b`` of a larger block holds raster samples 32b to
32b + 31.

4.2 RDO Datapath
----------------

``dv/unit/rdo`` drives ``dy_rdo`` with predictions and requests, answers the
two original-store ports two cycles after each request, and compares SSE,
bits, J, cbf, every reconstructed sample and every level with the model's
``code_block``. ``sweep`` runs every TU size (luma 4 to 32, chroma 4 to 16) at
every QP′ of the variant (0 to 51, or 0 to 63 in the 10-bit variant) with up to
seven requests in flight, ``sweep_serial`` does the same one request at a time,
and ``sweep_heavy`` uses maximum weights to drive the bit saturation. A
prediction slot is written again only after every request of the same lane
that uses it has answered, because the large-TU lane keeps one prediction per
slot for all tiles and planes.

``dr10`` measures a 4×4 request alone and again right behind a 32×32 request
of another tile. The 4×4 behind the 32×32 must return within 8 cycles of its
latency alone.

``dr20`` sends luma 32×32 TUs of four tiles to the large-lane port until
one is held there, then a 4×4 request to the small-lane port. The 4×4 must be
taken in its first cycle, beside the held request, and must still meet its
latency alone.

Every 4×4 TU takes the one-beat fast path. ``dr10`` requires its data beat
12 cycles and its response 14 cycles after the request. The fast path
registers its inputs and its response for timing at 575 MHz, and the limits
follow from that. The budget the block is held to is the 4×4 loop of 40
cycles, which ``make test-tb-long`` reports. ``quad_burst`` sends
40 luma and chroma 4×4 TUs of every tile back to back and requires 40 beats
on 40 consecutive cycles. ``small_mix`` interleaves 4×4 and 8×8 TUs in the
small lane, both back to back and spaced out, and ``reset_mid`` resets the
datapath with 4 to 10 TUs in flight and sends new requests from the first
cycle after the reset.

``full_rate`` writes the predictions of 32 luma 8×8 TUs and two luma 32×32
TUs ahead and then sends the requests back to back, so both lanes run at
once. Each lane must deliver its 128 beats on 128 consecutive cycles on its
own port, with every beat on the port of its lane. ``behind`` queues a 16×16
and a chroma 8×8 behind a 32×32 and a chroma 8×8 behind a 16×16 in the
large-TU lane, so the lane starts a smaller TU right after the last beat of
a larger one.

Luma 4×4 predictions are always written as pairs of list entries 2k and
2k + 1 in one beat, as the predictor sends them. ``quad_pair`` writes one
such beat for each tile on consecutive cycles and then requests both entries
of every pair at different places, so each half of the word is read back
through a full RDO result.


4.3 Mode Pruner
---------------

``dv/unit/pruner`` drives ``dy_pruner`` as the fetch and the neighbor manager
do. It claims CTUs round-robin over the tiles, writes every in-picture luma
word of the oldest claim (in raster or random order, with gaps) and pulses
``filled_i`` with the last word or up to three cycles later. Per tile it waits
for ``ctu_ready_o``, reads the modes at every 4×4 position of the CTU in random
order, and pulses ``ctu_done_i`` with the last read or after a random wait.
Every answer is compared two cycles after its request with the model's
``dy_model_pruner`` over the whole picture, valid bits always and modes where
valid, and the answer must hold until the next one. The testbench also fails
when ``ctu_ready_o`` rises for a tile with no claimed CTU or falls without a
done pulse.

The tests are listed in the following table.

==========  ===================================================================
Test        Stimulus
==========  ===================================================================
cases       every picture of section 1.1, one to four tiles, light gaps
directed    one pattern per 32×32 region: edges, both diagonals, flat and
            full-scale regions, alternating columns, rows and checkerboards,
            ramps against every angle step, with partial regions
random      six jobs of random size, content, tile count and gaps
stall       slow consumers, so both banks of every tile stay full and claims
            wait, then writes with 60 % gaps
restart     ``start_i`` with CTUs still held, ``ctu_ready_o`` must clear, then
            a whole job
reset       reset under traffic, ``ctu_ready_o`` low after it, then a whole job
==========  ===================================================================

The protocol is taken from the port table and section 2.4 of the
microarchitecture document. ``make test-unit`` builds and runs them in both
variants.

4.4 Floating-Point Reference
----------------------------

``dv/unit/rdo/dct_bound.py`` computes the specification's forward transforms
in numpy from the H.265 matrices and checks them, and their round trip through
the H.265 inverse transform, against SciPy's orthonormal DCT-II
(``scipy.fft.dct``, ``norm='ortho'``). SciPy has no DST-VII, so the luma 4×4
DST is held against the orthonormal DST-VII matrix written in numpy. Inputs are
full-scale constant, checkerboard and stripe residuals, and random residuals of
full and small amplitude, for both bit depths.

4.5 Register Header
-------------------

``make check-regs-header`` (part of ``make test``) runs
``sw/check_regs_header.py``, which compares ``sw/dy_imd_regs.h`` with the
register map of the interface document (section 3.2) and with the address
constants of ``dy_regs``. Every offset, indexed offset and field mask must
agree, a field named in the table must have a mask and shift of the same
name at the same bits, and the ID and VERSION values and the 52 λ entries
must match. The check also fails when it cannot read a row or field of the
table or a define of the header.

5 Transform Bound
=================

5.1 Scaling
-----------

With ``N = 2^n``, ``B`` the bit depth and ``C`` the orthonormal matrix, the
integer matrix is ``T = αC + Δ`` with ``α = 2^(6 + n/2)``. The forward
transform of the specification is ``Y = T r Tᵀ / 2^(s1 + s2)`` plus rounding,
with ``s1 + s2 = 2n + B − 3``, so it approximates ``g · C r Cᵀ`` with the gain
``g = α² / 2^(s1 + s2) = 2^(15 − B − n)``. The inverse transform divides by
``2^(7 + 20 − B)``, and ``α⁴ = 2^(s1 + s2 + 27 − B)``, so the round trip has
unit gain.

5.2 Forward Bound
-----------------

For a residual with ``|r| ≤ R = 2^B − 1``, each element of ``A r Bᵀ`` is at
most ``R`` times the 1-norms of the matching rows of ``A`` and ``B``. Let
``d₁``, ``t₁`` and ``c₁`` be the largest row 1-norms of ``Δ``, ``T`` and ``C``.
The error against ``g · C r Cᵀ`` has three parts: the matrix error
``(Δ r Tᵀ + αC r Δᵀ) / 2^(s1 + s2)``, the first-stage rounding (at most 1/2 per
element) carried through the second stage, and the second-stage rounding::

   E_fwd = R d₁ (t₁ + α c₁) / 2^(s1 + s2) + t₁ / 2^(s2 + 1) + 1/2

The 16-bit clip of the coefficients cannot occur for these inputs, because
``t₁² R < 2^15 · 2^(s1 + s2)`` for every size and bit depth, which the script
checks. The H.265 matrices deviate from ``αC`` by up to about 1.4 per entry,
so this bound is of the order of 100 at 4×4 DST and 1,000 at DCT sizes. It
catches a wrong shift, sign or row but not a single entry off by one. Bit
exactness is held by the unit and top-level tests against the model.

5.3 Round-Trip Bound
--------------------

Write the coefficients as ``Y = T r Tᵀ / 2^(s1 + s2) + e`` with
``|e| ≤ ρ = t₁ / 2^(s2 + 1) + 1/2``. The inverse gives
``M r M + Tᵀ e T / 2^(27 − B)`` plus its own rounding, with
``M = TᵀT / α² = I + G``. With ``g₁`` the largest row 1-norm of ``G`` and
``τ₁`` the largest column 1-norm of ``T``::

   E_rt = R (2 g₁ + g₁²) + ρ τ₁² / 2^(27 − B) + τ₁ / 2^(21 − B) + 1/2

The bound assumes that the 16-bit clip between the inverse stages is not hit,
and the script fails on any input that hits it.

5.4 Results
-----------

The table gives the largest error seen against the bound, measured by
``make test-dct`` (seed 1, 200 random blocks of each kind).

=============  ===============  ===============  ===============  ===============
Transform      Forward, 8-bit   Round trip,      Forward, 10-bit  Round trip,
                                8-bit                             10-bit
=============  ===============  ===============  ===============  ===============
DST 4          77.4 ≤ 114.4     1 ≤ 2.0          78.9 ≤ 114.7     6 ≤ 6.6
DCT 4          763.0 ≤ 1012.6   0 ≤ 1.1          673.5 ≤ 1015.6   2 ≤ 2.8
DCT 8          304.3 ≤ 1012.6   2 ≤ 3.2          317.1 ≤ 1015.6   9 ≤ 11.4
DCT 16         158.0 ≤ 1012.6   6 ≤ 9.5          158.5 ≤ 1015.6   24 ≤ 36.8
DCT 32         147.0 ≤ 1012.6   8 ≤ 18.5         147.7 ≤ 1015.6   32 ≤ 72.6
=============  ===============  ===============  ===============  ===============

6 Coverage
==========

6.1 Measurement
---------------

``make coverage`` measures line and branch coverage of the RTL and the
covergroups of section 2 over the default top-level list and the unit tests
of section 4, in both variants. The testbenches are built with Verilator's
``--coverage-line`` by default (``TB_COVERAGE=1``), and every test run writes
its own coverage file, so the target reads the files left by the test targets
and runs no test twice. A test that stops on an error writes no coverage
file. When it failed as a listed known issue, ``run_tests.sh`` leaves a
marker beside its log and the merge names the test and leaves it out.
Any other missing file fails the target. ``dv/tb/coverage.vlt`` turns the points off in the
testbench, the model and the simulator's library, so only ``rtl/`` is
measured.

Verilator counts two kinds of point. A line point is a block of statements,
such as a process body, the body of an ``if`` arm or a case item. A branch
point is one arm of an ``if`` or one arm of a ``?:`` operator. The points of one
source position are summed over instances, parameter sets, variants and
benches, so a line counts once however often it is instantiated. The figures
per unit (``rtl/<unit>``) and in total are those that ``verilator_coverage``
prints for the merged and filtered file. The uncovered points and the sources
annotated by ``verilator_coverage --annotate`` are written to
``build/coverage``.

The target is 90 % of the line points and 90 % of the branch points of the
whole RTL, with every covergroup bin hit or excluded. A figure below its target
fails ``make coverage`` unless ``dv/tb/coverage_issues.list`` names it with a
reason, and a listed shortfall is printed as known. The target also fails
when a test of the lists left no coverage file newer than its binary, when an
exclusion matches no point, and when a point or bin that an exclusion claims
unreachable was hit.

6.2 Exclusions
--------------

Exclusions are kept in ``dv/tb/coverage_exclusions.list``, one rule and its
reason per line. The following table lists the rules by kind. ``make
coverage`` prints the points that each rule removed, and section 6.3 gives
the excluded points per unit.

=========================================  =====  ===============================================
Rule                                       Rules  Reason
=========================================  =====  ===============================================
Code between ```ifndef SYNTHESIS`` and     1      assertions and their helper logic, which are
its ```endif``                                    not synthesized
Functions in ``dy_qt_store`` and the RDO   23     called only for parameters, localparams and
transform units                                   generate conditions, so evaluated at
                                                  elaboration
``default`` arm of the state machines of   4      every declared state has its own arm
``dy_qt_chroma``, ``dy_qt_pu``,
``dy_qt_walk`` and ``dy_regs``
``else`` of ``check_done`` in ``dy_regs``  1      START lands at least three cycles after a
                                                  configuration write, asserted by
                                                  ``a_settled_at_check``
Upper clip of the λ index in               1      the CTU QP is already clipped to 51
``dy_qt_tile``                                    (specification section 8)
=========================================  =====  ===============================================

6.3 Results
-----------

The following table gives the line and branch figures measured by the merge
and report steps of ``make coverage`` in ``.ci/run`` on this tree, over the
default list and the unit tests of both variants.

================  ===================  ===================  ========
Unit              Line points          Branch points        Excluded
================  ===================  ===================  ========
common                   6/6 100.00 %       22/22 100.00 %         0
fetch                121/121 100.00 %     120/120 100.00 %         9
neighbor             112/112 100.00 %     164/164 100.00 %         5
packer                 87/87 100.00 %     112/112 100.00 %         4
pred                 173/173 100.00 %     209/210  99.52 %        11
pruner               114/114 100.00 %     148/148 100.00 %         0
quadtree             276/276 100.00 %     340/341  99.71 %        15
rdo                  244/250  97.60 %     224/230  97.39 %        88
regs                   93/93 100.00 %       49/49 100.00 %         2
sched                  42/42 100.00 %       32/32 100.00 %         0
top                      1/1 100.00 %         0/0 100.00 %         0
total              1269/1275  99.53 %   1420/1428  99.44 %       134
================  ===================  ===================  ========

Every one of the 261 covergroup bins is hit over the default list of both
variants. The points left uncovered are named in section 9.

6.4 Cost and Tool Limits
------------------------

Coverage makes the testbench slower to build and to run. The following table
gives the user CPU time of three tests of the 8-bit variant, built with and
without ``--coverage-line`` on a loaded machine.

===========  ==================  ===============  ========
Test         Without coverage    With coverage    Slower
===========  ==================  ===============  ========
smoke        9.7 s               13.6 s           40 %
tiles4       7.0 s               11.3 s           60 %
dr07_fire    26.0 s              33.7 s           30 %
===========  ==================  ===============  ========

The 8-bit testbench with coverage took 31 minutes to build (23 minutes of
CPU time) from an empty compiler cache, against 7 minutes (8 minutes of CPU
time) without coverage with part of its objects in the cache, both on the
same loaded machine. One coverage build and one run of the lists still cost
less than a second build and a second run, so the default build is the
coverage build. ``make TB_COVERAGE=`` builds the testbenches without line and
branch points, and ``make coverage`` then fails for lack of them.

Verilator 5.052 leaves the count of a branch at zero when the branch ends in
a ``return`` statement, though the branch runs. A two-function example that
writes the same branches once with ``return`` and once with assignments shows
it. The exclusion list has no rule for such branches, so a branch of
``rtl/`` that ended in a ``return`` would be reported as uncovered.
Covergroup bin counters are registered by address, so the coverage group
object must live until the end of the simulation. The testbench's
environment does.

7 Formal Proofs
===============

``make formal`` runs the SymbiYosys harnesses of ``dv/formal``. Every prove
task holds for all depths, and a task that ends undecided fails the target.
The whole target takes about 23 CPU seconds (21.3 s user and 1.8 s system,
measured with ``/usr/bin/time make formal``). The tasks are listed in the
following table.

======================  ==================================================  ==========================
Task                    Design and property                                 Engine
======================  ==================================================  ==========================
``dy_sched`` prove      ``dy_sched`` with four tiles of two requesters      ``abc pdr``
                        each: a pass starts only from a captured reference
                        slot
``dy_sched`` cover      a pass starts under the assumptions                 ``smtbmc``, depth 8
``dy_commit`` walk      ``dy_qt_walk`` of one tile: a capture reads only    k-induction, depth 3
                        committed blocks
``dy_commit`` pass      ``dy_qt_walk`` and ``dy_sched``: no pass of a PU    k-induction, depth 3
                        starts before every block its reference set reads
                        is committed
``dy_commit`` cover     passes and captures that read the watched block     ``smtbmc``, depth 24
======================  ==================================================  ==========================

7.1 Commit Proof
----------------

The ``dy_commit`` harness contains the real luma walk of tile 0 and the real
scheduler, with the walk's pass channels as the scheduler's requesters 0 to 3
and the other tiles idle. The PU engines are replaced by
``dy_qt_pu_abstract``, whose outputs are free except for the engine contract
of section 7.2, and the walk's cost registers are cut, so every cost and
every threshold decision is possible. The neighbor manager is modelled at its
ports: an open is answered by ``open_done`` in the next cycle, and a commit is
in the working buffers from the cycle after it is accepted.

The harness walks one CTU at the picture origin whose width and height are
free multiples of 8 up to 64, with its present regions started in z-order.
Because the walk sees the picture only through the distance from the CTU
corner to the picture edge, this CTU stands for every CTU position. A 4×4
luma block of the CTU, chosen freely and held, stands for every block. A PU
reads a block when the block lies in the PU's left column or top row of 2N
samples or at its corner, inside the CTU and the picture, and ahead of the PU
in z-scan order. Blocks of earlier CTUs come from the line buffers and are
outside this proof.

The properties of the harness are listed in the following table.

===================  ============================================================
Property             Statement
===================  ============================================================
``p_open_reads``     at a luma open, every block the opened PU reads is committed
``p_pass_reads``     at the start of a luma pass, every block its PU reads is
                     committed
``p_pass_slot``      a luma pass starts from the slot captured for its own PU
``p_pass_written``   a luma pass starts no earlier than two cycles after the
                     ``open_done`` of its slot, once the slot is written
``p_open_commit``    the walk never offers an open and a commit together
===================  ============================================================

The induction is closed by invariants on the walk's registers (``f_*``: the
committed z-scan prefix up to the walk's position and the nesting of its
node stack) and on the scheduler and engines (``h_*`` and the slot and engine
assertions that follow them). They are proved with the properties.

7.2 Assumptions and Their Checks
--------------------------------

Every assumption of the commit harness is asserted on the real units in the
top-level testbench by ``dv/tb/dy_tb_formal_bind.sv``, which is bound into
``dy_imd_top`` for all four tiles and every engine. The following table pairs
them.

==================================================  ==========================================
Assumption of the harness                           Simulation assertion
==================================================  ==========================================
``open_done`` follows its open by exactly one       ``a_nbr_done_next``, ``a_walk_done_next``
cycle
no open is accepted with a commit of its own tile   ``a_nbr_open_commit``
in the same cycle
the luma slots of a capture are written in the      ``a_nbr_write_next``
cycle after its ``open_done``
the walk's opens and commits reach the neighbor     ``a_walk_open_direct``,
manager in the same cycle with the same level and   ``a_walk_open_fields``,
position                                            ``a_walk_commit_direct``,
                                                    ``a_walk_commit_fields``
the walk's pass channels and grants are the         ``a_walk_requesters``
scheduler's requesters 0 to 3 of the tile
regions start in z-order from the first, and only   ``a_walk_region_order``,
present ones                                        ``a_walk_region_skip``
picture size and CTU position hold while the walk   ``a_walk_settings``, ``a_walk_dims``
is busy, and the sides are multiples of 8
an engine offers passes only from its start to its  ``a_pu_pass_active``
done or abort
an engine's passes carry its tile, level, luma      ``a_pu_pass_fields``
plane and the position given at its start
done only while busy or in the cycle after a done,  ``a_pu_done_active``,
never with an abort, and idle only when not busy    ``a_pu_idle_inactive``
no open reopens the slot of a pass that waits in    ``a_no_reopen_under_pass`` in ``dy_sched``
the scheduler's output register
==================================================  ==========================================

The properties of section 7.1 run in the same bind file as
``a_open_reads_committed``, ``a_pass_reads_committed``, ``a_pass_own_slot``,
``a_pass_after_write`` and ``a_walk_open_commit``, on every tile with one bit
per 4×4 block, cleared at the tile's CTU start. ``a_open_prefix_committed``
checks the walk invariant that closes the induction: at a luma open, every
in-picture block ahead of it in z-scan order is committed. The bind file is
part of the top-level testbench (``dv/tb/tb.f``), so every top-level test of
both variants runs these assertions.

7.3 Deliberate Test Bugs
------------------------

Two one-line faults were applied by hand to copies of the RTL to check that
the commit proof fails on them. They are deliberate test bugs, not part of
the design or of ``make mutants``, and they are listed in the following
table with the run that was made.

==============  ============================================  ===================================
Unit            Fault                                         Result
==============  ============================================  ===================================
``dy_qt_walk``  the next 4×4 opens once its copy is out,      walk task undecided at depth 3;
                without waiting for the commit                a BMC run of the walk task with
                                                              the ``f_*`` invariants removed
                                                              fails ``p_open_reads`` at step 6
``dy_sched``    a slot is usable from its ``open_done``       a BMC run of the pass task fails
                cycle (the fault of DR-22)                    ``p_pass_written`` at step 4
==============  ============================================  ===================================

The ``dy_sched`` harness passes with the second fault, because the slot's
ready bit is set by the time that pass starts.

7.4 Limits
----------

The commit proof does not cover chroma opens, commits and passes, tiles other
than tile 0, neighbors from earlier CTUs, or a job start after reset. The
four-tile arbitration is proved only at slot level by the ``dy_sched``
harness. The proof shows that the blocks were committed, not that the
captured samples equal them, which the bit-exact comparison of section 2
checks. The invariants name registers of ``dy_qt_walk`` and ``dy_sched``, so
a change to those registers stops the proof from building until the harness
follows it.

8 Known Issues
==============

A test that fails on the current design stays in its list and is named in
``dv/tb/known_issues.list`` with its bench, test, seed, signature and
reason. ``run_tests.sh`` counts a failure as known only when all of the
following hold:

* the bench, test and test seed match an entry;
* the test ended on its own failed verdict (``TEST <name> FAILED`` and the
  closing ``$fatal``);
* the log holds at least one error line, and every error line holds the
  signature of a matching entry.

The error lines are those with ``ERROR``, ``%Error``, ``%Fatal``,
``Assertion failed`` or ``TEST FAILED`` and the runner's own wall-clock
line, less the test's closing verdict. A crash, the wall-clock limit and the
cycle watchdog (``+MAX_CYCLES``) therefore always fail the run, and so does a
new failure in the same test. An entry leaves the list when its test passes.

9 Not Yet Covered
=================

The following checks are not in place yet:

* Six line and eight branch points of the RTL are reached by no test of the
  default list: the retire of an RMD shortlist in the cycle in which a 4×4
  shortlist is done (``dy_pred_short``), a commit branch of ``dy_qt_walk``,
  and the lines and branches of constant functions of ``dy_rdo_fast`` and
  ``dy_rdo_xform``, which run at elaboration only.
  ``make coverage`` lists them in ``build/coverage/uncovered.txt``.
* A child in flight when its parent resolves (DR-07), and chroma of one
  region overlapping luma of the next, are not visible at the ports.
  ``dr07_fire`` and ``chroma_overlap`` make them likely and check the output.
* DR-08 is checked only through bit-exact output and the copy-count
  assertion of the RTL. DR-06 is checked at the top level through bit-exact
  output and the scheduler's assertion that no pass precedes its open, and
  is proved only for the luma walk of one tile (section 7.4).
* No test bounds the longest predictor pass (DR-23) or the wait from a 4×4
  shortlist to its RDO request (DR-25). The throughput runs print both and
  check neither, because the documents set no limit for them. No predictor
  unit test queues 8-beat passes ahead of a 4×4 pass (DR-24).
* The scoreboard errors of a job that a reset cuts are not counted toward
  the test's verdict. The errors of every finished job are.
* A reset released close to a clock edge (DR-15) is not simulated. Every
  top-level test runs through the reset synchronizer, and the recovery and
  removal timing of the synchronized reset across the whole design is not
  checked by the whole-design timing (``make sta-top``), because the link
  leaves out the synchronized reset net, which only a layout of the whole
  design would time.

10 Continuous Integration
=========================

10.1 Stages
-----------

``.ci/run`` installs the packages it needs and then runs the stages of the
following table. The whole run must finish within 30 minutes on an 8-core
machine and use at most 8,000 CPU seconds, measured on a clean clone with an
empty home folder. Each stage runs under ``/usr/bin/time`` and a time-out of the
time left before the 7,200 s limit of a CI run (``CI_LIMIT``). A stage that
cannot start with its minimum time left, or that the time-out cuts, fails the
run. No stage is skipped for lack of time. The closing lines give the wall
time and CPU seconds (user plus system) of every stage and of the whole run,
with the machine's core count, and the last line is the total of
``N passed, N failed`` over every test list, with each failed stage counted
as one failure.

The stages are listed in the following table.

========  ==========================================  ===================================
Stage     Command                                     Runs beside
========  ==========================================  ===================================
setup     Debian packages and a private Python        nothing
          environment with NumPy and SciPy
checks    ``make lint elab formal``                   test
test      ``make test coverage``                      checks
mutants   ``make mutants`` with the waived row's      nothing, after test
          tests left out (section 10.3)
========  ==========================================  ===================================

Every testbench is built once, with line coverage, and the test lists and
``make coverage`` use that build. The generated C++ of every bench goes into
the compiler cache under ``build/ccache``, so a mutant copy recompiles only
the compiler inputs that its line changes. Each compile first loads a
precompiled header of over 100 MB, which costs about 1.2 CPU seconds, so
Verilator joins the files of a top-level bench into 16 inputs of about equal
size for each path (``TB_GROUPS``), and a file larger than that share stays
on its own. Verilator does not join the files of the predictor and RDO unit
benches. The fast-path C++ is compiled at ``-O1``
(``TB_OPT_FAST``) rather than Verilator's default ``-Os``. The 8-bit
testbench took 2,201 CPU seconds to build at ``-Os`` from an empty cache, and
one of its 3 MB evaluation files took 11.5 s at ``-O1`` and more than 185 s
at ``-Os``, both measured on the loaded shared machine. The same file takes
169 CPU seconds at ``-O2`` against 18 s at ``-O1``. When make builds more
than one bench, every bench waits for a one-module bench with the same flags
(``make tb-runtime``), which stores the Verilator runtime objects in the
compiler cache, so that benches built side by side do not each compile them. The model's self-check runs once, in the
run of ``make model-hevc`` that also writes the streams for ffmpeg, and
``make model-selftest`` runs it alone.

10.2 Random Initial State
-------------------------

Every bench is built with ``--x-assign unique --x-initial unique``, and every
test runs with ``+verilator+rand+reset+2``, so every flop and memory without
a reset starts from a random value, and every explicit X assignment takes a
random value. The random source is seeded by ``+verilator+seed``, which is the
test seed unless the list line names another one with ``init:N``. Records must
stay bit-exact against the model from every initial state.

``make test`` runs the reset tests (``reset_midway``, ``reset_twice``,
``qpmap_reset`` and ``stale_beats``) and two pictures (``smoke`` and
``partial``) from three initial states each, the test seed and the seeds 1,000
and 2,000 above it, in both variants. ``make test-tb-long`` runs every other
test of the default list from the two further initial states, 1,000 and 2,000
above its seed, so that with ``make test`` every default test runs from three.

10.3 Mutant Runs
----------------

Copies of their own are built with the flags of the product's own benches,
so the compiler cache filled by the test stage serves every file that a
mutated line leaves unchanged. A row whose fault is a choice between two expressions
(an assignment, a condition or a parenthesized term) is not given a copy of
its own. ``dv/mutants/switch.py`` puts it in one shared copy behind its own
switch (``+MUTANT=N``, off by default), and each bench of that copy is
verilated and compiled once for all such rows. Each shared bench must pass
the first test that its rows run with every switch off, or its rows fail.
A row whose line declares a constant or a loop bound, or sets a parameter
of an instance, gets its own copy, and so does a row that is alone on its
first bench. A copy whose line declares a constant or sets a parameter, and
the shared copy, whose switch package changes the model's header in the same
way, miss the cache on every file. They are built without line coverage,
which only counts and is never read from a mutant run, and with their C++
joined into a few compiler inputs (``TB_GROUPS``, 4 and 16), because each
compile first loads a precompiled header of over 100 MB. The model code of a
copy whose line declares a constant or sets a parameter is also compiled
without optimization. The details are in ``dv/mutants/README.rst``.

A proved row runs its eqy proof in CI unless ``dv/mutants/equiv/proved.list``
holds a passing result of the same proof with the same digest of its inputs,
which are the proof file, the table row and every design file that the proof
reads. When that digest differs, the gold and gate netlists are read and a
second digest, of the proof file and both netlists without source locations,
is compared with the recorded one. A proof runs again in CI only when the
compared netlists or the proof file have changed.

10.4 Checks Outside CI
----------------------

The following checks were part of CI before its cost was cut and are now run
by another make target. No other check left CI.

=============================  =============================================  ==========================
Check                          Reason                                         Make target
=============================  =============================================  ==========================
Tests of the waived row M19    A waived survivor does not fail the run        ``make mutants``
                               whether it is killed or survives, so its run
                               checks nothing in CI. Its four RDO unit tests
                               ran to the end every time.
Proofs of proved rows whose    A proof of identical inputs or identical       ``make mutants-equiv``
inputs or compared netlists    compared netlists has the same result, so its
are unchanged                  rerun adds nothing.
=============================  =============================================  ==========================

``make test-tb-long``, ``make test-rdcost``, ``make size-<module>`` and the
synthesis targets were never part of CI.

10.5 Cost of the Pieces
-----------------------

The following table gives the CPU seconds (user plus system) of the pieces
of a CI run that were measured alone with ``/usr/bin/time``, on the shared
8-core machine under a load average of about 24, with two compile threads
and an empty compiler cache unless a row says otherwise.

==========================================  ==========  ==========================================
Piece                                       CPU s       Make target or command
==========================================  ==========  ==========================================
Verilator lint, 8-bit / 10-bit              90 / 91     ``make lint-verilator-8b``, ``-10b``
slang lint, 8-bit / 10-bit                  10 / 13     ``make lint-slang-8b``, ``-10b``
Yosys elaboration, 8-bit                    246         ``make elab-8b``
8-bit top-level bench, one compiler input   995         ``make tb-build-8b TB_GROUPS=0``
per file, runtime objects included
(verilation 116 of it)
8-bit top-level bench, 16 inputs and the    672         ``make tb-build-8b``
runtime bench
Predictor unit bench, runtime cached        132         ``make unit-build-pred-8b``
RDO unit bench, runtime cached, one         449         ``make unit-build-rdo-8b TB_JOBS=1``
compile thread (verilation 74 of it)
Model self-check bench                      77          ``make model-selftest-build``
Runtime objects of one bench                34          compiled without the cache
Top-level tests, 8-bit (coverage build)     14 to 45    ``smoke``, ``tiles4``, ``reset_midway``,
                                                        ``chain_nxn 73``, ``dr07_fire``
Predictor unit list, 8-bit                  19          ``dv/unit/pred/tests.list``
Proofs of M33, both variants, with the      584         ``EQUIV_RECORD=1 dv/mutants/equiv.sh M33``
netlist reads
Proofs of M30, both lanes and variants,     461         ``EQUIV_RECORD=1 dv/mutants/equiv.sh M30``
with the netlist reads
Rows M38 to M42 searched together, three    533         ``make mutants-search`` with ``MUTANT_IDS``
at a time, one compile thread, product                  of the five rows, ``MUTANT_JOBS=3`` and
benches built and cached, M42 also trying               ``MUTANT_BUILD_JOBS=1``
its first search test
Row M38 alone, its copy's C++ cached        122         ``make mutants MUTANT_IDS=M38``
Row M39 alone, its copy's C++ cached        137         ``make mutants MUTANT_IDS=M39``
Row M40 alone, its copy's C++ cached        14          ``make mutants MUTANT_IDS=M40``
Row M41 alone, its copy's C++ cached        93          ``make mutants MUTANT_IDS=M41``
Row M42 alone, its copy's C++ cached        96          ``make mutants MUTANT_IDS=M42``
Rows M16 and M41 in the shared copy, its    169         ``make mutants MUTANT_IDS="M16 M41"``
RDO unit bench built without a compiler                 with ``MUTANT_JOBS=2``
cache
==========================================  ==========  ==========================================

The rows M38 to M42 were run on the re-timed RTL, each in a copy of its own.
Their lone runs came after the search, whose copies had left the mutated
files in the compiler cache, so those figures hold the verilation and the
test but no compile. In ``make mutants`` a row that shares its bench with
another switched row runs in the shared copy instead, where it adds its test
and its file's share of the shared build, which was not measured. M16 is
such a row on the RDO unit bench, and its test ``behind 6`` stops within a
second on the mutated bench.
