// =============================================================================
// dy_pkg.sv : shared configuration, types and inter-unit channels
// =============================================================================

package dy_pkg;

  // ===========================================================================
  // Configuration
  // ===========================================================================

  // Picture size, tile contexts and bus widths are fixed for both variants
  // (see the fixed geometry below), so they are not fields here.
  typedef struct packed {
    int unsigned BitDepth;        // 8 or 10
    int unsigned NumRdoCand;      // RDO candidates per PU (R)
    int unsigned MaxOutstanding;  // AXI read bursts in flight
  } dy_cfg_t;

  localparam dy_cfg_t DyCfg8bit = '{BitDepth: 8, NumRdoCand: 1, MaxOutstanding: 16};

  localparam dy_cfg_t DyCfg10bit = '{BitDepth: 10, NumRdoCand: 2, MaxOutstanding: 16};

  // ===========================================================================
  // Fixed geometry and widths
  // ===========================================================================

  localparam int unsigned NumTiles = 4;
  localparam int unsigned MaxRdoCand = 2;
  localparam int unsigned CtuSize = 64;
  localparam int unsigned RegionSize = 32;
  localparam int unsigned NumLevels = 4;  // 4x4, 8x8, 16x16, 32x32
  localparam int unsigned MaxCand = 6;  // candidate list length
  localparam int unsigned SampleWidth = 10;  // samples carried at 10 bits
  localparam int unsigned CoefWidth = 16;
  localparam int unsigned CostWidth = 48;
  localparam int unsigned SatdWidth = 32;
  localparam int unsigned BitsWidth = 24;  // UQ20.4 bits
  localparam int unsigned SseWidth = 32;
  localparam int unsigned LambdaWidth = 28;  // UQ20.8
  localparam int unsigned LambdaSatdW = 20;  // UQ12.8
  localparam int unsigned WeightWidth = 12;  // UQ8.4 bits
  localparam int unsigned ThreshWidth = 32;
  localparam int unsigned QpWidth = 7;  // two's complement
  localparam int unsigned NumQpEntries = 52;
  localparam int unsigned EpochWidth = 2;
  localparam int unsigned CtuCoordWidth = 6;  // CTU column or row
  localparam int unsigned PicDimWidth = 13;  // up to 4096
  localparam int unsigned AddrWidth = 40;
  localparam int unsigned StrideWidth = 16;
  localparam int unsigned TagWidth = 4;
  localparam int unsigned ApbAddrWidth = 12;
  localparam int unsigned ApbDataWidth = 32;
  localparam int unsigned StreamWidth = 128;

  // Reference set spans left[0..63], corner, top[0..63]
  localparam int unsigned RefSpan = 64;
  localparam int unsigned MdWordSamples = 32;  // one aligned 8x4 block
  localparam int unsigned LaneSamples = 16;  // RDO lane width
  localparam int unsigned RdoLanes = 2;  // each with its own result port
  localparam int unsigned RdoLaneSmall = 0;  // luma 4x4 and 8x8, chroma 4x4
  localparam int unsigned RdoLaneLarge = 1;
  localparam int unsigned PredSamples = 32;  // predictor width

  typedef logic [SampleWidth-1:0] dy_sample_t;
  typedef logic signed [CoefWidth-1:0] dy_coef_t;
  typedef logic [CostWidth-1:0] dy_cost_t;
  typedef logic [SatdWidth-1:0] dy_satd_t;
  typedef logic [BitsWidth-1:0] dy_bits_t;
  typedef logic [SseWidth-1:0] dy_sse_t;
  typedef logic [LambdaWidth-1:0] dy_lambda_t;
  typedef logic [LambdaSatdW-1:0] dy_lambda_satd_t;
  typedef logic [WeightWidth-1:0] dy_weight_t;
  typedef logic [ThreshWidth-1:0] dy_thresh_t;
  typedef logic signed [QpWidth-1:0] dy_qp_t;
  typedef logic [5:0] dy_qp_prime_t;  // Qp'Y or Qp'C, 0..63
  typedef logic [5:0] dy_mode_t;  // 0 planar, 1 DC, 2..34
  typedef logic [1:0] dy_tile_t;
  typedef logic [1:0] dy_level_t;  // 0:4 1:8 2:16 3:32
  typedef logic [3:0] dy_pos_t;  // 4-sample units in CTU
  typedef logic [EpochWidth-1:0] dy_epoch_t;
  typedef logic [CtuCoordWidth-1:0] dy_ctu_coord_t;
  typedef logic [PicDimWidth-1:0] dy_pic_dim_t;
  typedef logic [AddrWidth-1:0] dy_addr_t;
  typedef logic [StrideWidth-1:0] dy_stride_t;
  typedef logic [TagWidth-1:0] dy_tag_t;
  typedef logic [2:0] dy_cand_idx_t;

  localparam dy_level_t Level4 = 2'd0;
  localparam dy_level_t Level8 = 2'd1;
  localparam dy_level_t Level16 = 2'd2;
  localparam dy_level_t Level32 = 2'd3;

  localparam dy_mode_t ModePlanar = 6'd0;
  localparam dy_mode_t ModeDc = 6'd1;
  localparam dy_mode_t ModeHor = 6'd10;
  localparam dy_mode_t ModeVer = 6'd26;

  typedef enum logic [1:0] {
    PlaneY  = 2'd0,
    PlaneCb = 2'd1,
    PlaneCr = 2'd2
  } dy_plane_e;

  // ===========================================================================
  // Job descriptor and programmable parameters
  // ===========================================================================

  typedef struct packed {
    dy_addr_t    luma_base;
    dy_addr_t    cb_base;
    dy_addr_t    cr_base;
    dy_stride_t  luma_stride;
    dy_stride_t  chroma_stride;
    dy_pic_dim_t width;
    dy_pic_dim_t height;
    logic [2:0]  tile_cols;
    dy_qp_t      pic_qp;
    dy_addr_t    qpmap_base;
    logic        qpmap_en;
    dy_tag_t     job_tag;
  } dy_job_t;

  // Rate-estimator weights, all UQ8.4 bits
  typedef struct packed {
    dy_weight_t zero;          // TU with no nonzero coefficient
    dy_weight_t nonzero;       // per nonzero coefficient
    dy_weight_t last;          // per bit of the last scan position
    dy_weight_t mag1;          // |c| = 1
    dy_weight_t mag2;          // |c| = 2
    dy_weight_t mag3;          // 3 <= |c| <= 15
    dy_weight_t mag4;          // |c| >= 16
    dy_weight_t mpm0;
    dy_weight_t mpm12;
    dy_weight_t rem;
    dy_weight_t split;
    dy_weight_t part;
    dy_weight_t chroma_dm;
    dy_weight_t chroma_other;
  } dy_weights_t;

  typedef struct packed {
    dy_thresh_t th32;
    dy_thresh_t th16;
    dy_thresh_t th8;
  } dy_thresh_set_t;

  typedef struct packed {
    dy_lambda_t      lambda;
    dy_lambda_satd_t lambda_satd;
  } dy_lambda_entry_t;

  // Tile column bounds in CTUs, derived from the descriptor at START
  typedef struct packed {
    dy_ctu_coord_t first_col;
    logic [6:0]    num_cols;
  } dy_tile_geom_t;

  typedef struct packed {
    logic [6:0]    pic_ctu_cols;
    logic [6:0]    pic_ctu_rows;
    logic [2:0]    num_tiles;
    dy_tile_geom_t [NumTiles-1:0] tile;
  } dy_pic_geom_t;

  // ===========================================================================
  // Per-tile CTU context
  // ===========================================================================

  // CTU at the head of a tile's ping-pong store
  typedef struct packed {
    dy_ctu_coord_t ctu_x;
    dy_ctu_coord_t ctu_y;
    dy_qp_t        qp;
    logic          last;   // last CTU of the tile
  } dy_ctu_info_t;

  // CTU being decided, with its lambda pair and quantizer indices
  typedef struct packed {
    logic            valid;
    dy_ctu_coord_t   ctu_x;
    dy_ctu_coord_t   ctu_y;
    dy_qp_t          qp;
    dy_qp_prime_t    qp_prime_y;
    dy_qp_prime_t    qp_prime_c;
    dy_lambda_t      lambda;
    dy_lambda_satd_t lambda_satd;
  } dy_ctu_ctx_t;

  // ===========================================================================
  // Original-pixel stores
  // ===========================================================================

  // MD store read of one aligned 8x4 block, answered two cycles after accept
  typedef struct packed {
    dy_tile_t   tile;
    dy_plane_e  plane;
    logic [2:0] blk_x;  // 8-sample column
    logic [3:0] blk_y;  // 4-row group
  } dy_md_req_t;

  typedef struct packed {
    dy_sample_t [MdWordSamples-1:0] samples;  // raster, 8 wide
  } dy_md_rsp_t;

  // RDO store read of one 4x4 block, answered two cycles after the request
  typedef struct packed {
    dy_tile_t  tile;
    dy_plane_e plane;
    dy_pos_t   x4;     // 4-sample column in the CTU (chroma 0..7)
    dy_pos_t   y4;
  } dy_rdo_orig_req_t;

  typedef struct packed {
    dy_sample_t [LaneSamples-1:0] samples;  // raster, 4 wide
  } dy_rdo_orig_rsp_t;

  // ===========================================================================
  // Mode pruner
  // ===========================================================================

  // Pruner modes of one block, P0 first
  typedef struct packed {
    logic [1:0]     valid;
    dy_mode_t [1:0] mode;
  } dy_prune_modes_t;

  // Candidate store read at node open, for the blocks holding (x4, y4)
  typedef struct packed {
    dy_tile_t tile;
    dy_pos_t  x4;
    dy_pos_t  y4;
  } dy_prune_rd_t;

  localparam int unsigned NumPruneLevels = 3;  // 8x8, 16x16, 32x32

  typedef struct packed {
    dy_prune_modes_t [NumPruneLevels-1:0] blk;  // index 0 is the 8x8 block
  } dy_prune_rsp_t;

  // ===========================================================================
  // Neighbor manager
  // ===========================================================================

  // Node open: captures the set of the node's level and of its first
  // descendant at every smaller level. Chroma opens capture Cb and Cr of a
  // final CU.
  typedef struct packed {
    dy_tile_t  tile;
    dy_level_t level;
    dy_pos_t   x4;
    dy_pos_t   y4;
    logic      chroma;
  } dy_nbr_open_t;

  // Reference slots per tile: 0..3 luma levels, 4 Cb, 5 Cr
  localparam int unsigned NumRefSlots = 6;
  localparam int unsigned SlotCb = 4;
  localparam int unsigned SlotCr = 5;
  typedef logic [2:0] dy_ref_slot_t;

  typedef struct packed {
    dy_tile_t     tile;
    dy_ref_slot_t slot;
  } dy_ref_req_t;

  // left[y] = p[-1][y], top[x] = p[x][-1], after substitution
  typedef struct packed {
    dy_sample_t [RefSpan-1:0] left;
    dy_sample_t               corner;
    dy_sample_t [RefSpan-1:0] top;
  } dy_ref_line_t;

  typedef struct packed {
    logic [2:0]             num;
    dy_mode_t [MaxCand-1:0] list;
    dy_mode_t [2:0]         mpm;
  } dy_cand_list_t;

  typedef struct packed {
    dy_ref_line_t  raw;
    dy_ref_line_t  filtered;  // [1 2 1] or strong 32x32, luma 8..32 only
    dy_cand_list_t cand;
  } dy_ref_set_t;

  // Edge commit of a decided block: bottom row, right column and mode
  typedef struct packed {
    dy_tile_t                    tile;
    dy_plane_e                   plane;
    dy_level_t                   level;   // block size, in that plane's samples
    dy_pos_t                     x4;      // in that plane's 4-sample units
    dy_pos_t                     y4;
    dy_mode_t                    mode;
    dy_sample_t [RegionSize-1:0] bottom;
    dy_sample_t [RegionSize-1:0] right;
  } dy_nbr_commit_t;

  // ===========================================================================
  // Predictor
  // ===========================================================================

  typedef enum logic [1:0] {
    PassRmd    = 2'd0,   // SATD of one candidate, 4x4 covers two
    PassRdo    = 2'd1,   // prediction of a shortlisted 16x16 or 32x32 mode
    PassChroma = 2'd2    // chroma prediction of one candidate and plane
  } dy_pass_kind_e;

  typedef struct packed {
    dy_tile_t      tile;
    dy_pass_kind_e kind;
    dy_level_t     level;
    dy_pos_t       x4;
    dy_pos_t       y4;
    dy_plane_e     plane;
    dy_cand_idx_t  cand;   // list index, RDO slot or chroma candidate
    dy_mode_t      mode;   // RDO and chroma passes
    logic [1:0]    strip;  // 8-row strip of a 32x32
    logic          last;   // last pass of this PU's RMD
    dy_epoch_t     epoch;
  } dy_pass_t;

  // RMD outcome of one luma PU
  typedef struct packed {
    dy_tile_t                      tile;
    dy_level_t                     level;
    dy_pos_t                       x4;
    dy_pos_t                       y4;
    dy_epoch_t                     epoch;
    dy_cand_idx_t [MaxRdoCand-1:0] short_idx;
    dy_mode_t [MaxRdoCand-1:0]     short_mode;
    dy_mode_t [2:0]                mpm;
  } dy_rmd_rsp_t;

  // Prediction samples written into the RDO prediction buffers
  typedef struct packed {
    dy_tile_t                     tile;
    dy_pass_kind_e                kind;
    dy_level_t                    level;
    dy_plane_e                    plane;
    dy_cand_idx_t                 cand;
    logic [4:0]                   beat;     // 32-sample beat in the block
    logic                         pair;     // 4x4 list entry cand + 1 in samples 16..31
    dy_sample_t [PredSamples-1:0] samples;  // raster over the block
  } dy_pred_wr_t;

  // ===========================================================================
  // RDO datapath
  // ===========================================================================

  typedef struct packed {
    dy_tile_t     tile;
    dy_plane_e    plane;
    dy_level_t    level;      // TU size in the plane's samples
    dy_pos_t      x4;         // in the plane's 4-sample units
    dy_pos_t      y4;
    dy_cand_idx_t pred_slot;  // which prediction buffer entry
    logic         rdo_cand;   // held-set index
    dy_mode_t     mode;       // selects DST and the scan
    dy_qp_prime_t qp_prime;
    dy_lambda_t   lambda;
    dy_bits_t     mode_bits;
    dy_epoch_t    epoch;
  } dy_rdo_req_t;

  typedef struct packed {
    dy_tile_t  tile;
    dy_plane_e plane;
    dy_level_t level;
    dy_pos_t   x4;
    dy_pos_t   y4;
    logic      rdo_cand;
    dy_epoch_t epoch;
    dy_sse_t   sse;
    dy_bits_t  bits;      // TU rate plus mode bits
    dy_cost_t  cost;
    logic      cbf;
  } dy_rdo_rsp_t;

  // Recon beat and coefficient beat of the same number, before the response
  typedef struct packed {
    dy_tile_t                     tile;
    dy_plane_e                    plane;
    dy_level_t                    level;
    dy_pos_t                      x4;
    dy_pos_t                      y4;
    logic                         rdo_cand;
    dy_epoch_t                    epoch;
    logic [5:0]                   beat;      // 16-entry beat in the TU
    dy_sample_t [LaneSamples-1:0] recon;     // raster over the TU
    dy_coef_t [LaneSamples-1:0]   coef;      // levels in scan order
  } dy_rdo_data_t;

  // ===========================================================================
  // Region hand-off to the packer
  // ===========================================================================

  // Per 8x8 block of a region, z-order
  typedef struct packed {
    logic            in_pic;
    logic            cu_origin;
    logic [1:0]      log2_size_m3;  // 0: 8, 1: 16, 2: 32
    logic            part_nxn;
    dy_mode_t [3:0]  luma_mode;
    logic [3:0]      cbf_luma;
    logic            cbf_cb;
    logic            cbf_cr;
    logic [2:0]      chroma_ipm;    // intra_chroma_pred_mode, 0 or 4
    dy_mode_t        chroma_mode;
    logic [3:0][1:0] mpm_idx;
    logic [3:0]      mpm_flag;
    logic [3:0][4:0] rem_mode;
  } dy_blk_info_t;

  typedef struct packed {
    dy_tile_t            tile;
    logic                buffer;    // region store buffer holding it
    dy_ctu_coord_t       ctu_x;
    dy_ctu_coord_t       ctu_y;
    dy_qp_t              qp;
    logic [1:0]          region;
    logic                first;     // first region of the CTU
    logic                last;      // last region of the CTU
    logic                ctu_last;  // last CTU of the tile
    logic                split32;
    logic [3:0]          split16;
    dy_blk_info_t [15:0] blk;
  } dy_region_info_t;

  // Region store read, answered one cycle later. A coefficient read returns
  // scan positions 16*beat to 16*beat+15 of the TU at (x4, y4) of size level.
  // A recon read returns samples 4*x4 to 4*x4+15 of row 4*y4+beat[1:0].
  // Positions are region-relative, in the plane's 4-sample units.
  typedef struct packed {
    dy_tile_t   tile;
    logic       buffer;
    logic       is_coef;
    dy_plane_e  plane;
    dy_level_t  level;
    logic [2:0] x4;
    logic [2:0] y4;
    logic [5:0] beat;
  } dy_region_rd_t;

  typedef struct packed {logic [LaneSamples-1:0][CoefWidth-1:0] data;} dy_region_rd_rsp_t;

  // ===========================================================================
  // External bus structs, default widths
  // ===========================================================================

  typedef struct packed {
    logic [ApbAddrWidth-1:0] paddr;
    logic [2:0]              pprot;
    logic                    psel;
    logic                    penable;
    logic                    pwrite;
    logic [ApbDataWidth-1:0] pwdata;
    logic [3:0]              pstrb;
  } dy_apb_req_t;

  typedef struct packed {
    logic                    pready;
    logic [ApbDataWidth-1:0] prdata;
    logic                    pslverr;
  } dy_apb_rsp_t;

  typedef struct packed {
    logic [TagWidth-1:0]  id;
    logic [AddrWidth-1:0] addr;
    logic [7:0]           len;
    logic [2:0]           size;
    logic [1:0]           burst;
    logic                 lock;
    logic [3:0]           cache;
    logic [2:0]           prot;
    logic [3:0]           qos;
  } dy_axi_ar_t;

  typedef struct packed {
    dy_axi_ar_t ar;
    logic       ar_valid;
    logic       r_ready;
  } dy_axi_req_t;

  typedef struct packed {
    logic [TagWidth-1:0]    id;
    logic [StreamWidth-1:0] data;
    logic [1:0]             resp;
    logic                   last;
  } dy_axi_r_t;

  typedef struct packed {
    logic      ar_ready;
    dy_axi_r_t r;
    logic      r_valid;
  } dy_axi_rsp_t;

  typedef struct packed {
    logic [StreamWidth-1:0] tdata;
    logic                   tlast;
    logic [1:0]             tdest;
    logic [0:0]             tuser;
    logic                   tvalid;
  } dy_axis_req_t;

  typedef struct packed {logic tready;} dy_axis_rsp_t;

  localparam logic [1:0] AxiRespOkay = 2'b00;
  localparam logic [1:0] AxiRespSlverr = 2'b10;
  localparam logic [1:0] AxiRespDecerr = 2'b11;
  localparam logic [1:0] AxiBurstIncr = 2'b01;

  // ===========================================================================
  // Fetch read bursts
  // ===========================================================================

  // Read burst in flight, queued in issue order
  typedef struct packed {
    logic       qpmap;      // QP-map beat, else plane samples
    dy_tile_t   tile;
    logic       half;
    dy_plane_e  plane;
    logic [5:0] row;        // row in the CTU plane
    logic [2:0] beat;       // first beat in the row
    logic [2:0] len;        // beats minus one
    logic       group_end;  // ends row 3 of a 4-row group
    logic       ctu_end;    // ends the CTU
    logic [3:0] width8;     // in-picture luma width, 8-sample units
    logic [3:0] byte_sel;   // QP byte in the beat
    dy_addr_t   addr;
  } dy_fetch_burst_t;

endpackage
