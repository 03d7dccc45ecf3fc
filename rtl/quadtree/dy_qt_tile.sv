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
    input  logic         orig_next_ready_i,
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

    // RDO datapath, one request channel per lane
    output logic         [RdoLanes-1:0] rdo_req_valid_o,
    input  logic         [RdoLanes-1:0] rdo_req_ready_i,
    output dy_rdo_req_t  [RdoLanes-1:0] rdo_req_o,
    input  logic         [RdoLanes-1:0] rdo_data_valid_i,
    input  dy_rdo_data_t [RdoLanes-1:0] rdo_data_i,
    input  logic         [RdoLanes-1:0] rdo_rsp_valid_i,
    input  dy_rdo_rsp_t  [RdoLanes-1:0] rdo_rsp_i,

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

  typedef enum logic [2:0] {
    StIdle,
    StCtuWait,
    StCtuStart,
    StCtuRate,
    StRegion,
    StWalk,
    StRegionDone,
    StCtuDone
  } state_e;

  // ===========================================================================
  // CTU context
  // ===========================================================================

  dy_ctu_info_t info_q;
  dy_ctu_ctx_t  ctx_q;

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
    int unsigned index;
    if (qp < 0) begin
      index = 0;
    end else begin
      index = (int'(qp) > 51) ? 51 : int'(qp);
    end
    return index;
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

  // ===========================================================================
  // Chain state
  // ===========================================================================

  state_e                              state_q;
  logic           [          1:0]      region_q;
  logic                                buffer_q;
  logic                                luma_seq_q;
  logic                                orig_seq;
  logic                                orig_guard;
  logic                                hand_idle;
  logic           [          1:0]      buf_busy;
  logic                                chroma_buffer;
  dy_blk_info_t   [         15:0]      chroma_blk;
  logic           [          3:0]      present;
  logic           [          1:0]      chroma_copies_q;
  dy_cost_t                            split_cost_q;
  dy_cost_t                            part_cost_q;
  dy_cost_t       [          1:0]      split_part_q;
  dy_cost_t       [          1:0]      part_part_q;

  // ===========================================================================
  // Walk signals
  // ===========================================================================

  logic                                walk_start;
  logic                                walk_done;
  logic                                luma_gate;
  logic           [NumLevels-1:0]      eng_rdo_valid;
  logic           [NumLevels-1:0]      eng_rdo_ready;
  dy_rdo_req_t    [NumLevels-1:0]      eng_rdo_req;
  dy_epoch_t      [NumLevels-1:0]      eng_epoch;
  logic           [NumLevels-1:0]      eng_collect;
  logic           [NumLevels-1:0]      eng_bank;
  logic           [          4:0]      chain_edge_set;
  logic                                chain_copy_valid;
  logic           [          4:0]      chain_copy_set;
  dy_level_t                           chain_copy_level;
  logic           [          2:0]      chain_copy_x4;
  logic           [          2:0]      chain_copy_y4;
  logic                                node_split;
  logic                                node_unsplit;
  dy_level_t                           node_level;
  logic           [          1:0]      node16;
  logic           [          3:0]      node_blk;
  dy_mode_t                            node_mode;
  logic                                node_cbf;
  logic                                node_flag;
  logic           [          1:0]      node_idx;
  logic           [          4:0]      node_rem;
  dy_mode_t       [          3:0]      pu_mode;
  logic           [          3:0]      pu_cbf;
  logic           [          3:0]      pu_flag;
  logic           [          3:0][1:0] pu_idx;
  logic           [          3:0][4:0] pu_rem;

  // ===========================================================================
  // Chroma controller
  // ===========================================================================

  logic                                chroma_start;
  logic                                chroma_done;
  logic                                chroma_idle;
  logic                                chroma_open_valid;
  logic                                chroma_open_ready;
  dy_nbr_open_t                        chroma_open;
  logic                                chroma_commit_valid;
  logic                                chroma_commit_ready;
  dy_nbr_commit_t                      chroma_commit;
  logic           [          4:0]      chroma_edge_set;
  logic                                chroma_rdo_valid;
  logic                                chroma_rdo_ready;
  dy_rdo_req_t                         chroma_rdo_req;
  logic                                chroma_collect;
  logic                                chroma_rsp_lane;
  logic                                chroma_copy_valid;
  logic                                chroma_copy_ready;
  logic           [          4:0]      chroma_copy_set;
  dy_plane_e                           chroma_copy_plane;
  dy_level_t                           chroma_copy_level;
  logic           [          2:0]      chroma_copy_x4;
  logic           [          2:0]      chroma_copy_y4;
  logic                                chroma_info_we;
  logic           [          3:0]      chroma_info_blk;
  logic                                chroma_info_cbf_cb;
  logic                                chroma_info_cbf_cr;
  logic           [          2:0]      chroma_info_ipm;
  dy_mode_t                            chroma_info_mode;
  logic                                open_done_chroma;

  // Chroma of one CU runs in one RDO lane, so one lane at a time answers it
  assign chroma_rsp_lane = rdo_rsp_valid_i[RdoLaneLarge]
                        && (rdo_rsp_i[RdoLaneLarge].tile == dy_tile_t'(Tile))
                        && (rdo_rsp_i[RdoLaneLarge].plane != PlaneY);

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
      .rdo_rsp_valid_i  (rdo_rsp_valid_i[chroma_rsp_lane]),
      .rdo_rsp_i        (rdo_rsp_i[chroma_rsp_lane]),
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

  logic       [  RdoLanes-1:0]      data_we;
  logic       [  RdoLanes-1:0][4:0] data_set;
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

  // Stale results are dropped here, before any buffer write
  always_comb begin
    data_we  = '0;
    data_set = '0;
    for (int lane = 0; lane < RdoLanes; lane++) begin
      if (rdo_data_valid_i[lane] && (rdo_data_i[lane].tile == dy_tile_t'(Tile))) begin
        if (rdo_data_i[lane].plane == PlaneY) begin
          data_we[lane]  = eng_collect[rdo_data_i[lane].level]
                        && (rdo_data_i[lane].epoch == eng_epoch[rdo_data_i[lane].level]);
          data_set[lane] = {
            1'b0,
            rdo_data_i[lane].level,
            rdo_data_i[lane].rdo_cand,
            eng_bank[rdo_data_i[lane].level]
          };
        end else begin
          data_we[lane] = chroma_collect;
          data_set[lane] = {
            1'b1, 2'b00, rdo_data_i[lane].rdo_cand, rdo_data_i[lane].plane == PlaneCr
          };
        end
      end
    end
  end

  always_comb begin
    if (chain_copy_valid) begin
      copy_valid  = 1'b1;
      copy_set    = chain_copy_set;
      copy_plane  = PlaneY;
      copy_level  = chain_copy_level;
      copy_x4     = chain_copy_x4;
      copy_y4     = chain_copy_y4;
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
      .chain_edge_set_i     (chain_edge_set),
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
  // Region walk
  // ===========================================================================

  // While chroma of the previous region still holds the current RDO store
  // slot, the luma region reads the next one
  assign luma_gate  = ((luma_seq_q == orig_seq) ? orig_region_ready_i : orig_next_ready_i)
                   && !orig_guard;
  assign walk_start = (state_q == StRegion) && present[region_q] && !buf_busy[buffer_q];

  dy_qt_walk #(
      .Cfg (Cfg),
      .Tile(Tile)
  ) u_walk (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .start_i          (start_i),
      .region_start_i   (walk_start),
      .region_i         (region_q),
      .region_done_o    (walk_done),
      .ctu_px_i         (ctu_px),
      .ctu_py_i         (ctu_py),
      .width_i          (width_i),
      .height_i         (height_i),
      .ctx_i            (ctx_q),
      .weights_i        (weights_i),
      .thresh_i         (thresh_i),
      .split_cost_i     (split_cost_q),
      .part_cost_i      (part_cost_q),
      .luma_gate_i      (luma_gate),
      .open_valid_o     (chain_open_valid),
      .open_ready_i     (chain_open_ready),
      .open_o           (chain_open),
      .open_done_i      (chain_open_done),
      .cand_num_i       (cand_num_i),
      .commit_valid_o   (chain_commit_valid),
      .commit_ready_i   (chain_commit_ready),
      .commit_o         (chain_commit),
      .edge_set_o       (chain_edge_set),
      .pass_valid_o     (pass_valid_o[NumLevels-1:0]),
      .pass_o           (pass_o[NumLevels-1:0]),
      .pass_class_o     (pass_class_o[NumLevels-1:0]),
      .pass_burst_o     (pass_burst_o[NumLevels-1:0]),
      .pass_grant_i     (pass_grant_i[NumLevels-1:0]),
      .pass_done_valid_i(pass_done_valid_i),
      .pass_done_i      (pass_done_i),
      .rmd_valid_i      (rmd_valid_i),
      .rmd_i            (rmd_i),
      .rdo_req_valid_o  (eng_rdo_valid),
      .rdo_req_ready_i  (eng_rdo_ready),
      .rdo_req_o        (eng_rdo_req),
      .rdo_rsp_valid_i  (rdo_rsp_valid_i),
      .rdo_rsp_i        (rdo_rsp_i),
      .epoch_o          (eng_epoch),
      .collect_o        (eng_collect),
      .bank_o           (eng_bank),
      .copy_valid_o     (chain_copy_valid),
      .copy_ready_i     (copy_ready),
      .copy_set_o       (chain_copy_set),
      .copy_level_o     (chain_copy_level),
      .copy_x4_o        (chain_copy_x4),
      .copy_y4_o        (chain_copy_y4),
      .retire_i         (retire && !retire_set[4]),
      .retire_level_i   (retire_set[3:2]),
      .retire_bank_i    (retire_set[0]),
      .split_o          (node_split),
      .unsplit_o        (node_unsplit),
      .level_o          (node_level),
      .node16_o         (node16),
      .node_blk_o       (node_blk),
      .mode_o           (node_mode),
      .cbf_o            (node_cbf),
      .mpm_flag_o       (node_flag),
      .mpm_idx_o        (node_idx),
      .rem_o            (node_rem),
      .pu_mode_o        (pu_mode),
      .pu_cbf_o         (pu_cbf),
      .pu_flag_o        (pu_flag),
      .pu_idx_o         (pu_idx),
      .pu_rem_o         (pu_rem)
  );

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
  // Chain sequencer
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= StIdle;
      region_q     <= '0;
      buffer_q     <= 1'b0;
      luma_seq_q   <= 1'b0;
      info_q       <= '0;
      ctx_q        <= '0;
      split_part_q <= '0;
      part_part_q  <= '0;
    end else if (start_i) begin
      state_q    <= StCtuWait;
      ctx_q      <= '0;
      luma_seq_q <= 1'b0;
      buffer_q   <= 1'b0;
    end else begin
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

        // Flag rates are formed once per CTU, from two partial products
        // whose sums settle in StCtuRate, before the walk starts
        StCtuStart: begin
          split_part_q[0] <= dy_cost_t'(64'(ctx_q.lambda) * 64'(weights_i.split[5:0]));
          split_part_q[1] <= dy_cost_t'(64'(ctx_q.lambda) * 64'(weights_i.split[11:6]));
          part_part_q[0]  <= dy_cost_t'(64'(ctx_q.lambda) * 64'(weights_i.part[5:0]));
          part_part_q[1]  <= dy_cost_t'(64'(ctx_q.lambda) * 64'(weights_i.part[11:6]));
          region_q        <= '0;
          state_q         <= StCtuRate;
        end

        StCtuRate: begin
          state_q <= StRegion;
        end

        StRegion: begin
          if (!present[region_q]) begin
            if (region_q == 2'd3) begin
              state_q <= StCtuDone;
            end else begin
              region_q <= region_q + 2'd1;
            end
          end else if (!buf_busy[buffer_q]) begin
            state_q <= StWalk;
          end
        end

        StWalk: begin
          if (walk_done) begin
            state_q <= StRegionDone;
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

  // The partial products change only in StCtuStart, so the sums are
  // registered every cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      split_cost_q <= '0;
      part_cost_q  <= '0;
    end else begin
      split_cost_q <= (split_part_q[0] + (split_part_q[1] << 6)) >> 12;
      part_cost_q  <= (part_part_q[0] + (part_part_q[1] << 6)) >> 12;
    end
  end

  assign ctu_start_o = (state_q == StCtuStart);
  assign ctu_ctx_o = ctx_q;

  // The CTU is given back once its last region has left
  assign ctu_release_o = (state_q == StCtuDone) && hand_idle;

  // ===========================================================================
  // Region records
  // ===========================================================================

  logic [15:0] in_pic;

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
      .new_i          (walk_start),
      .buffer_i       (buffer_q),
      .region_i       (region_q),
      .present_i      (present),
      .in_pic_i       (in_pic),
      .ctu_i          (info_q),
      .split_i        (node_split),
      .unsplit_i      (node_unsplit),
      .level_i        (node_level),
      .node16_i       (node16),
      .node_blk_i     (node_blk),
      .mode_i         (node_mode),
      .cbf_i          (node_cbf),
      .mpm_flag_i     (node_flag),
      .mpm_idx_i      (node_idx),
      .rem_i          (node_rem),
      .pu_mode_i      (pu_mode),
      .pu_cbf_i       (pu_cbf),
      .pu_flag_i      (pu_flag),
      .pu_idx_i       (pu_idx),
      .pu_rem_i       (pu_rem),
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
  // Chroma copies in flight
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chroma_copies_q <= '0;
    end else begin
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
  for (genvar lane = 0; lane < RdoLanes; lane++) begin : g_lane_check
    a_no_stale_write :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      data_we[lane] && (rdo_data_i[lane].plane == PlaneY)
      |-> (rdo_data_i[lane].epoch == eng_epoch[rdo_data_i[lane].level])
          && eng_collect[rdo_data_i[lane].level]);
  end
`endif

endmodule
