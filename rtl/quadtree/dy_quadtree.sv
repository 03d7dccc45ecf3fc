// =============================================================================
// dy_quadtree.sv : quadtree controller, held sets and region store
// =============================================================================

module dy_quadtree
  import dy_pkg::*;
#(
    parameter  dy_cfg_t     Cfg           = DyCfg10bit,
    localparam int unsigned RowCountWidth = CtuCoordWidth + 1
) (
    input logic clk_i,
    input logic rst_ni,

    // Only the picture size and the tile counts are needed
    /* verilator lint_off UNUSEDSIGNAL */
    input dy_job_t                             job_i,
    input dy_pic_geom_t                        geom_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input dy_weights_t                         weights_i,
    input dy_thresh_set_t                      thresh_i,
    input dy_lambda_entry_t [NumQpEntries-1:0] lambda_i,
    input logic                                start_i,

    // Complete CTU rows per tile on both output streams
    input logic [NumTiles-1:0][RowCountWidth-1:0] rows_done_i,

    // Original stores
    input  logic         [NumTiles-1:0] ctu_valid_i,
    input  dy_ctu_info_t [NumTiles-1:0] ctu_info_i,
    output logic         [NumTiles-1:0] ctu_release_o,
    input  logic         [NumTiles-1:0] orig_region_ready_i,
    input  logic         [NumTiles-1:0] orig_next_ready_i,
    output logic         [NumTiles-1:0] orig_region_release_o,

    // Neighbor manager
    output dy_ctu_ctx_t    [NumTiles-1:0]                     ctu_ctx_o,
    output logic           [NumTiles-1:0]                     ctu_start_o,
    output logic                                              open_valid_o,
    input  logic                                              open_ready_i,
    output dy_nbr_open_t                                      open_o,
    input  logic           [NumTiles-1:0]                     open_done_i,
    input  logic           [NumTiles-1:0][NumLevels-1:0][2:0] cand_num_i,
    output logic                                              commit_valid_o,
    input  logic                                              commit_ready_i,
    output dy_nbr_commit_t                                    commit_o,

    // Predictor, through the scheduler
    output logic        pass_valid_o,
    input  logic        pass_ready_i,
    output dy_pass_t    pass_o,
    input  logic        pass_done_valid_i,
    input  dy_pass_t    pass_done_i,
    input  logic        rmd_valid_i,
    input  dy_rmd_rsp_t rmd_i,

    // RDO datapath
    output logic         [RdoLanes-1:0] rdo_req_valid_o,
    input  logic         [RdoLanes-1:0] rdo_req_ready_i,
    output dy_rdo_req_t  [RdoLanes-1:0] rdo_req_o,
    input  logic         [RdoLanes-1:0] rdo_data_valid_i,
    input  dy_rdo_data_t [RdoLanes-1:0] rdo_data_i,
    input  logic         [RdoLanes-1:0] rdo_rsp_valid_i,
    input  dy_rdo_rsp_t  [RdoLanes-1:0] rdo_rsp_i,

    // Packer
    output logic              out_region_valid_o,
    input  logic              out_region_ready_i,
    output dy_region_info_t   out_region_o,
    input  logic              region_free_valid_i,
    input  dy_tile_t          region_free_tile_i,
    input  logic              region_free_buffer_i,
    input  logic              region_rd_valid_i,
    input  dy_region_rd_t     region_rd_i,
    output dy_region_rd_rsp_t region_rd_rsp_o
);

  localparam int unsigned NumReq = 5;

  typedef logic [RowCountWidth-1:0] row_count_t;

  // ===========================================================================
  // Lead between tiles
  // ===========================================================================

  logic       [NumTiles-1:0] tile_active;
  row_count_t                lead_rows;
  row_count_t                lead_rows_q;

  // The slowest active tile sets the lead. The minimum is registered because
  // rows_done_i only grows within a job, so a value one cycle old is safe.
  always_comb begin
    lead_rows = '1;
    for (int t = 0; t < NumTiles; t++) begin
      tile_active[t] = (3'(t) < geom_i.num_tiles) && (geom_i.tile[t].num_cols != '0);
      if (tile_active[t] && (rows_done_i[t] < lead_rows)) begin
        lead_rows = rows_done_i[t];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lead_rows_q <= '0;
    end else if (start_i) begin
      lead_rows_q <= '0;
    end else begin
      lead_rows_q <= lead_rows;
    end
  end

  // ===========================================================================
  // Descriptor
  // ===========================================================================

  // The descriptor is static while a job runs and settles at least three
  // cycles before START, so the tiles take the picture size, thresholds and
  // weights from registers
  dy_pic_dim_t    width_q;
  dy_pic_dim_t    height_q;
  dy_thresh_set_t thresh_q;
  dy_weights_t    weights_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      width_q   <= '0;
      height_q  <= '0;
      thresh_q  <= '0;
      weights_q <= '0;
    end else begin
      width_q   <= job_i.width;
      height_q  <= job_i.height;
      thresh_q  <= thresh_i;
      weights_q <= weights_i;
    end
  end

  // ===========================================================================
  // Candidate counts
  // ===========================================================================

  // The neighbor manager reports a fixed count, so a copy one cycle old is
  // exact and keeps the port off the scheduler's paths
  logic [NumTiles-1:0][NumLevels-1:0][2:0] cand_num_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cand_num_q <= '0;
    end else begin
      cand_num_q <= cand_num_i;
    end
  end

  // ===========================================================================
  // Tile contexts
  // ===========================================================================

  logic              [NumTiles-1:0]                    tile_open_valid;
  logic              [NumTiles-1:0]                    tile_open_ready;
  dy_nbr_open_t      [NumTiles-1:0]                    tile_open;
  logic              [NumTiles-1:0]                    tile_commit_valid;
  logic              [NumTiles-1:0]                    tile_commit_ready;
  dy_nbr_commit_t    [NumTiles-1:0]                    tile_commit;
  logic              [NumTiles-1:0][  NumReq-1:0]      tile_pass_valid;
  dy_pass_t          [NumTiles-1:0][  NumReq-1:0]      tile_pass;
  logic              [NumTiles-1:0][  NumReq-1:0][1:0] tile_pass_class;
  logic              [NumTiles-1:0][  NumReq-1:0]      tile_pass_burst;
  logic              [NumTiles-1:0][  NumReq-1:0]      tile_pass_grant;
  logic              [NumTiles-1:0][RdoLanes-1:0]      tile_rdo_valid;
  logic              [NumTiles-1:0][RdoLanes-1:0]      tile_rdo_ready;
  dy_rdo_req_t       [NumTiles-1:0][RdoLanes-1:0]      tile_rdo;
  logic              [NumTiles-1:0]                    tile_out_valid;
  logic              [NumTiles-1:0]                    tile_out_ready;
  dy_region_info_t   [NumTiles-1:0]                    tile_out;
  dy_region_rd_rsp_t [NumTiles-1:0]                    tile_rd_rsp;
  dy_tile_t                                            rd_tile_q;

  for (genvar t = 0; t < NumTiles; t++) begin : g_tile
    dy_qt_tile #(
        .Cfg (Cfg),
        .Tile(t)
    ) u_tile (
        .clk_i                (clk_i),
        .rst_ni               (rst_ni),
        .start_i              (start_i),
        .lead_rows_i          (lead_rows_q),
        .width_i              (width_q),
        .height_i             (height_q),
        .weights_i            (weights_q),
        .thresh_i             (thresh_q),
        .lambda_i             (lambda_i),
        .ctu_valid_i          (ctu_valid_i[t]),
        .ctu_info_i           (ctu_info_i[t]),
        .ctu_release_o        (ctu_release_o[t]),
        .orig_region_ready_i  (orig_region_ready_i[t]),
        .orig_next_ready_i    (orig_next_ready_i[t]),
        .orig_region_release_o(orig_region_release_o[t]),
        .ctu_ctx_o            (ctu_ctx_o[t]),
        .ctu_start_o          (ctu_start_o[t]),
        .open_valid_o         (tile_open_valid[t]),
        .open_ready_i         (tile_open_ready[t]),
        .open_o               (tile_open[t]),
        .open_done_i          (open_done_i[t]),
        .cand_num_i           (cand_num_q[t]),
        .commit_valid_o       (tile_commit_valid[t]),
        .commit_ready_i       (tile_commit_ready[t]),
        .commit_o             (tile_commit[t]),
        .pass_valid_o         (tile_pass_valid[t]),
        .pass_o               (tile_pass[t]),
        .pass_class_o         (tile_pass_class[t]),
        .pass_burst_o         (tile_pass_burst[t]),
        .pass_grant_i         (tile_pass_grant[t]),
        .pass_done_valid_i    (pass_done_valid_i),
        .pass_done_i          (pass_done_i),
        .rmd_valid_i          (rmd_valid_i),
        .rmd_i                (rmd_i),
        .rdo_req_valid_o      (tile_rdo_valid[t]),
        .rdo_req_ready_i      (tile_rdo_ready[t]),
        .rdo_req_o            (tile_rdo[t]),
        .rdo_data_valid_i     (rdo_data_valid_i),
        .rdo_data_i           (rdo_data_i),
        .rdo_rsp_valid_i      (rdo_rsp_valid_i),
        .rdo_rsp_i            (rdo_rsp_i),
        .out_valid_o          (tile_out_valid[t]),
        .out_ready_i          (tile_out_ready[t]),
        .out_o                (tile_out[t]),
        .free_valid_i         (region_free_valid_i && (region_free_tile_i == dy_tile_t'(t))),
        .free_buffer_i        (region_free_buffer_i),
        .rd_valid_i           (region_rd_valid_i && (region_rd_i.tile == dy_tile_t'(t))),
        .rd_i                 (region_rd_i),
        .rd_rsp_o             (tile_rd_rsp[t])
    );
  end

  // ===========================================================================
  // Shared channels
  // ===========================================================================

  dy_qt_arb #(
      .data_t(dy_nbr_open_t),
      .NumIn (NumTiles)
  ) u_open_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (tile_open_valid),
      .in_ready_o (tile_open_ready),
      .in_data_i  (tile_open),
      .out_valid_o(open_valid_o),
      .out_ready_i(open_ready_i),
      .out_data_o (open_o)
  );

  dy_qt_arb #(
      .data_t(dy_nbr_commit_t),
      .NumIn (NumTiles)
  ) u_commit_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (tile_commit_valid),
      .in_ready_o (tile_commit_ready),
      .in_data_i  (tile_commit),
      .out_valid_o(commit_valid_o),
      .out_ready_i(commit_ready_i),
      .out_data_o (commit_o)
  );

  // ===========================================================================
  // RDO requests, one port per lane
  // ===========================================================================

  logic        [RdoLanes-1:0][NumTiles-1:0] lane_in_valid;
  logic        [RdoLanes-1:0][NumTiles-1:0] lane_in_ready;
  dy_rdo_req_t [RdoLanes-1:0][NumTiles-1:0] lane_in;

  always_comb begin
    for (int lane = 0; lane < RdoLanes; lane++) begin
      for (int t = 0; t < NumTiles; t++) begin
        lane_in_valid[lane][t]  = tile_rdo_valid[t][lane];
        lane_in[lane][t]        = tile_rdo[t][lane];
        tile_rdo_ready[t][lane] = lane_in_ready[lane][t];
      end
    end
  end

  for (genvar lane = 0; lane < RdoLanes; lane++) begin : g_rdo_arb
    dy_qt_arb #(
        .data_t(dy_rdo_req_t),
        .NumIn (NumTiles)
    ) u_rdo_arb (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .in_valid_i (lane_in_valid[lane]),
        .in_ready_o (lane_in_ready[lane]),
        .in_data_i  (lane_in[lane]),
        .out_valid_o(rdo_req_valid_o[lane]),
        .out_ready_i(rdo_req_ready_i[lane]),
        .out_data_o (rdo_req_o[lane])
    );
  end

  // ===========================================================================
  // Region records
  // ===========================================================================

  // Records leave from a register, because the pick over four records of
  // some 1,400 bits does not fit in front of the port. The register takes a
  // record only when empty.
  logic            region_pick_valid;
  logic            region_take;
  logic            region_full_q;
  dy_region_info_t region_pick;
  dy_region_info_t region_q;

  dy_qt_arb #(
      .data_t(dy_region_info_t),
      .NumIn (NumTiles)
  ) u_region_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (tile_out_valid),
      .in_ready_o (tile_out_ready),
      .in_data_i  (tile_out),
      .out_valid_o(region_pick_valid),
      .out_ready_i(!region_full_q),
      .out_data_o (region_pick)
  );

  assign region_take = region_pick_valid && !region_full_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      region_full_q <= 1'b0;
    end else if (region_take) begin
      region_full_q <= 1'b1;
    end else if (out_region_ready_i) begin
      region_full_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (region_take) begin
      region_q <= region_pick;
    end
  end

  assign out_region_valid_o = region_full_q;
  assign out_region_o       = region_q;

  // Region reads answer one cycle later from the addressed tile
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_tile_q <= '0;
    end else if (region_rd_valid_i) begin
      rd_tile_q <= region_rd_i.tile;
    end
  end

  assign region_rd_rsp_o = tile_rd_rsp[rd_tile_q];

  // ===========================================================================
  // Scheduler
  // ===========================================================================

  // The scheduler takes the reference slots of an open out of use from the
  // cycle in which the open is offered, which keeps open_ready_i off its
  // paths. An offered open always goes out in the end, and its tile has no
  // pass on those slots meanwhile.
  dy_sched #(
      .NumReq(NumReq)
  ) u_sched (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .start_i      (start_i),
      .req_valid_i  (tile_pass_valid),
      .req_pass_i   (tile_pass),
      .req_class_i  (tile_pass_class),
      .req_burst_i  (tile_pass_burst),
      .grant_o      (tile_pass_grant),
      .open_fire_i  (open_valid_o),
      .open_tile_i  (open_o.tile),
      .open_level_i (open_o.level),
      .open_chroma_i(open_o.chroma),
      .open_done_i  (open_done_i),
      .pass_valid_o (pass_valid_o),
      .pass_ready_i (pass_ready_i),
      .pass_o       (pass_o)
  );

`ifndef SYNTHESIS
  // A CTU of row r + 2 starts only once every active tile has sent row r
  logic       [NumTiles-1:0] lead_kept;
  row_count_t [NumTiles-1:0] rows_past_q;

  always_comb begin
    for (int t = 0; t < NumTiles; t++) begin
      lead_kept[t] = 1'b1;
      for (int u = 0; u < NumTiles; u++) begin
        if (tile_active[u] && ((32'(rows_done_i[u]) + 1) < 32'(ctu_ctx_o[t].ctu_y))) begin
          lead_kept[t] = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    rows_past_q <= rows_done_i;
  end

  for (genvar t = 0; t < NumTiles; t++) begin : g_lead_check
    a_tile_lead :
    assert property (@(posedge clk_i) disable iff (!rst_ni) ctu_start_o[t] |-> lead_kept[t]);

    a_rows_grow :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !start_i |=> (rows_done_i[t] >= rows_past_q[t]));
  end

  a_size_settled :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    start_i |-> (width_q == job_i.width) && (height_q == job_i.height)
                && (thresh_q == thresh_i) && (weights_q == weights_i));

  a_cand_num_fixed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $stable(cand_num_i));

  for (genvar lane = 0; lane < RdoLanes; lane++) begin : g_rdo_check
    a_rdo_stable :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      rdo_req_valid_o[lane] && !rdo_req_ready_i[lane] |=> rdo_req_valid_o[lane] && $stable(
        rdo_req_o[lane]
    ));
  end

  a_region_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_region_valid_o && !out_region_ready_i |=> out_region_valid_o && $stable(
      out_region_o
  ));
`endif

endmodule
