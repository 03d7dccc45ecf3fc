=========================
Deyang-IMD Interface
=========================

1 Overview
==========

The block has one clock, ``clk_i``, and one active-low asynchronous reset,
``rst_ni``. Software programs a job over APB, the block reads the picture and
the optional delta-QP map through an AXI4 read master, and it writes one
syntax record and one recon record per CTU to two AXI4-Stream masters. Both
variants have the same ports and register map.

2 Ports
=======

The ports of ``dy_imd_8b`` and ``dy_imd_10b`` are listed in the following
table. ``dy_imd_top`` has the same ports, with the configuration struct as the
parameter ``Cfg`` and each bus type as a type parameter whose default is the
struct of ``dy_pkg`` given here.

===============  ===  =================  ====  ================================
Port             Dir  Type               Bits  Description
===============  ===  =================  ====  ================================
``clk_i``        in   ``logic``          1     clock, 575 MHz target
``rst_ni``       in   ``logic``          1     asynchronous reset, active low
``apb_req_i``    in   ``dy_apb_req_t``   54    APB4 slave request
``apb_rsp_o``    out  ``dy_apb_rsp_t``   34    APB4 slave response
``axi_req_o``    out  ``dy_axi_req_t``   71    AXI4 read master, AR and RREADY
``axi_rsp_i``    in   ``dy_axi_rsp_t``   137   AXI4 read master, ARREADY and R
``syn_req_o``    out  ``dy_axis_req_t``  133   AXI4-Stream syntax master
``syn_rsp_i``    in   ``dy_axis_rsp_t``  1     TREADY of the syntax stream
``rec_req_o``    out  ``dy_axis_req_t``  133   AXI4-Stream recon master
``rec_rsp_i``    in   ``dy_axis_rsp_t``  1     TREADY of the recon stream
``irq_done_o``   out  ``logic``          1     level interrupt, job done
``irq_error_o``  out  ``logic``          1     level interrupt, job error
===============  ===  =================  ====  ================================

The structs carry the signals of the following table, in the order of their
declaration in ``dy_pkg``. The first signal is the most significant, and a
signal without a width is one bit.

=================  ===========================================================
Struct             Signals
=================  ===========================================================
``dy_apb_req_t``   PADDR (12 bits), PPROT (3 bits), PSEL, PENABLE, PWRITE,
                   PWDATA (32 bits), PSTRB (4 bits)
``dy_apb_rsp_t``   PREADY, PRDATA (32 bits), PSLVERR
``dy_axi_req_t``   AR channel (ARID of 4 bits, ARADDR of 40 bits, ARLEN of 8,
                   ARSIZE of 3, ARBURST of 2, ARLOCK, ARCACHE of 4, ARPROT
                   of 3, ARQOS of 4), ARVALID, RREADY
``dy_axi_rsp_t``   ARREADY, R channel (RID of 4 bits, RDATA of 128 bits, RRESP
                   of 2, RLAST), RVALID
``dy_axis_req_t``  TDATA (128 bits), TLAST, TDEST (2 bits, tile index), TUSER
                   (1 bit, first beat of a packet), TVALID
``dy_axis_rsp_t``  TREADY
=================  ===========================================================

Each variant is built from one configuration struct, ``dy_cfg_t``, whose
fields are listed in the following table. Every other size of the block is
fixed in both variants: pictures up to 4,096×4,096, four tile contexts, a
40-bit AXI address, a 4-bit ARID and 128-bit AXI and stream data.

==================  =============  ==============  ================================
Field               8-bit variant  10-bit variant  Meaning
==================  =============  ==============  ================================
``BitDepth``        8              10              sample bit depth
``NumRdoCand``      1              2               RDO candidates per PU
``MaxOutstanding``  16             16              AXI read bursts in flight
==================  =============  ==============  ================================

3 Registers
===========

3.1 Access rules
----------------

Registers are 32 bits wide at word addresses. PREADY is asserted in the
second cycle of the access phase, so every transfer has one wait state.
A write takes effect at the end of the first cycle of its access phase.
PSTRB and PPROT are ignored, and every write is a full-word write. Reads are
served whether BUSY is high or low. Fields not listed read as zero, and a
write to an RO register has no effect and returns no error.

3.2 Register map
----------------

The register map is given in the following table. Access is RO (read only),
RW (read and write), W1S (write one to set, reads zero) or W1C (write one to
clear).

==========  ================  ======  ==========================================
Address     Name              Access  Fields
==========  ================  ======  ==========================================
0x000       ID                RO      0x4459_494D
0x004       VERSION           RO      0x0001_0000
0x008       CTRL              W1S     [0] START
0x00C       STATUS            RO      [0] BUSY
0x010       IRQ_ENABLE        RW      [0] DONE, [1] ERROR
0x014       IRQ_STATUS        W1C     [0] DONE, [1] ERROR
0x018       ERROR_STATUS      W1C     [0] DESCRIPTOR, [1] START_BUSY,
                                      [2] AXI_RESPONSE
0x01C       ERROR_ADDR_LO     RO      [31:0] first failing burst address
0x020       JOB_CYCLES        RO      [31:0] cycles with BUSY high
0x024       PRED_BUSY         RO      [31:0] predictor-busy cycles
0x028       ERROR_ADDR_HI     RO      [7:0] first failing burst address [39:32]
0x040       LUMA_BASE_LO      RW      [31:0] luma plane base
0x044       LUMA_BASE_HI      RW      [7:0] luma plane base [39:32]
0x048       CB_BASE_LO        RW      [31:0]
0x04C       CB_BASE_HI        RW      [7:0]
0x050       CR_BASE_LO        RW      [31:0]
0x054       CR_BASE_HI        RW      [7:0]
0x058       LUMA_STRIDE       RW      [15:0] bytes between luma rows
0x05C       CHROMA_STRIDE     RW      [15:0] bytes between chroma rows
0x060       PIC_SIZE          RW      [12:0] width, [28:16] height
0x064       TILE_COLS         RW      [2:0] tile columns, 1 to 4
0x068       PIC_QP            RW      [6:0] picture QP, two's complement
0x06C       QPMAP_BASE_LO     RW      [31:0]
0x070       QPMAP_BASE_HI     RW      [7:0]
0x074       QPMAP_EN          RW      [0] use the delta-QP map
0x078       JOB_TAG           RW      [3:0] job tag
0x080       TH32              RW      [31:0] 32×32 threshold
0x084       TH16              RW      [31:0] 16×16 threshold
0x088       TH8               RW      [31:0] 8×8 threshold
0x0A0       W_ZERO            RW      [11:0] UQ8.4 bits
0x0A4       W_NZ              RW      [11:0]
0x0A8       W_LAST            RW      [11:0]
0x0AC       W_MAG1            RW      [11:0]
0x0B0       W_MAG2            RW      [11:0]
0x0B4       W_MAG3            RW      [11:0]
0x0B8       W_MAG4            RW      [11:0]
0x0BC       W_MPM0            RW      [11:0]
0x0C0       W_MPM12           RW      [11:0]
0x0C4       W_REM             RW      [11:0]
0x0C8       W_SPLIT           RW      [11:0]
0x0CC       W_PART            RW      [11:0]
0x0D0       W_CDM             RW      [11:0]
0x0D4       W_COTHER          RW      [11:0]
0x100+8i    LAMBDA[i]         RW      [27:0] λ of QP i, UQ20.8
0x104+8i    LAMBDA_SATD[i]    RW      [19:0] λ_SATD of QP i, UQ12.8
==========  ================  ======  ==========================================

Every RW register resets to zero. ``i`` runs from 0 to 51.

3.3 Job control
---------------

A write of 1 to START while BUSY is low starts a job with the current register
contents, and BUSY rises in the next cycle. Configuration writes (addresses
0x040 and up) while BUSY is high have no effect and return PSLVERR, and so
does any access to an address not in the map. The job is done when both
streams have accepted the last beat of the last CTU. BUSY then falls and
IRQ_STATUS.DONE is set. ``irq_done_o`` is driven from its own flop and equals
IRQ_STATUS.DONE AND IRQ_ENABLE.DONE in every cycle, and ``irq_error_o``
likewise for ERROR.

Plane samples are one byte each in the 8-bit variant and one 16-bit
little-endian word each in the 10-bit variant, with bits 15:10 ignored. The
delta-QP map holds one signed byte per CTU in picture raster order at
``QPMAP_BASE + ctu_y × PicWidthInCtbs + ctu_x``. Bases and strides must be
multiples of 16, and strides at least the row size in bytes.

3.4 Errors
----------

ERROR_STATUS records why an error was reported. DESCRIPTOR is set when a START
write finds the descriptor invalid (section 9 of the specification). The job
then does not start, and DONE is not set. START_BUSY is set when START is
written while BUSY is high, and the write is otherwise ignored. AXI_RESPONSE
is set when a read beat of the current job arrives with RRESP equal to SLVERR
or DECERR, and the job goes on with the data as returned. DESCRIPTOR and
AXI_RESPONSE also set IRQ_STATUS.ERROR, while START_BUSY does not. The bits
are cleared by writing one to them and by a START write that starts a job.
IRQ_STATUS is cleared only by writing one to its bits.

ERROR_ADDR_HI and ERROR_ADDR_LO hold ARADDR of the burst whose read data
carried the first SLVERR or DECERR response since the job started. They read
zero until such a response arrives, are cleared by a START write that starts
a job, and hold their value after the job is done.

3.5 Cycle counters
------------------

JOB_CYCLES and PRED_BUSY measure the load of the predictor. Both are cleared
to zero by a START write while BUSY is low, count in cycles in which BUSY is
high, and then hold their values until the next such write. A START write
whose descriptor is rejected therefore also clears them, and JOB_CYCLES then
counts the cycles of the descriptor check. A START write that is ignored
because BUSY is high clears neither. Both reset to zero and wrap modulo
2\ :sup:`32`.

JOB_CYCLES is incremented in every cycle in which BUSY is high. PRED_BUSY is
incremented in every cycle in which BUSY is high and the predictor is busy.
The predictor issues each pass as beats of up to 32 samples, one beat per
cycle, and it is busy in the cycle after a beat issues. A beat that waits for
an output credit or for the MD store counts only once it issues. The number
of beats of a pass is given in the following table. Both candidates of a
4×4 RMD pass share its beat.

=============================================  =====
Pass                                           Beats
=============================================  =====
4×4 block, luma or chroma                      1
8×8 block, luma or chroma                      2
16×16 block, luma or chroma                    8
32×32 luma, one strip of eight rows            8
=============================================  =====

The predictor is idle when a job starts and when it ends, so after a job
PRED_BUSY equals the number of beats of the job. The passes that a job issues
depend on timing, because early termination and the running-sum stop cancel
work that may already have issued. The count is therefore not fixed by the
decisions. A read returns the count as it stands in the first cycle of its
access phase, without that cycle. Reads are served while BUSY is high, so the
load over a window of a job can be measured from two reads of each counter.

4 AXI4 Read Master
==================

Every burst is INCR with 16-byte beats (ARSIZE 4), at most 8 beats, and never
crosses a 4 KB boundary. Reads stay inside the rows of the three planes and,
when QPMAP_EN is 1, the map, each rounded up to whole 16-byte beats. ARID
equals the job tag. ARLOCK, ARCACHE, ARPROT and ARQOS are zero. At most 16
bursts are outstanding. RREADY is low while ``rst_ni`` is low and for two
cycles after it rises, because the block leaves reset through a two-stage
synchronizer. From the third rising edge of ``clk_i`` on it stays high, and
read data whose RID differs from the job tag is dropped. The other outputs
(PREADY, ARVALID, both TVALIDs) are held low over the same cycles. Read data
returns in order because one ID is used. RRESP is ignored by the datapath.

When ``rst_ni`` falls, ARVALID and both TVALIDs fall at once, whatever the
state of their handshakes. An address that has not been accepted is withdrawn
before ARREADY, every packet open on a stream ends without TLAST, and the next
packet on each stream starts with TUSER 1. An AXI interconnect must either be
reset with the block or take an address only in a cycle in which ARVALID and
ARREADY are both high and allow ARVALID to fall without a handshake. A stream
consumer must either be reset with the block or see the block's reset and
discard every packet that is open at that time.

4.1 Reset and job tags
----------------------

Read data of bursts issued before a reset of the block can still arrive after
it. The fetch drops every read beat while no job is running, whatever its RID,
and during a job every beat whose RID differs from the job tag. Software must
step JOB_TAG by one, modulo 16, for every job, so a stale beat would have to
outlive fifteen later jobs to be taken as data.

5 Syntax Record
===============

5.1 Packet
----------

Each CTU produces one packet on the syntax stream with TDEST equal to its
tile. TUSER is 1 on the first beat, and TLAST is 1 on the last beat. Packets
of different tiles interleave only between regions. A CTU header is followed
directly by its first region.

5.2 CTU header and region beats
-------------------------------

The first beat of every packet holds the fields of the following table.

=========  =================================================================
Bits       Field
=========  =================================================================
[3:0]      job tag
[9:4]      CTU column in the picture
[15:10]    CTU row in the picture
[17:16]    tile
[24:18]    CTU QP, two's complement (the entropy coder codes
           cu_qp_delta modulo 52 + QpBdOffsetY, because the map can move
           the QP further than the syntax element's range)
[25]       split flag of the 64×64 CTU, always 1
[127:26]   zero
=========  =================================================================

Each region with at least one sample inside the picture follows in z-order as
one region beat and then the CU beats of its CUs, so the syntax of a region can
leave as soon as the region is decided. The region beat holds the fields of
the following table.

=========  =================================================================
Bits       Field
=========  =================================================================
[1:0]      region index
[2]        split flag of the 32×32 node
[6:3]      split flags of its four 16×16 nodes, bit 3 + k for node k in
           z-order
[127:7]    zero
=========  =================================================================

The split flag of a 16×16 node with no sample inside the picture, or of any
16×16 node of an unsplit 32×32 node, is zero. The split flag of a forced node
is 1. The number of CU beats of a region follows from its split flags, the
picture size and the part modes.

5.3 CU beat
-----------

Each CU follows in decoding order as one beat, then the coefficient beats of
its coded TUs. The CU beat holds the fields of the following table.

================  =================================================================
Bits              Field
================  =================================================================
[2:0]             CU column inside the CTU, in 8-sample units
[5:3]             CU row inside the CTU, in 8-sample units
[7:6]             log2 CU size minus 3
[8]               part_mode NxN
[12:9]            cbf_luma of TU 0 to 3 (only bit 9 for 2Nx2N)
[13]              cbf_cb
[14]              cbf_cr
[17:15]           intra_chroma_pred_mode (4 for DM, 0 for planar)
[23:18]           chroma prediction mode
[24+16k +: 16]    PU k (k = 0 to 3, zero for PUs that do not exist):
                  [5:0] luma mode, [6] prev_intra_luma_pred_flag, [8:7] mpm_idx,
                  [13:9] rem_intra_luma_pred_mode, the field that
                  prev_intra_luma_pred_flag does not select is zero
[127:88]          zero
================  =================================================================

5.4 Coefficient beats
---------------------

Each TU with cbf 1 follows in the order luma TU 0 to 3, Cb, Cr. Its N×N
levels are in scan order (specification section 5.4), eight per beat,
16-bit two's complement, level ``i`` at bits ``[16 × (i mod 8) +: 16]`` of
beat ``i / 8``.

6 Recon Record
==============

Each CTU produces one packet on the recon stream with TDEST equal to its tile,
TUSER 1 on the first beat and TLAST 1 on the last. The first beat equals the
syntax CTU header. Packets interleave as on the syntax stream. Each region
with an in-picture sample then follows in z-order as a region header beat and
its samples.

The region header beat holds the fields of the following table.

=============  =================================================================
Bits           Field
=============  =================================================================
[1:0]          region index
[2]            split flag of the 32×32 node
[6:3]          split flags of its 16×16 nodes, as in the region beat of the
               syntax record
[7+7k +: 7]    decoder QpY of the CU covering 8×8 block k (z-order in the
               region, k = 0 to 15), two's complement, zero outside the picture
[127:119]      zero
=============  =================================================================

The samples follow as luma 32×32, then Cb 16×16, then Cr 16×16, each in
raster order. The 8-bit variant packs 16 samples of 8 bits per beat and the
10-bit variant 8 samples of 16 bits (zero-extended), sample ``i`` in the
lowest lanes first. Samples outside the picture are zero.

7 Ordering and Shared Resources
===============================

The table below gives the outcome wherever two requests meet on one resource.

==========================================  =====================================
Case                                        Outcome
==========================================  =====================================
APB configuration write while BUSY          no effect, PSLVERR
START written while BUSY                    ignored, ERROR_STATUS.START_BUSY set
START written in the cycle the job ends     ignored as while BUSY, START_BUSY set
W1C of an IRQ_STATUS or ERROR_STATUS bit    the bit stays set
in the cycle an event sets it
AXI read data of another RID                dropped, RREADY stays high
Records of different tiles on one stream    interleaved at region boundaries only,
                                            order between tiles is free
Records of one tile                         CTU raster order inside the tile
Lead between tiles                          a CTU of row r + 2 leaves only after
                                            every tile's row r has left both
                                            streams
Syntax and recon streams                    independent, either may run ahead
==========================================  =====================================
