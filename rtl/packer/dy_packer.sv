// =============================================================================
// dy_packer.sv : syntax and recon stream packer
// =============================================================================

module dy_packer
  import dy_pkg::*;
#(
    parameter  dy_cfg_t     Cfg           = DyCfg10bit,
    parameter  type         axis_req_t    = dy_axis_req_t,
    parameter  type         axis_rsp_t    = dy_axis_rsp_t,
    // CTU rows of a tile, 0 to 64
    localparam int unsigned RowCountWidth = CtuCoordWidth + 1
) (
    input logic clk_i,
    input logic rst_ni,

    // Only the tag, the picture size and QP, and the geometry counts are needed
    /* verilator lint_off UNUSEDSIGNAL */
    input dy_job_t      job_i,
    input dy_pic_geom_t geom_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic         start_i,

    input  logic              out_region_valid_i,
    output logic              out_region_ready_o,
    input  dy_region_info_t   out_region_i,
    output logic              region_free_valid_o,
    output dy_tile_t          region_free_tile_o,
    output logic              region_free_buffer_o,
    output logic              region_rd_valid_o,
    output dy_region_rd_t     region_rd_o,
    input  dy_region_rd_rsp_t region_rd_rsp_i,

    output axis_req_t syn_req_o,
    input  axis_rsp_t syn_rsp_i,
    output axis_req_t rec_req_o,
    input  axis_rsp_t rec_rsp_i,

    output logic [NumTiles-1:0][RowCountWidth-1:0] rows_done_o,
    output logic                                   job_done_o
);

  // ===========================================================================
  // Sizes
  // ===========================================================================

  // Four tiles with two region buffers each
  // verilog_format: off
  localparam int unsigned MaxRegions    = 2 * NumTiles;
  localparam int unsigned PendingWidth  = $clog2(MaxRegions + 1);
  localparam int unsigned CtuCountWidth = 13;
  localparam int unsigned ColCountWidth = 7;
  localparam int unsigned NumStreams    = 2;
  localparam int unsigned StreamSyn     = 0;
  localparam int unsigned StreamRec     = 1;
  // verilog_format: on

  typedef logic [PendingWidth-1:0] pending_t;
  typedef logic [CtuCountWidth-1:0] ctu_count_t;
  typedef logic [ColCountWidth-1:0] col_count_t;
  typedef logic [RowCountWidth-1:0] row_count_t;

  typedef struct packed {
    dy_tile_t tile;
    logic     buffer;
  } free_t;

  // ===========================================================================
  // Region intake
  // ===========================================================================

  logic syn_ready;
  logic rec_ready;
  logic free_ready;
  logic region_fire;

  assign out_region_ready_o = syn_ready && rec_ready && free_ready;
  assign region_fire        = out_region_valid_i && out_region_ready_o;

  // ===========================================================================
  // Region store read port
  // ===========================================================================

  logic          syn_want;
  logic          syn_grant;
  dy_region_rd_t syn_rd;
  logic          rec_want;
  logic          rec_grant;
  dy_region_rd_t rec_rd;
  logic          syn_first_q;

  // Round robin between the two streams on a conflict
  assign syn_grant = syn_want && (!rec_want || syn_first_q);
  assign rec_grant = rec_want && !syn_grant;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      syn_first_q <= 1'b0;
    end else if (syn_want && rec_want) begin
      syn_first_q <= !syn_first_q;
    end
  end

  assign region_rd_valid_o = syn_grant || rec_grant;
  assign region_rd_o       = syn_grant ? syn_rd : rec_rd;

  // ===========================================================================
  // Streams
  // ===========================================================================

  logic syn_done;
  logic rec_done;

  dy_pack_syn #(
      .axis_req_t(axis_req_t),
      .axis_rsp_t(axis_rsp_t)
  ) u_syn (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .job_tag_i     (job_i.job_tag),
      .region_valid_i(out_region_valid_i),
      .region_fire_i (region_fire),
      .region_ready_o(syn_ready),
      .region_i      (out_region_i),
      .rd_want_o     (syn_want),
      .rd_o          (syn_rd),
      .rd_grant_i    (syn_grant),
      .rd_rsp_i      (region_rd_rsp_i),
      .done_o        (syn_done),
      .syn_req_o     (syn_req_o),
      .syn_rsp_i     (syn_rsp_i)
  );

  dy_pack_rec #(
      .Cfg       (Cfg),
      .axis_req_t(axis_req_t),
      .axis_rsp_t(axis_rsp_t)
  ) u_rec (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .job_tag_i     (job_i.job_tag),
      .width_i       (job_i.width),
      .height_i      (job_i.height),
      .pic_qp_i      (job_i.pic_qp),
      .start_i       (start_i),
      .region_valid_i(region_fire),
      .region_ready_o(rec_ready),
      .region_i      (out_region_i),
      .rd_want_o     (rec_want),
      .rd_o          (rec_rd),
      .rd_grant_i    (rec_grant),
      .rd_rsp_i      (region_rd_rsp_i),
      .done_o        (rec_done),
      .rec_req_o     (rec_req_o),
      .rec_rsp_i     (rec_rsp_i)
  );

  // ===========================================================================
  // Region buffer release
  // ===========================================================================

  // Both streams finish regions in intake order, so a region is released once
  // each stream has finished one more region than has been released
  free_t                               free_in;
  // Occupancy is not needed, ready covers it
  /* verilator lint_off UNUSEDSIGNAL */
  logic     [$clog2(MaxRegions+1)-1:0] free_count;
  /* verilator lint_on UNUSEDSIGNAL */
  free_t                               free_head;
  logic                                free_valid;
  logic                                free_pop;
  pending_t                            syn_pending_q;
  pending_t                            rec_pending_q;
  logic                                free_valid_q;
  free_t                               free_q;

  assign free_in.tile   = out_region_i.tile;
  assign free_in.buffer = out_region_i.buffer;

  dy_fifo #(
      .data_t(free_t),
      .Depth (MaxRegions)
  ) u_free_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (region_fire),
      .in_ready_o (free_ready),
      .in_data_i  (free_in),
      .out_valid_o(free_valid),
      .out_ready_i(free_pop),
      .out_data_o (free_head),
      .count_o    (free_count)
  );

  assign free_pop = free_valid && (syn_pending_q != '0) && (rec_pending_q != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      syn_pending_q <= '0;
      rec_pending_q <= '0;
      free_valid_q  <= 1'b0;
      free_q        <= '0;
    end else begin
      syn_pending_q <= syn_pending_q + pending_t'(syn_done) - pending_t'(free_pop);
      rec_pending_q <= rec_pending_q + pending_t'(rec_done) - pending_t'(free_pop);
      free_valid_q  <= free_pop;
      if (free_pop) begin
        free_q <= free_head;
      end
    end
  end

  assign region_free_valid_o  = free_valid_q;
  assign region_free_tile_o   = free_q.tile;
  assign region_free_buffer_o = free_q.buffer;

  // ===========================================================================
  // Rows sent per tile
  // ===========================================================================

  logic       [NumStreams-1:0]               ctu_end;
  dy_tile_t   [NumStreams-1:0]               ctu_end_tile;
  col_count_t [NumStreams-1:0][NumTiles-1:0] cols_q;
  row_count_t [NumStreams-1:0][NumTiles-1:0] rows_q;

  assign ctu_end[StreamSyn]      = syn_req_o.tvalid && syn_rsp_i.tready && syn_req_o.tlast;
  assign ctu_end[StreamRec]      = rec_req_o.tvalid && rec_rsp_i.tready && rec_req_o.tlast;
  assign ctu_end_tile[StreamSyn] = syn_req_o.tdest;
  assign ctu_end_tile[StreamRec] = rec_req_o.tdest;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cols_q <= '0;
      rows_q <= '0;
    end else if (start_i) begin
      cols_q <= '0;
      rows_q <= '0;
    end else begin
      for (int s = 0; s < NumStreams; s++) begin
        for (int t = 0; t < NumTiles; t++) begin
          if (ctu_end[s] && (ctu_end_tile[s] == dy_tile_t'(t))) begin
            if (cols_q[s][t] + col_count_t'(1) == geom_i.tile[t].num_cols) begin
              cols_q[s][t] <= '0;
              rows_q[s][t] <= rows_q[s][t] + row_count_t'(1);
            end else begin
              cols_q[s][t] <= cols_q[s][t] + col_count_t'(1);
            end
          end
        end
      end
    end
  end

  always_comb begin
    for (int t = 0; t < NumTiles; t++) begin
      rows_done_o[t] = (rows_q[StreamSyn][t] < rows_q[StreamRec][t]) ? rows_q[StreamSyn][t] :
                                                                       rows_q[StreamRec][t];
    end
  end

  // ===========================================================================
  // Job completion
  // ===========================================================================

  logic       job_active_q;
  ctu_count_t ctu_total_q;
  ctu_count_t syn_ctus_q;
  ctu_count_t rec_ctus_q;
  logic       job_done_q;
  logic       all_sent;

  assign all_sent = (syn_ctus_q == ctu_total_q) && (rec_ctus_q == ctu_total_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_active_q <= 1'b0;
      ctu_total_q  <= '0;
      syn_ctus_q   <= '0;
      rec_ctus_q   <= '0;
      job_done_q   <= 1'b0;
    end else begin
      job_done_q <= 1'b0;
      if (start_i) begin
        job_active_q <= 1'b1;
        ctu_total_q  <= ctu_count_t'(geom_i.pic_ctu_cols * geom_i.pic_ctu_rows);
        syn_ctus_q   <= '0;
        rec_ctus_q   <= '0;
      end else if (job_active_q) begin
        syn_ctus_q <= syn_ctus_q + ctu_count_t'(ctu_end[StreamSyn]);
        rec_ctus_q <= rec_ctus_q + ctu_count_t'(ctu_end[StreamRec]);
        if (all_sent) begin
          job_active_q <= 1'b0;
          job_done_q   <= 1'b1;
        end
      end
    end
  end

  assign job_done_o = job_done_q;

`ifndef SYNTHESIS
  // ===========================================================================
  // Assertions
  // ===========================================================================

  // The quadtree holds a CTU of row r + 2 until rows_done_o shows row r of
  // every active tile. The packer walks regions in intake order and cannot
  // hold one back without blocking the others, so the rule is only checked.
  function automatic logic lead_kept(row_count_t [NumTiles-1:0] rows, dy_ctu_coord_t ctu_y,
                                     logic [2:0] num_tiles);
    lead_kept = 1'b1;
    for (int u = 0; u < NumTiles; u++) begin
      if ((3'(u) < num_tiles) && (32'(rows[u]) + 1 < 32'(ctu_y))) begin
        lead_kept = 1'b0;
      end
    end
  endfunction

  a_pending_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                                      (syn_pending_q <= pending_t'(MaxRegions)) &&
                                      (rec_pending_q <= pending_t'(MaxRegions)));
  a_done_has_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (syn_done || rec_done) |-> free_valid);
  a_one_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(syn_grant && rec_grant));
  a_region_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                                      out_region_valid_i && !out_region_ready_o |=>
                                      out_region_valid_i && $stable(
      out_region_i
  ));
  a_syn_lead :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                                      syn_req_o.tvalid && syn_req_o.tuser |->
                                      lead_kept(
      rows_q[StreamSyn], syn_req_o.tdata[15:10], geom_i.num_tiles
  ));
  a_rec_lead :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                                      rec_req_o.tvalid && rec_req_o.tuser |->
                                      lead_kept(
      rows_q[StreamRec], rec_req_o.tdata[15:10], geom_i.num_tiles
  ));
  a_no_beat_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) |ctu_end |-> job_active_q || start_i);
  a_last_ctu_flag :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                                      region_fire && out_region_i.ctu_last |->
                                      out_region_i.last);
  a_start_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> !job_active_q);
`endif

endmodule
