==============================
Deyang-IMD Specification
==============================

1 Design
========

Deyang-IMD decides and reconstructs 64×64 CTUs of a 4:2:0 picture in HEVC
intra mode. For each CTU it chooses the CU quadtree (32×32 down to 8×8 with the
8×8 NxN partition), one luma mode per PU, one chroma mode per CU, and produces
the quantized coefficients and the reconstruction that an H.265 decoder will
produce from them. This document fixes every computation that decides
something, to the bit, so that the reference model and the RTL make the same
decisions. Port behaviour, registers and record formats are in the interface
document.

Reconstruction is bit-exact to H.265 for a stream written with the settings of
table 1.

Table 1 lists the stream settings the decisions assume.

================================================  =============================
Setting                                           Value
================================================  =============================
CTB size, minimum CB size                         64, 8
Transform sizes                                   4 to 32
max_transform_hierarchy_depth_intra               0
strong_intra_smoothing_enabled_flag               1
scaling lists, transform skip, sign hiding        off
PCM, transquant bypass, constrained intra         off
cu_qp_delta_enabled_flag, diff_cu_qp_delta_depth  1, 0
pps and slice chroma QP offsets                   0
tiles                                             uniform spacing, one row
slices                                            one per picture, QP = picture QP
================================================  =============================

Two variants are built. Table 2 gives what differs.

==========================  =============  ==============
Field                       8-bit variant  10-bit variant
==========================  =============  ==============
BitDepth                    8              10
RDO candidates per PU (R)   1              2
QP range                    0 to 51        −12 to 51
QpBdOffsetY, QpBdOffsetC    0              12
==========================  =============  ==============

2 Processing Order
==================

2.1 Tiles and CTUs
------------------

PicWidthInCtbs and PicHeightInCtbs are the picture size divided by 64, rounded
up. Tile column ``i`` of ``n`` spans CTU columns ``colBd[i]`` to
``colBd[i+1] − 1`` with ``colBd[i] = (i × PicWidthInCtbs) / n`` (integer
division), as H.265 uniform spacing defines it. Tile context ``t`` processes
tile column ``t`` and walks its CTUs in raster order inside the tile. Contexts
``n`` to 3 stay idle.

A tile never runs more than one CTU row ahead of the slowest active tile. A
tile context starts a CTU of row ``r + 2`` only after the packer has sent the
last region of every CTU of row ``r`` of every active tile on both streams.
This bounds the buffering a downstream filter needs when it works across tile
edges, because beats of all tiles share one stream.

A CTU is four 32×32 regions in z-order. A region with no sample inside the
picture is skipped. The 64×64 level is always split.

2.2 Quadtree
------------

Each region is a quadtree of nodes at levels 32, 16 and 8. A node at level 8 is
an 8×8 CU whose children are its four 4×4 PUs (NxN). Every node that lies
wholly inside the picture has an unsplit candidate. A node that crosses the
right or bottom picture edge is forced: it has no unsplit candidate, and its
children that lie wholly outside the picture are absent. Because the width and
height are multiples of 8, no 8×8 node is ever forced.

Nodes are decided bottom-up in z-order. All PUs of a subtree see the
reconstruction of the decisions already made before them in z-order, exactly
as a decoder does. Decisions are made on the luma RD cost alone.

3 Luma PU Decision
==================

3.1 Most probable modes
-----------------------

The three MPMs of a PU at ``(xPb, yPb)`` follow H.265 clause 8.4.2. Neighbor A
is the PU covering ``(xPb − 1, yPb)`` and neighbor B the PU covering
``(xPb, yPb − 1)``. A neighbor outside the picture, outside the tile, or not
yet decided counts as DC. Neighbor B counts as DC when ``yPb − 1`` lies above
the current CTU. With ``a`` and ``b`` the two neighbor modes:

* ``a = b < 2``: MPMs are planar (0), DC (1), vertical (26).
* ``a = b ≥ 2``: MPMs are ``a``, ``2 + ((a + 29) mod 32)``,
  ``2 + ((a − 2 + 1) mod 32)``.
* ``a ≠ b``: MPMs are ``a``, ``b`` and the first of planar, DC, 26 that
  equals neither.

3.2 Candidate list
------------------

Every PU has a candidate list of exactly six distinct modes. The list is
filled from the offers below, taken in order. An offer equal to a mode already
in the list is dropped, and filling stops at six entries.

1. Planar (0) and DC (1).
2. The pruner modes of the PU's block (section 11): P0, then mode 34 when P0
   is 2, then P1, then mode 34 when P1 is 2.
3. MPM 0, MPM 1 and MPM 2.
4. For each of P0, P1 and MPM 0 that exists and is angular, in that order,
   the adjacent modes ``m − 1`` and ``m + 1``. The mode below 2 is 34 and the
   mode above 34 is 2.
5. The fixed modes 26, 10, 18, 2 and 34.

A 4×4 PU uses its 8×8 block's pruner modes. A block without pruner modes
offers nothing in steps 2 and 4 for them. Step 5 alone holds five angular
modes, so the list always reaches six entries. Mode 34 follows a pruner mode
of 2 because both modes describe the 45° direction, which the pruner bins as
mode 2 (section 11.2). The two differ in which reference samples they read,
and this matters at tile and picture edges.

3.3 Mode bits
-------------

Mode bits are UQ20.4 (1/16 bit). A mode equal to MPM 0 costs ``W_MPM0``, a
mode equal to MPM 1 or MPM 2 costs ``W_MPM12``, any other mode ``W_REM``.

3.4 Prediction
--------------

Reference sample availability, substitution (clause 8.4.4.2.2), filtering with
strong intra smoothing (clause 8.4.4.2.3), and planar, DC and angular
prediction with the DC, horizontal and vertical edge filters (clauses
8.4.4.2.4 to 8.4.4.2.6) follow H.265 exactly, with the settings of table 1. A
reference sample is available when it lies inside the picture, inside the same
tile, and in a block that precedes the current block in decoding order. Rows
above the current CTU row inside the same tile are always decoded before it.

3.5 SATD cost
-------------

The residual is ``orig − pred``. A 4×4 PU takes the 4×4 Hadamard transform of
its residual, and a larger PU the 8×8 Hadamard transform of each of its 8×8
blocks. With ``S`` the sum of the absolute transform values of one block, the
block SATD is ``(S + 1) >> 1`` for 4×4 and ``(S + 2) >> 2`` for 8×8. The PU
SATD is the sum of its block SATDs. The Hadamard transform is unnormalized
(entries ±1), so the result does not depend on its row order.

The SATD cost of candidate ``m`` is::

   Csatd(m) = SATD(m) + ((λ_SATD × modebits(m)) >> 12)

with λ_SATD in UQ12.8 and mode bits in UQ20.4.

3.6 Shortlist
-------------

The shortlist keeps the R candidates with the lowest SATD cost. Equal costs go
to the lower list index. The shortlist is ordered by cost, then by list index.

3.7 RDO of one candidate
------------------------

The TU equals the PU (4×4 PUs have 4×4 TUs). The residual
``r = orig − pred`` is transformed, quantized, dequantized and inverse
transformed as in section 5, and the reconstruction
``rec = Clip3(0, 2^BitDepth − 1, pred + r')`` is formed. Then::

   SSE  = Σ (orig − rec)²
   bits = TUbits + modebits
   J    = SSE + ((λ × bits) >> 12)

with λ in UQ20.8, bits in UQ20.4 saturated at 2^24 − 1, J in 48 bits. One
PU's J is below 2^41 and a 32×32 node holds at most 64 PUs, so J and every
sum of J formed in a region stay below 2^48 and never wrap.

The PU's decision in the 10-bit variant is the shortlisted candidate of lower
J. Equal J goes to the lower candidate-list index.

3.8 Split and partition
-----------------------

Costs of the alternatives of a node:

* 8×8 node, NxN: ``Jnxn = J0 + J1 + J2 + J3 + ((λ × W_PART) >> 12)``, where
  ``Jk`` is the decided cost of 4×4 PU ``k``. NxN is chosen when ``Jnxn`` is
  lower than the 8×8 PU's J. The 8×8 node's cost is the lower of the two.
* 16×16 and 32×32 node, split: ``Jsplit = ΣJchild + ((λ × W_SPLIT) >> 12)``.
  Split is chosen when ``Jsplit`` is lower than the unsplit PU's J.
* Forced node: split, with cost ``ΣJchild`` over the present children and no
  flag rate.

Ties go to the unsplit candidate.

4 Early Termination
===================

The three thresholds ``TH32``, ``TH16`` and ``TH8`` belong to the levels 32,
16 and 8. For a node that is not forced, when the threshold of its level is
nonzero and the unsplit J is lower than it, the node is decided unsplit and
its children are never compared. A threshold of zero disables its test.

A node also stops issuing children once the running sum of its decided
children plus its flag rate (``W_SPLIT`` or ``W_PART``) is equal to or greater
than its unsplit J. This rule changes no decision, because the remaining
children can only add cost, so the model does not need it.

5 Transform and Quantization
============================

All shifts of signed values are arithmetic (floor). ``N = 2^n`` is the TU
size.

5.1 Forward transform
---------------------

``T`` is the H.265 transform matrix of size N (clause 8.6.4.2, ``transMatrix``
columns 0 to N−1 of the 32-point matrix at row step 32/N), indexed
``T[k][j]`` with ``k`` the frequency. Luma 4×4 TUs use the DST matrix
``{29 55 74 84, 74 74 0 −74, 84 −29 −74 55, 55 −84 74 −29}``. Chroma 4×4 TUs
use the DCT. With ``s1 = n + BitDepth − 9`` and ``s2 = n + 6``::

   E[y][k] = (Σj T[k][j] × r[y][j] + (1 << (s1 − 1))) >> s1     rows first
   C[v][u] = (Σy T[v][y] × E[y][u] + (1 << (s2 − 1))) >> s2     then columns

``C`` is clipped to −32768..32767. ``u`` is the horizontal frequency.

5.2 Forward quantization
------------------------

``qP`` is Qp′Y for luma and Qp′C for chroma. With
``Q = {26214, 23302, 20560, 18396, 16384, 14564}``,
``qbits = 29 − BitDepth − n + qP / 6`` and ``offset = 171 << (qbits − 9)``::

   level = sign(C) × Min(32767, (|C| × Q[qP mod 6] + offset) >> qbits)

5.3 Dequantization and inverse transform
----------------------------------------

Both follow H.265 clauses 8.6.2 to 8.6.4 with flat scaling (m = 16):
``bdShift = BitDepth + n − 5``, levelScale ``{40, 45, 51, 57, 64, 72}``,
clip to 16 bits; columns first with ``(x + 64) >> 7`` and a 16-bit clip, then
rows with ``bdShift = 20 − BitDepth``.

5.4 Scan order
--------------

Coefficients are ordered by the H.265 scan (clause 6.5.3 to 6.5.5): 4×4
sub-blocks in the scan of the sub-block array, coefficients inside each
sub-block in the same scan. ``scanIdx`` follows clause 7.4.9.11: for luma TUs
of 4×4 and 8×8 and chroma TUs of 4×4, modes 6 to 14 use the vertical scan
(2), modes 22 to 30 the horizontal scan (1), and all other modes and all
larger TUs the up-right diagonal scan (0). Scan position 0 is the DC
coefficient.

6 Rate Estimate
===============

All weights are UQ8.4 bits, programmed in registers. For a TU with ``nz``
nonzero levels, the highest scan position ``p`` holding a nonzero level, and
``c1, c2, c3, c4`` the counts of levels with magnitude 1, 2, 3 to 15 and 16 or
more::

   TUbits = W_ZERO                                     when nz = 0
   TUbits = W_NZ × nz + W_LAST × L(p)
          + W_MAG1 × c1 + W_MAG2 × c2
          + W_MAG3 × c3 + W_MAG4 × c4                  otherwise

where ``L(p)`` is the bit length of ``p`` (0 for p = 0, ``floor(log2 p) + 1``
otherwise). The sum saturates at 2^24 − 1.

7 Chroma
========

Chroma is decided per final CU in decoding order, after the CU's region has
been decided, so it only ever follows the chosen quadtree. The chroma block of
a CU of size S is S/2, and the chroma of an 8×8 NxN CU is one 4×4 block with
DM equal to the first 4×4 PU's mode. The candidates are DM and, when DM is not
planar, planar. Cb and Cr are predicted without reference filtering and
without edge filters, use the DCT at every size, and are quantized with
Qp′C (section 8). For each candidate::

   Jc = JCb + JCr
   JCb = SSECb + ((λ × (TUbitsCb + cmb)) >> 12)
   JCr = SSECr + ((λ × TUbitsCr) >> 12)

with ``cmb = W_CDM`` for DM and ``W_COTHER`` for planar. The lower ``Jc`` wins
and equal costs go to DM. The syntax value intra_chroma_pred_mode is 4 for DM
and 0 for planar.

8 QP and λ
==========

The QP of a CTU is ``Clip3(−QpBdOffsetY, 51, picQP + map)``, where ``map`` is
the CTU's signed byte of the delta-QP map, or 0 when the map is disabled.
``Qp′Y = QP + QpBdOffsetY``. Chroma uses ``qPi = Clip3(−QpBdOffsetC, 57, QP)``
mapped by the H.265 table for ChromaArrayType 1 (qPi below 30 unchanged, 30 to
43 to 29, 30, 31, 32, 33, 33, 34, 34, 35, 35, 36, 36, 37, 37, above 43 minus 6),
and ``Qp′C = QpC + QpBdOffsetC``.

λ and λ_SATD are read from entry ``Clip3(0, 51, QP)`` of the λ table. Every
TU of the CTU is quantized at the CTU's QP.

The decoder's QpY of a CU differs from the CTU QP for CUs that precede the
CTU's first TU with a nonzero cbf (luma, Cb or Cr) in decoding order. Those
CUs, and every CU of a CTU with no coded TU, have QpY equal to the predicted
QP, which is the QpY of the last CU of the tile's previous CTU, or the picture
QP for the first CTU of a tile. All other CUs have QpY equal to the CTU QP.

9 Descriptor Check
==================

The descriptor is checked at START. The job does not start, and the error
status is set, when the width or height is zero, above 4,096 or not a
multiple of 8, the tile count is outside 1 to 4, the QP is outside the
variant's range, a base or stride is not a multiple of 16, a stride is below
the row size, or, with two or more tile columns, a tile column is narrower
than four CTUs. The column width is counted in whole CTUs as H.265 counts it,
so 1,000 samples with four columns is accepted (the last column holds 232
samples inside the picture), while 960 with four columns is rejected. One
tile column has no minimum, so a 128×128 picture is accepted.

10 Scheduling and Hazards
=========================

The decisions above do not depend on timing. The hardware evaluates a node's
unsplit candidate in parallel with its first child, using the neighbors
captured when the node opened. A child commits its reconstruction and mode to
the tile's working buffers once decided. When the parent is then decided
unsplit, the parent's held bottom row, right column and mode are written over
the children's, and the held reconstruction and coefficients are copied into
the region buffer. No data of a rejected branch reaches a stream or a later
prediction.

Chroma of a region runs while the luma of the same tile's next region
proceeds, RDO included, because the RDO store holds both regions. The luma of
the region after that waits until the chroma has finished and its region has
left the RDO store.

11 Mode Pruner
==============

The pruner gives every 8×8, 16×16 and 32×32 luma block of a CTU up to two
angular modes, found from a histogram of the gradient directions of the
block's original samples. The modes depend only on the original luma of the
block's 32×32 region, so they are fixed before mode decision of the CTU
starts.

11.1 Gradients
--------------

Gradients are taken inside one 32×32 region and never read a sample outside
the region or outside the picture. Let ``W`` and ``H`` be the width and height
of the region's part inside the picture (multiples of 8, from 8 to 32), and
``p[x][y]`` its original luma samples at the variant's bit depth, with
``0 ≤ x < W`` and ``0 ≤ y < H``. The gradients of sample ``(x, y)`` are the
Sobel gradients at the nearest inner position ``xc = Clip3(1, W − 2, x)``,
``yc = Clip3(1, H − 2, y)``::

   gx = (p[xc+1][yc−1] + 2·p[xc+1][yc] + p[xc+1][yc+1])
      − (p[xc−1][yc−1] + 2·p[xc−1][yc] + p[xc−1][yc+1])
   gy = (p[xc−1][yc+1] + 2·p[xc][yc+1] + p[xc+1][yc+1])
      − (p[xc−1][yc−1] + 2·p[xc][yc−1] + p[xc+1][yc−1])

A sample in the outer row or column of the region's part therefore repeats
the gradient of its inner neighbor, and a corner sample that of its diagonal
neighbor.

11.2 Weight and direction bin
-----------------------------

With ``ax = |gx|`` and ``ay = |gy|``, the weight of the sample is
``w = ax + ay``. A sample of weight zero adds nothing. Otherwise its bin is an
angular mode found by comparing the ratio of the smaller to the larger
component against the angle steps ``N = (2, 5, 9, 13, 17, 21, 26, 32)``, with
no division:

* ``ax ≤ ay``: ``k`` is the number of ``n`` in ``N`` with
  ``32·ax ≥ n·ay``. The bin is ``10 − k`` when ``gx`` and ``gy`` are both
  nonnegative or both nonpositive, and ``10 + k`` otherwise.
* ``ax > ay``: ``k`` is the number of ``n`` in ``N`` with
  ``32·ay ≥ n·ax``. The bin is ``26 + k`` when ``gx`` and ``gy`` are both
  nonnegative or both nonpositive, and ``26 − k`` otherwise.

The bin is the angular mode whose prediction direction runs along the edge,
at right angles to the gradient. A horizontal edge (``gx = 0``) falls in
mode 10 and a vertical edge (``gy = 0``) in mode 26. Modes 2 and 34 describe
the same direction, and the rule gives mode 2, so mode 34 never receives
weight.

The largest weight of one sample is ``8 × (2^BitDepth − 1)``, so a 32×32
histogram bin stays below 2^23.

11.3 Histograms and pruner modes
--------------------------------

The histogram of an 8×8 block sums, per bin, the weights of its 64 samples.
The histogram of a 16×16 block is the sum of those of its 8×8 blocks inside
the picture, and that of a 32×32 block the sum of its 16×16 blocks inside the
picture.

P0 is the bin of the largest weight, and P1 the bin of the second largest.
Equal weights go to the lower mode number. A bin whose weight is zero is never
a pruner mode, so a flat block has no pruner mode, and a block whose samples
all fall in one bin has only P0.

