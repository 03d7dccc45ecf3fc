// =============================================================================
// dy_qt_tile.sv : node controller of one tile context
// =============================================================================

module dy_qt_tile
  import dy_pkg::*;
#(
    parameter  dy_cfg_t     Cfg           = DyCfg10bit,
    parameter  int unsigned Tile          = 0,
    localparam int unsigned NumReq        = 5,
    localparam int unsigned RowCountWidth = CtuCoordWidth + 1
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                                 start_i,
    input logic             [RowCountWidth-1:0] lead_rows_i,
    input dy_pic_dim_t                          width_i,
    input dy_pic_dim_t                          height_i,
    input dy_weights_t                          weights_i,
    input dy_thresh_set_t                       thresh_i,
    input dy_lambda_entry_t [ NumQpEntries-1:0] lambda_i,

    // Original stores
    input  logic         ctu_valid_i,
    input  dy_ctu_info_t ctu_info_i,
    output logic         ctu_release_o,
    input  logic         orig_region_ready_i,
    output logic         orig_region_release_o,
    output dy_ctu_ctx_t  ctu_ctx_o,
    output logic         ctu_start_o,

    // Neighbor manager
    output logic                                open_valid_o,
    input  logic                                open_ready_i,
    output dy_nbr_open_t                        open_o,
    input  logic                                open_done_i,
    input  logic           [NumLevels-1:0][2:0] cand_num_i,
    output logic                                commit_valid_o,
    input  logic                                commit_ready_i,
    output dy_nbr_commit_t                      commit_o,

    // Scheduler
    output logic        [NumReq-1:0]      pass_valid_o,
    output dy_pass_t    [NumReq-1:0]      pass_o,
    output logic        [NumReq-1:0][1:0] pass_class_o,
    output logic        [NumReq-1:0]      pass_burst_o,
    input  logic        [NumReq-1:0]      pass_grant_i,
    input  logic                          pass_done_valid_i,
    input  dy_pass_t                      pass_done_i,
    input  logic                          rmd_valid_i,
    input  dy_rmd_rsp_t                   rmd_i,

    // RDO datapath
    output logic         rdo_req_valid_o,
    input  logic         rdo_req_ready_i,
    output dy_rdo_req_t  rdo_req_o,
    input  logic         rdo_data_valid_i,
    input  dy_rdo_data_t rdo_data_i,
    input  logic         rdo_rsp_valid_i,
    input  dy_rdo_rsp_t  rdo_rsp_i,

    // Packer
    output logic              out_valid_o,
    input  logic              out_ready_i,
    output dy_region_info_t   out_o,
    input  logic              free_valid_i,
    input  logic              free_buffer_i,
    input  logic              rd_valid_i,
    input  dy_region_rd_t     rd_i,
    output dy_region_rd_rsp_t rd_rsp_o
);

  localparam int unsigned QpBdOffset = 6 * (Cfg.BitDepth - 8);
  localparam int unsigned ChromaReq = 4;

  typedef enum logic [4:0] {
    StIdle,
    StCtuWait,
    StCtuStart,
    StRegion,
    StOpen,
    StOpenWait,
    StPuWait,
    StPuCommit,
    StPuCopy,
    StAdvance,
    StResolve,
    StDrain,
    StNodeCommit,
    StNodeCopy,
    StUp,
    StRegionDone,
    StCtuDone
  } state_e;

  // ===========================================================================
  // CTU context
  // ===========================================================================

  dy_ctu_info_t info_q;
  dy_ctu_ctx_t  ctx_q;
  dy_cost_t     split_cost_q;
  dy_cost_t     part_cost_q;

  function automatic dy_qp_prime_t chroma_qp(dy_qp_t qp);
    int qpi;
    int qpc;
    qpi = int'(qp);
    if (qpi < 30) begin
      qpc = qpi;
    end else if (qpi > 43) begin
      qpc = qpi - 6;
    end else begin
      case (qpi)
        30:      qpc = 29;
        31:      qpc = 30;
        32:      qpc = 31;
        33:      qpc = 32;
        34:      qpc = 33;
        35:      qpc = 33;
        36:      qpc = 34;
        37:      qpc = 34;
        38:      qpc = 35;
        39:      qpc = 35;
        40:      qpc = 36;
        41:      qpc = 36;
        42:      qpc = 37;
        default: qpc = 37;
      endcase
    end
    return dy_qp_prime_t'(qpc + int'(QpBdOffset));
  endfunction

  function automatic int unsigned lambda_index(dy_qp_t qp);
    if (qp < 0) begin
      return 0;
    end
    return (int'(qp) > 51) ? 51 : int'(qp);
  endfunction

  // ===========================================================================
  // Lead between tiles
  // ===========================================================================

  typedef logic [RowCountWidth:0] lead_t;

  logic lead_ok;

  // Row r + 2 waits until the slowest active tile has sent row r
  assign lead_ok = (lead_t'(ctu_info_i.ctu_y) <= (lead_t'(lead_rows_i) + lead_t'(1)));

  // ===========================================================================
  // Geometry
  // ===========================================================================

  dy_pic_dim_t ctu_px;
  dy_pic_dim_t ctu_py;

  assign ctu_px = dy_pic_dim_t'({info_q.ctu_x, 6'b0});
  assign ctu_py = dy_pic_dim_t'({info_q.ctu_y, 6'b0});

  function automatic logic node_absent(dy_pic_dim_t px0, dy_pic_dim_t py0, dy_pos_t x4, dy_pos_t y4,
                                       dy_pic_dim_t width, dy_pic_dim_t height);
    return ((px0 + dy_pic_dim_t'({x4, 2'b00})) >= width)
        || ((py0 + dy_pic_dim_t'({y4, 2'b00})) >= height);
  endfunction

  function automatic logic node_forced(dy_pic_dim_t px0, dy_pic_dim_t py0, dy_pos_t x4, dy_pos_t y4,
                                       dy_level_t level, dy_pic_dim_t width, dy_pic_dim_t height);
    dy_pic_dim_t size;
    size = dy_pic_dim_t'(4) << level;
    return ((px0 + dy_pic_dim_t'({x4, 2'b00}) + size) > width)
        || ((py0 + dy_pic_dim_t'({y4, 2'b00}) + size) > height);
  endfunction

  function automatic logic [3:0] blk_index(logic [1:0] x8, logic [1:0] y8);
    return {y8[1], x8[1], y8[0], x8[0]};
  endfunction

  // ===========================================================================
  // Chain state
  // ===========================================================================

  state_e                            state_q;
  logic         [          1:0]      region_q;
  logic                              buffer_q;
  logic                              luma_seq_q;
  logic                              orig_seq;
  logic                              orig_guard;
  logic                              hand_idle;
  logic         [          1:0]      buf_busy;
  logic                              chroma_buffer;
  dy_blk_info_t [         15:0]      chroma_blk;
  logic         [          3:0]      present;

  dy_level_t                         open_level_q;
  dy_pos_t                           open_x4_q;
  dy_pos_t                           open_y4_q;
  dy_level_t                         act_q;
  dy_cost_t                          node_cost_q;

  dy_pos_t      [NumLevels-1:0]      node_x4_q;
  dy_pos_t      [NumLevels-1:0]      node_y4_q;
  logic         [NumLevels-1:0]      node_open_q;
  logic         [NumLevels-1:0]      node_forced_q;
  logic         [NumLevels-1:0][1:0] node_child_q;
  dy_cost_t     [NumLevels-1:0]      node_sum_q;
  dy_cost_t     [NumLevels-1:0]      node_flag_sum_q;
  logic         [NumLevels-1:0]      unsplit_done_q;

  // NxN PUs of the open 8x8
  dy_mode_t     [          3:0]      pu_mode_q;
  logic         [          3:0]      pu_cbf_q;
  logic         [          3:0]      pu_flag_q;
  logic         [          3:0][1:0] pu_idx_q;
  logic         [          3:0][4:0] pu_rem_q;

  // Held set state per level and bank
  logic         [NumLevels-1:0][1:0] claim_q;
  logic         [NumLevels-1:0][1:0] copying_q;
  logic         [          1:0]      chroma_copies_q;

  // ===========================================================================
  // PU engines
  // ===========================================================================

  logic         [NumLevels-1:0]      eng_start;
  logic         [NumLevels-1:0]      eng_abort;
  logic         [NumLevels-1:0]      eng_gate;
  logic         [NumLevels-1:0]      eng_claim;
  logic         [NumLevels-1:0]      eng_rdo_valid;
  logic         [NumLevels-1:0]      eng_rdo_ready;
  dy_rdo_req_t  [NumLevels-1:0]      eng_rdo_req;
  dy_epoch_t    [NumLevels-1:0]      eng_epoch;
  logic         [NumLevels-1:0]      eng_collect;
  logic         [NumLevels-1:0]      eng_bank;
  logic         [NumLevels-1:0]      eng_idle;
  logic         [NumLevels-1:0]      eng_done;
  dy_cost_t     [NumLevels-1:0]      eng_cost;
  logic         [NumLevels-1:0]      eng_cand;
  dy_mode_t     [NumLevels-1:0]      eng_mode;
  logic         [NumLevels-1:0]      eng_cbf;
  logic         [NumLevels-1:0]      eng_flag;
  logic         [NumLevels-1:0][1:0] eng_idx;
  logic         [NumLevels-1:0][4:0] eng_rem;
  logic         [NumLevels-1:0]      eng_chain;
  logic                              luma_gate;

  // The next region's luma may open and run RMD passes, but its RDO requests
  // wait until the original store has moved on to that region
  assign luma_gate = orig_region_ready_i && (luma_seq_q == orig_seq) && !orig_guard;

  always_comb begin
    eng_chain[0] = 1'b1;
    eng_chain[1] = 1'b1;
    eng_chain[2] = (thresh_i.th16 != '0) || (node_open_q[2] && (node_child_q[2] == 2'd3));
    eng_chain[3] = (thresh_i.th32 != '0);
    for (int l = 0; l < NumLevels; l++) begin
      eng_gate[l] = luma_gate && !claim_q[l][eng_bank[l]] && !copying_q[l][eng_bank[l]];
    end
    pass_burst_o[NumLevels-1:0] = 4'b0010;
  end

  for (genvar l = 0; l < NumLevels; l++) begin : g_pu
    dy_qt_pu #(
        .Cfg  (Cfg),
        .Tile (Tile),
        .Level(l)
    ) u_pu (
        .clk_i            (clk_i),
        .rst_ni           (rst_ni),
        .start_i          (eng_start[l]),
        .x4_i             (open_x4_q),
        .y4_i             (open_y4_q),
        .abort_i          (eng_abort[l]),
        .cand_num_i       (cand_num_i[l]),
        .ctx_i            (ctx_q),
        .weights_i        (weights_i),
        .chain_class_i    (eng_chain[l]),
        .pass_valid_o     (pass_valid_o[l]),
        .pass_o           (pass_o[l]),
        .pass_class_o     (pass_class_o[l]),
        .pass_grant_i     (pass_grant_i[l]),
        .pass_done_valid_i(pass_done_valid_i),
        .pass_done_i      (pass_done_i),
        .rmd_valid_i      (rmd_valid_i),
        .rmd_i            (rmd_i),
        .rdo_gate_i       (eng_gate[l]),
        .bank_claim_o     (eng_claim[l]),
        .rdo_req_valid_o  (eng_rdo_valid[l]),
        .rdo_req_ready_i  (eng_rdo_ready[l]),
        .rdo_req_o        (eng_rdo_req[l]),
        .rdo_rsp_valid_i  (rdo_rsp_valid_i),
        .rdo_rsp_i        (rdo_rsp_i),
        .epoch_o          (eng_epoch[l]),
        .collect_o        (eng_collect[l]),
        .bank_o           (eng_bank[l]),
        .idle_o           (eng_idle[l]),
        .done_o           (eng_done[l]),
        .cost_o           (eng_cost[l]),
        .cand_o           (eng_cand[l]),
        .mode_o           (eng_mode[l]),
        .cbf_o            (eng_cbf[l]),
        .mpm_flag_o       (eng_flag[l]),
        .mpm_idx_o        (eng_idx[l]),
        .rem_o            (eng_rem[l])
    );
  end

  // ===========================================================================
  // Chroma controller
  // ===========================================================================

  logic                 chroma_start;
  logic                 chroma_done;
  logic                 chroma_idle;
  logic                 chroma_open_valid;
  logic                 chroma_open_ready;
  dy_nbr_open_t         chroma_open;
  logic                 chroma_commit_valid;
  logic                 chroma_commit_ready;
  dy_nbr_commit_t       chroma_commit;
  logic           [4:0] chroma_edge_set;
  logic                 chroma_rdo_valid;
  logic                 chroma_rdo_ready;
  dy_rdo_req_t          chroma_rdo_req;
  logic                 chroma_collect;
  logic                 chroma_copy_valid;
  logic                 chroma_copy_ready;
  logic           [4:0] chroma_copy_set;
  dy_plane_e            chroma_copy_plane;
  dy_level_t            chroma_copy_level;
  logic           [2:0] chroma_copy_x4;
  logic           [2:0] chroma_copy_y4;
  logic                 chroma_info_we;
  logic           [3:0] chroma_info_blk;
  logic                 chroma_info_cbf_cb;
  logic                 chroma_info_cbf_cr;
  logic           [2:0] chroma_info_ipm;
  dy_mode_t             chroma_info_mode;
  logic                 open_done_chroma;

  dy_qt_chroma #(
      .Tile(Tile)
  ) u_chroma (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .start_i          (chroma_start),
      .region_x_i       (region_q[0]),
      .region_y_i       (region_q[1]),
      .blk_i            (chroma_blk),
      .ctx_i            (ctx_q),
      .w_dm_i           (weights_i.chroma_dm),
      .w_other_i        (weights_i.chroma_other),
      .done_o           (chroma_done),
      .idle_o           (chroma_idle),
      .open_valid_o     (chroma_open_valid),
      .open_ready_i     (chroma_open_ready),
      .open_o           (chroma_open),
      .open_done_i      (open_done_chroma),
      .commit_valid_o   (chroma_commit_valid),
      .commit_ready_i   (chroma_commit_ready),
      .commit_o         (chroma_commit),
      .edge_set_o       (chroma_edge_set),
      .pass_valid_o     (pass_valid_o[ChromaReq]),
      .pass_o           (pass_o[ChromaReq]),
      .pass_grant_i     (pass_grant_i[ChromaReq]),
      .pass_done_valid_i(pass_done_valid_i),
      .pass_done_i      (pass_done_i),
      .rdo_gate_i       (orig_region_ready_i && (chroma_copies_q == '0) && !orig_guard),
      .rdo_req_valid_o  (chroma_rdo_valid),
      .rdo_req_ready_i  (chroma_rdo_ready),
      .rdo_req_o        (chroma_rdo_req),
      .rdo_rsp_valid_i  (rdo_rsp_valid_i),
      .rdo_rsp_i        (rdo_rsp_i),
      .collect_o        (chroma_collect),
      .copy_valid_o     (chroma_copy_valid),
      .copy_ready_i     (chroma_copy_ready),
      .copy_set_o       (chroma_copy_set),
      .copy_plane_o     (chroma_copy_plane),
      .copy_level_o     (chroma_copy_level),
      .copy_x4_o        (chroma_copy_x4),
      .copy_y4_o        (chroma_copy_y4),
      .info_we_o        (chroma_info_we),
      .info_blk_o       (chroma_info_blk),
      .info_cbf_cb_o    (chroma_info_cbf_cb),
      .info_cbf_cr_o    (chroma_info_cbf_cr),
      .info_ipm_o       (chroma_info_ipm),
      .info_mode_o      (chroma_info_mode)
  );

  assign pass_class_o[ChromaReq] = 2'd3;
  assign pass_burst_o[ChromaReq] = 1'b0;

  // ===========================================================================
  // Region store
  // ===========================================================================

  logic                             data_we;
  logic       [           4:0]      data_set;
  logic       [           4:0]      edge_set;
  dy_sample_t [RegionSize-1:0]      edge_bottom;
  dy_sample_t [RegionSize-1:0]      edge_right;
  logic                             copy_valid;
  logic                             copy_ready;
  logic       [           4:0]      copy_set;
  dy_plane_e                        copy_plane;
  dy_level_t                        copy_level;
  logic       [           2:0]      copy_x4;
  logic       [           2:0]      copy_y4;
  logic                             copy_buffer;
  logic                             retire;
  // The candidate bit of a retired set does not change the bank state
  /* verilator lint_off UNUSEDSIGNAL */
  logic       [           4:0]      retire_set;
  /* verilator lint_on UNUSEDSIGNAL */
  logic       [           1:0][7:0] copy_count;
  logic                             chain_copy_valid;

  // Stale results are dropped here, before any buffer write
  always_comb begin
    data_we  = 1'b0;
    data_set = '0;
    if (rdo_data_valid_i && (rdo_data_i.tile == dy_tile_t'(Tile))) begin
      if (rdo_data_i.plane == PlaneY) begin
        data_we  = eng_collect[rdo_data_i.level] && (rdo_data_i.epoch == eng_epoch[rdo_data_i.level]);
        data_set = {1'b0, rdo_data_i.level, rdo_data_i.rdo_cand, eng_bank[rdo_data_i.level]};
      end else begin
        data_we  = chroma_collect;
        data_set = {1'b1, 2'b00, rdo_data_i.rdo_cand, rdo_data_i.plane == PlaneCr};
      end
    end
  end

  assign chain_copy_valid = (state_q inside {StPuCopy, StNodeCopy});

  always_comb begin
    if (chain_copy_valid) begin
      copy_valid  = 1'b1;
      copy_set    = {1'b0, act_q, eng_cand[act_q], eng_bank[act_q]};
      copy_plane  = PlaneY;
      copy_level  = act_q;
      copy_x4     = node_x4_q[act_q][2:0];
      copy_y4     = node_y4_q[act_q][2:0];
      copy_buffer = buffer_q;
    end else begin
      copy_valid  = chroma_copy_valid;
      copy_set    = chroma_copy_set;
      copy_plane  = chroma_copy_plane;
      copy_level  = chroma_copy_level;
      copy_x4     = chroma_copy_x4;
      copy_y4     = chroma_copy_y4;
      copy_buffer = chroma_buffer;
    end
  end

  assign chroma_copy_ready = copy_ready && !chain_copy_valid;

  dy_qt_store #(
      .Cfg(Cfg)
  ) u_store (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .data_we_i    (data_we),
      .data_set_i   (data_set),
      .data_i       (rdo_data_i),
      .edge_set_i   (edge_set),
      .edge_bottom_o(edge_bottom),
      .edge_right_o (edge_right),
      .copy_valid_i (copy_valid),
      .copy_ready_o (copy_ready),
      .copy_set_i   (copy_set),
      .copy_plane_i (copy_plane),
      .copy_level_i (copy_level),
      .copy_x4_i    (copy_x4),
      .copy_y4_i    (copy_y4),
      .copy_buffer_i(copy_buffer),
      .retire_o     (retire),
      .retire_set_o (retire_set),
      .copy_count_o (copy_count),
      .rd_valid_i   (rd_valid_i),
      .rd_i         (rd_i),
      .rd_rsp_o     (rd_rsp_o)
  );

  // ===========================================================================
  // Tile channels
  // ===========================================================================

  logic           chain_open_valid;
  logic           chain_open_ready;
  logic           chain_open_done;
  dy_nbr_open_t   chain_open;
  logic           chain_commit_valid;
  logic           chain_commit_ready;
  dy_nbr_commit_t chain_commit;

  assign chain_open_valid   = (state_q == StOpen);
  assign chain_commit_valid = (state_q inside {StPuCommit, StNodeCommit});

  always_comb begin
    chain_open         = '0;
    chain_open.tile    = dy_tile_t'(Tile);
    chain_open.level   = open_level_q;
    chain_open.x4      = open_x4_q;
    chain_open.y4      = open_y4_q;

    chain_commit       = '0;
    chain_commit.tile  = dy_tile_t'(Tile);
    chain_commit.plane = PlaneY;
    chain_commit.level = act_q;
    chain_commit.x4    = node_x4_q[act_q];
    chain_commit.y4    = node_y4_q[act_q];
    chain_commit.mode  = eng_mode[act_q];
  end

  dy_qt_link u_link (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .chain_open_valid_i   (chain_open_valid),
      .chain_open_ready_o   (chain_open_ready),
      .chain_open_i         (chain_open),
      .chain_open_done_o    (chain_open_done),
      .chroma_open_valid_i  (chroma_open_valid),
      .chroma_open_ready_o  (chroma_open_ready),
      .chroma_open_i        (chroma_open),
      .chroma_open_done_o   (open_done_chroma),
      .open_valid_o         (open_valid_o),
      .open_ready_i         (open_ready_i),
      .open_o               (open_o),
      .open_done_i          (open_done_i),
      .chain_commit_valid_i (chain_commit_valid),
      .chain_commit_ready_o (chain_commit_ready),
      .chain_commit_i       (chain_commit),
      .chain_edge_set_i     ({1'b0, act_q, eng_cand[act_q], eng_bank[act_q]}),
      .chroma_commit_valid_i(chroma_commit_valid),
      .chroma_commit_ready_o(chroma_commit_ready),
      .chroma_commit_i      (chroma_commit),
      .chroma_edge_set_i    (chroma_edge_set),
      .edge_set_o           (edge_set),
      .edge_bottom_i        (edge_bottom),
      .edge_right_i         (edge_right),
      .commit_valid_o       (commit_valid_o),
      .commit_ready_i       (commit_ready_i),
      .commit_o             (commit_o),
      .luma_rdo_valid_i     (eng_rdo_valid),
      .luma_rdo_ready_o     (eng_rdo_ready),
      .luma_rdo_i           (eng_rdo_req),
      .chroma_rdo_valid_i   (chroma_rdo_valid),
      .chroma_rdo_ready_o   (chroma_rdo_ready),
      .chroma_rdo_i         (chroma_rdo_req),
      .rdo_req_valid_o      (rdo_req_valid_o),
      .rdo_req_ready_i      (rdo_req_ready_i),
      .rdo_req_o            (rdo_req_o)
  );

  // ===========================================================================
  // Early resolution
  // ===========================================================================

  logic       [NumLevels-1:0] early;
  dy_thresh_t [NumLevels-1:0] thresh;
  dy_cost_t   [NumLevels-1:0] flag_cost;
  logic                       early_any;
  dy_level_t                  early_level;

  assign thresh    = {thresh_i.th32, thresh_i.th16, thresh_i.th8, dy_thresh_t'(0)};
  assign flag_cost = {split_cost_q, split_cost_q, part_cost_q, dy_cost_t'(0)};

  // The split cost of a node is kept with its flag rate already added, so
  // every stop and split test is a single compare

  always_comb begin
    early       = '0;
    early_any   = 1'b0;
    early_level = Level8;
    for (int l = 1; l < NumLevels; l++) begin
      early[l] = node_open_q[l] && !node_forced_q[l] && unsplit_done_q[l]
              && (((thresh[l] != '0) && (eng_cost[l] < dy_cost_t'(thresh[l])))
               || (node_flag_sum_q[l] >= eng_cost[l]));
      if (early[l]) begin
        early_any   = 1'b1;
        early_level = dy_level_t'(l);
      end
    end
  end

  // ===========================================================================
  // Region presence
  // ===========================================================================

  always_comb begin
    for (int r = 0; r < 4; r++) begin
      present[r] = !node_absent(ctu_px, ctu_py, dy_pos_t'({r[0], 3'b000}),
                                dy_pos_t'({r[1], 3'b000}), width_i, height_i);
    end
  end

  // ===========================================================================
  // Node resolution
  // ===========================================================================

  logic res_escalate;
  logic res_forced;
  logic res_ready;
  logic res_split;
  logic res_unsplit;
  logic split_wins;

  // Ties and a fired threshold keep the unsplit candidate
  assign split_wins   = (node_flag_sum_q[act_q] < eng_cost[act_q])
                     && !((thresh[act_q] != '0) && (eng_cost[act_q] < dy_cost_t'(thresh[act_q])));
  assign res_escalate = (state_q == StResolve) && early_any && (early_level > act_q);
  assign res_forced = (state_q == StResolve) && !res_escalate && node_forced_q[act_q];
  assign res_ready    = (state_q == StResolve) && !res_escalate && !node_forced_q[act_q]
                     && unsplit_done_q[act_q];
  assign res_split = res_ready && split_wins;
  assign res_unsplit = res_ready && !split_wins;

  // ===========================================================================
  // Chain sequencer
  // ===========================================================================

  logic [1:0] next_child;
  dy_pos_t    child_x4;
  dy_pos_t    child_y4;
  dy_pos_t    half;

  assign next_child = node_child_q[act_q] + 2'd1;
  assign half       = dy_pos_t'(1) << (act_q - 2'd1);
  assign child_x4   = node_x4_q[act_q] + (next_child[0] ? half : '0);
  assign child_y4   = node_y4_q[act_q] + (next_child[1] ? half : '0);

  always_comb begin
    eng_start = '0;
    eng_abort = '0;
    if ((state_q == StOpenWait) && chain_open_done) begin
      for (int l = 1; l < NumLevels; l++) begin
        eng_start[l] = (l <= int'(open_level_q)) &&
            !node_forced(ctu_px, ctu_py, open_x4_q, open_y4_q, dy_level_t'(l), width_i, height_i);
      end
      eng_start[0] = 1'b1;
    end
    if ((state_q inside {StPuWait, StAdvance, StResolve}) && early_any) begin
      for (int l = 0; l < NumLevels; l++) begin
        eng_abort[l] = (l < int'(early_level));
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q         <= StIdle;
      region_q        <= '0;
      buffer_q        <= 1'b0;
      luma_seq_q      <= 1'b0;
      open_level_q    <= Level32;
      open_x4_q       <= '0;
      open_y4_q       <= '0;
      act_q           <= Level4;
      node_cost_q     <= '0;
      node_x4_q       <= '0;
      node_y4_q       <= '0;
      node_open_q     <= '0;
      node_forced_q   <= '0;
      node_child_q    <= '0;
      node_sum_q      <= '0;
      node_flag_sum_q <= '0;
      unsplit_done_q  <= '0;
      pu_mode_q       <= '0;
      pu_cbf_q        <= '0;
      pu_flag_q       <= '0;
      pu_idx_q        <= '0;
      pu_rem_q        <= '0;
      info_q          <= '0;
      ctx_q           <= '0;
      split_cost_q    <= '0;
      part_cost_q     <= '0;
    end else if (start_i) begin
      state_q    <= StCtuWait;
      ctx_q      <= '0;
      luma_seq_q <= 1'b0;
      buffer_q   <= 1'b0;
    end else begin
      for (int l = 1; l < NumLevels; l++) begin
        if (eng_done[l]) begin
          unsplit_done_q[l] <= 1'b1;
        end
      end

      case (state_q)
        StCtuWait: begin
          if (ctu_valid_i && lead_ok) begin
            info_q            <= ctu_info_i;
            ctx_q.valid       <= 1'b1;
            ctx_q.ctu_x       <= ctu_info_i.ctu_x;
            ctx_q.ctu_y       <= ctu_info_i.ctu_y;
            ctx_q.qp          <= ctu_info_i.qp;
            ctx_q.qp_prime_y  <= dy_qp_prime_t'(int'(ctu_info_i.qp) + int'(QpBdOffset));
            ctx_q.qp_prime_c  <= chroma_qp(ctu_info_i.qp);
            ctx_q.lambda      <= lambda_i[lambda_index(ctu_info_i.qp)].lambda;
            ctx_q.lambda_satd <= lambda_i[lambda_index(ctu_info_i.qp)].lambda_satd;
            state_q           <= StCtuStart;
          end
        end

        // Flag rates are formed once per CTU
        StCtuStart: begin
          split_cost_q <= dy_cost_t'((64'(ctx_q.lambda) * 64'(weights_i.split)) >> 12);
          part_cost_q  <= dy_cost_t'((64'(ctx_q.lambda) * 64'(weights_i.part)) >> 12);
          region_q     <= '0;
          state_q      <= StRegion;
        end

        StRegion: begin
          if (!present[region_q]) begin
            if (region_q == 2'd3) begin
              state_q <= StCtuDone;
            end else begin
              region_q <= region_q + 2'd1;
            end
          end else if (!buf_busy[buffer_q]) begin
            state_q      <= StOpen;
            open_level_q <= Level32;
            open_x4_q    <= dy_pos_t'({region_q[0], 3'b000});
            open_y4_q    <= dy_pos_t'({region_q[1], 3'b000});
          end
        end

        StOpen: begin
          if (chain_open_ready) begin
            state_q <= StOpenWait;
          end
        end

        // The capture covers the opened node and its first descendants
        StOpenWait: begin
          if (chain_open_done) begin
            state_q <= StPuWait;
            for (int l = 1; l < NumLevels; l++) begin
              if (l <= int'(open_level_q)) begin
                node_x4_q[l] <= open_x4_q;
                node_y4_q[l] <= open_y4_q;
                node_open_q[l] <= 1'b1;
                node_forced_q[l] <= node_forced(
                    ctu_px, ctu_py, open_x4_q, open_y4_q, dy_level_t'(l), width_i, height_i
                );
                node_child_q[l] <= '0;
                node_sum_q[l] <= '0;
                node_flag_sum_q[l] <= flag_cost[l];
                unsplit_done_q[l] <= 1'b0;
              end
            end
            if (open_level_q != Level4) begin
              node_child_q[0] <= '0;
            end
            node_x4_q[0] <= open_x4_q;
            node_y4_q[0] <= open_y4_q;
          end
        end

        StPuWait: begin
          if (early_any) begin
            state_q <= StDrain;
            act_q   <= early_level;
          end else if (eng_done[0]) begin
            state_q <= StPuCommit;
            act_q   <= Level4;
          end
        end

        StPuCommit: begin
          if (chain_commit_ready) begin
            state_q <= StPuCopy;
          end
        end

        StPuCopy: begin
          if (copy_ready) begin
            pu_mode_q[node_child_q[0]] <= eng_mode[0];
            pu_cbf_q[node_child_q[0]]  <= eng_cbf[0];
            pu_flag_q[node_child_q[0]] <= eng_flag[0];
            pu_idx_q[node_child_q[0]]  <= eng_idx[0];
            pu_rem_q[node_child_q[0]]  <= eng_rem[0];
            node_sum_q[1]              <= node_sum_q[1] + eng_cost[0];
            node_flag_sum_q[1]         <= node_flag_sum_q[1] + eng_cost[0];
            act_q                      <= Level8;
            state_q                    <= StAdvance;
          end
        end

        // Next child of the node at act_q, or its resolution
        StAdvance: begin
          if (early_any) begin
            state_q <= StDrain;
            act_q   <= early_level;
          end else if (node_child_q[act_q] == 2'd3) begin
            state_q <= StResolve;
          end else if (act_q == Level8) begin
            node_child_q[0] <= next_child;
            node_child_q[1] <= next_child;
            open_level_q    <= Level4;
            open_x4_q       <= node_x4_q[1] + dy_pos_t'(next_child[0]);
            open_y4_q       <= node_y4_q[1] + dy_pos_t'(next_child[1]);
            state_q         <= StOpen;
          end else begin
            node_child_q[act_q] <= next_child;
            if (!node_absent(ctu_px, ctu_py, child_x4, child_y4, width_i, height_i)) begin
              open_level_q <= act_q - 2'd1;
              open_x4_q    <= child_x4;
              open_y4_q    <= child_y4;
              state_q      <= StOpen;
            end
          end
        end

        StResolve: begin
          if (res_escalate) begin
            state_q <= StDrain;
            act_q   <= early_level;
          end else if (res_forced) begin
            node_cost_q <= node_sum_q[act_q];
            state_q     <= StUp;
          end else if (res_split) begin
            node_cost_q <= node_flag_sum_q[act_q];
            state_q     <= StUp;
          end else if (res_unsplit) begin
            state_q <= StNodeCommit;
          end
        end

        StDrain: begin
          if ((eng_idle & ((4'b1 << act_q) - 4'b1)) == ((4'b1 << act_q) - 4'b1)) begin
            state_q <= StNodeCommit;
            for (int l = 0; l < NumLevels; l++) begin
              if (l < int'(act_q)) begin
                node_open_q[l] <= 1'b0;
              end
            end
          end
        end

        StNodeCommit: begin
          if (chain_commit_ready) begin
            state_q <= StNodeCopy;
          end
        end

        StNodeCopy: begin
          if (copy_ready) begin
            node_cost_q <= eng_cost[act_q];
            state_q     <= StUp;
          end
        end

        StUp: begin
          node_open_q[act_q] <= 1'b0;
          if (act_q == Level32) begin
            state_q <= StRegionDone;
          end else begin
            node_sum_q[act_q+1]      <= node_sum_q[act_q+1] + node_cost_q;
            node_flag_sum_q[act_q+1] <= node_flag_sum_q[act_q+1] + node_cost_q;
            act_q                    <= act_q + 2'd1;
            state_q                  <= StAdvance;
          end
        end

        // Chroma of the previous region must have left first
        StRegionDone: begin
          if (hand_idle) begin
            luma_seq_q <= !luma_seq_q;
            buffer_q   <= !buffer_q;
            if (region_q == 2'd3) begin
              state_q <= StCtuDone;
            end else begin
              region_q <= region_q + 2'd1;
              state_q  <= StRegion;
            end
          end
        end

        StCtuDone: begin
          if (hand_idle) begin
            ctx_q.valid <= 1'b0;
            state_q     <= info_q.last ? StIdle : StCtuWait;
          end
        end

        default: state_q <= StIdle;
      endcase
    end
  end

  assign ctu_start_o = (state_q == StCtuStart);
  assign ctu_ctx_o = ctx_q;

  // The CTU is given back once its last region has left
  assign ctu_release_o = (state_q == StCtuDone) && hand_idle;

  // ===========================================================================
  // Region records
  // ===========================================================================

  logic [ 1:0] node16;
  logic [ 3:0] node_blk;
  logic [15:0] in_pic;
  logic        region_new;

  assign node16     = {node_y4_q[act_q][2], node_x4_q[act_q][2]};
  assign node_blk   = blk_index(node_x4_q[act_q][2:1], node_y4_q[act_q][2:1]);
  assign region_new = (state_q == StRegion) && present[region_q] && !buf_busy[buffer_q];

  always_comb begin
    for (int b = 0; b < 16; b++) begin
      in_pic[b] = !node_absent(
        ctu_px,
        ctu_py,
        dy_pos_t'({region_q[0], 3'b000}) + dy_pos_t'({b[2], b[0], 1'b0}),
        dy_pos_t'({region_q[1], 3'b000}) + dy_pos_t'({b[3], b[1], 1'b0}),
        width_i,
        height_i
      );
    end
  end

  dy_qt_region #(
      .Tile(Tile)
  ) u_region (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .start_i        (start_i),
      .new_i          (region_new),
      .buffer_i       (buffer_q),
      .region_i       (region_q),
      .present_i      (present),
      .in_pic_i       (in_pic),
      .ctu_i          (info_q),
      .split_i        (res_forced || res_split),
      .unsplit_i      ((state_q == StNodeCopy) && copy_ready),
      .level_i        (act_q),
      .node16_i       (node16),
      .node_blk_i     (node_blk),
      .mode_i         (eng_mode[act_q]),
      .cbf_i          (eng_cbf[act_q]),
      .mpm_flag_i     (eng_flag[act_q]),
      .mpm_idx_i      (eng_idx[act_q]),
      .rem_i          (eng_rem[act_q]),
      .pu_mode_i      (pu_mode_q),
      .pu_cbf_i       (pu_cbf_q),
      .pu_flag_i      (pu_flag_q),
      .pu_idx_i       (pu_idx_q),
      .pu_rem_i       (pu_rem_q),
      .luma_done_i    (state_q == StRegionDone),
      .hand_idle_o    (hand_idle),
      .chroma_start_o (chroma_start),
      .chroma_done_i  (chroma_done),
      .chroma_buffer_o(chroma_buffer),
      .chroma_blk_o   (chroma_blk),
      .info_we_i      (chroma_info_we),
      .info_blk_i     (chroma_info_blk),
      .info_cbf_cb_i  (chroma_info_cbf_cb),
      .info_cbf_cr_i  (chroma_info_cbf_cr),
      .info_ipm_i     (chroma_info_ipm),
      .info_mode_i    (chroma_info_mode),
      .copy_count_i   (copy_count),
      .orig_release_o (orig_region_release_o),
      .orig_seq_o     (orig_seq),
      .orig_guard_o   (orig_guard),
      .buf_busy_o     (buf_busy),
      .out_valid_o    (out_valid_o),
      .out_ready_i    (out_ready_i),
      .out_o          (out_o),
      .free_valid_i   (free_valid_i),
      .free_buffer_i  (free_buffer_i)
  );

  // ===========================================================================
  // Held set bookkeeping
  // ===========================================================================

  logic [NumLevels-1:0] drain_mask;

  assign drain_mask = (4'b1 << act_q) - 4'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      claim_q         <= '0;
      copying_q       <= '0;
      chroma_copies_q <= '0;
    end else begin
      for (int l = 0; l < NumLevels; l++) begin
        if (eng_claim[l]) begin
          claim_q[l][eng_bank[l]] <= 1'b1;
        end
      end

      // A cancelled subtree gives back every set it claimed
      if ((state_q == StDrain) && ((eng_idle & drain_mask) == drain_mask)) begin
        for (int l = 0; l < NumLevels; l++) begin
          if (drain_mask[l]) begin
            claim_q[l] <= '0;
          end
        end
      end

      if (res_split) begin
        claim_q[act_q][eng_bank[act_q]] <= 1'b0;
      end

      if (chain_copy_valid && copy_ready) begin
        claim_q[act_q][eng_bank[act_q]]   <= 1'b0;
        copying_q[act_q][eng_bank[act_q]] <= 1'b1;
      end

      if (retire && !retire_set[4]) begin
        copying_q[retire_set[3:2]][retire_set[0]] <= 1'b0;
      end

      chroma_copies_q <= chroma_copies_q
                       + 2'(chroma_copy_valid && chroma_copy_ready)
                       - 2'(retire && retire_set[4]);
    end
  end



  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_chroma_start_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) chroma_start |-> chroma_idle);

  // Luma results reach a held set only with the live epoch of their level
  a_no_stale_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    data_we && (rdo_data_i.plane == PlaneY)
    |-> (rdo_data_i.epoch == eng_epoch[rdo_data_i.level]) && eng_collect[rdo_data_i.level]);

  a_no_stale_rsp :
  assert property (@(posedge clk_i) disable iff (!rst_ni) eng_done[0] |-> !eng_abort[0]);

  // The capture of an open node precedes every commit inside it
  logic [NumLevels-1:0] ancestors;

  assign ancestors = 4'b1111 << (3'(act_q) + 3'd1);

  a_capture_before_commit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    chain_commit_valid |-> ((node_open_q & ancestors) == ancestors));

  a_engine_start_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (eng_start & ~eng_idle) == '0);


`endif

endmodule
