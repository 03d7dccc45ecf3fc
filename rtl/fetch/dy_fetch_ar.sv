// =============================================================================
// dy_fetch_ar.sv : CTU walk and AXI read burst issue
// =============================================================================

module dy_fetch_ar
  import dy_pkg::*;
#(
    parameter dy_cfg_t Cfg = DyCfg10bit
) (
    input logic clk_i,
    input logic rst_ni,

    // The QP fields of the descriptor are used elsewhere
    /* verilator lint_off UNUSEDSIGNAL */
    input dy_job_t      job_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input dy_pic_geom_t geom_i,
    input logic         start_i,

    // Tiles whose next half is free
    input logic [NumTiles-1:0] room_i,
    input logic [NumTiles-1:0] fill_half_i,

    // CTU claimed for that half
    output logic                claim_o,
    output dy_tile_t            claim_tile_o,
    output dy_ctu_coord_t       claim_x_o,
    output dy_ctu_coord_t       claim_y_o,
    output logic                claim_last_o,
    output logic          [3:0] claim_width8_o,
    output logic          [3:0] claim_height8_o,

    // AR channel
    output logic           ar_valid_o,
    input  logic           ar_ready_i,
    output dy_tag_t        ar_id_o,
    output dy_addr_t       ar_addr_o,
    output logic     [2:0] ar_len_o,

    // Bursts in flight
    output logic                                               burst_valid_o,
    output dy_fetch_burst_t                                    burst_o,
    input  logic                                               burst_pop_i,
    output logic            [$clog2(Cfg.MaxOutstanding+1)-1:0] outstanding_o,

    // Every burst of the job issued and returned
    output logic reads_done_o
);

  // ===========================================================================
  // Widths and constants
  // ===========================================================================

  localparam int unsigned ByteShift = (Cfg.BitDepth > 8) ? 1 : 0;
  localparam int unsigned LumaShift = 6 + ByteShift;
  localparam int unsigned ChromaShift = 5 + ByteShift;
  localparam int unsigned PageBeats = 256;
  localparam int unsigned BeatBytes = 16;

  typedef enum logic [1:0] {
    SeqIdle,
    SeqQpMap,
    SeqPlane
  } seq_state_e;

  // ===========================================================================
  // Per-tile CTU walk
  // ===========================================================================

  dy_ctu_coord_t [NumTiles-1:0] walk_x_q;
  dy_ctu_coord_t [NumTiles-1:0] walk_y_q;
  logic          [NumTiles-1:0] walk_done_q;
  dy_addr_t      [NumTiles-1:0] luma_row_q;
  dy_addr_t      [NumTiles-1:0] luma_ctu_q;
  dy_addr_t      [NumTiles-1:0] cb_row_q;
  dy_addr_t      [NumTiles-1:0] cb_ctu_q;
  dy_addr_t      [NumTiles-1:0] cr_row_q;
  dy_addr_t      [NumTiles-1:0] cr_ctu_q;
  dy_addr_t      [NumTiles-1:0] qp_row_q;
  dy_addr_t      [NumTiles-1:0] qp_ctu_q;

  seq_state_e                   state_q;
  dy_tile_t                     rr_q;
  logic          [NumTiles-1:0] eligible;
  logic                         pick_found;
  dy_tile_t                     pick;
  logic                         claim;

  dy_ctu_coord_t                pick_x;
  dy_ctu_coord_t                pick_y;
  dy_ctu_coord_t                tile_last_col;
  logic                         row_end;
  logic          [         9:0] width_left8;
  logic          [         9:0] height_left8;
  logic          [         3:0] pick_width8;
  logic          [         3:0] pick_height8;
  logic                         pick_last;

  always_comb begin
    for (int t = 0; t < NumTiles; t++) begin
      eligible[t] = room_i[t] && !walk_done_q[t] && (t < 32'(geom_i.num_tiles));
    end
  end

  // Round-robin pick over tiles with room
  always_comb begin
    pick_found = 1'b0;
    pick       = rr_q;
    for (int k = 1; k <= NumTiles; k++) begin
      if (!pick_found && eligible[rr_q+dy_tile_t'(k)]) begin
        pick_found = 1'b1;
        pick       = rr_q + dy_tile_t'(k);
      end
    end
  end

  assign claim = (state_q == SeqIdle) && pick_found && !start_i;

  // Geometry of the picked CTU
  always_comb begin
    pick_x = walk_x_q[pick];
    pick_y = walk_y_q[pick];
    tile_last_col = geom_i.tile[pick].first_col
                  + dy_ctu_coord_t'(geom_i.tile[pick].num_cols) - 1'b1;
    row_end = (pick_x == tile_last_col);
    width_left8 = job_i.width[PicDimWidth-1:3] - {1'b0, pick_x, 3'b000};
    height_left8 = job_i.height[PicDimWidth-1:3] - {1'b0, pick_y, 3'b000};
    pick_width8 = (width_left8 >= 10'd8) ? 4'd8 : width_left8[3:0];
    pick_height8 = (height_left8 >= 10'd8) ? 4'd8 : height_left8[3:0];
    pick_last = row_end && (7'(pick_y) == geom_i.pic_ctu_rows - 1'b1);
  end

  assign claim_o         = claim;
  assign claim_tile_o    = pick;
  assign claim_x_o       = pick_x;
  assign claim_y_o       = pick_y;
  assign claim_last_o    = pick_last;
  assign claim_width8_o  = pick_width8;
  assign claim_height8_o = pick_height8;

  // Walk advance
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_x_q    <= '0;
      walk_y_q    <= '0;
      walk_done_q <= '1;
      luma_row_q  <= '0;
      luma_ctu_q  <= '0;
      cb_row_q    <= '0;
      cb_ctu_q    <= '0;
      cr_row_q    <= '0;
      cr_ctu_q    <= '0;
      qp_row_q    <= '0;
      qp_ctu_q    <= '0;
      rr_q        <= '0;
    end else if (start_i) begin
      for (int t = 0; t < NumTiles; t++) begin
        walk_x_q[t]    <= geom_i.tile[t].first_col;
        walk_y_q[t]    <= '0;
        walk_done_q[t] <= (t >= 32'(geom_i.num_tiles));
        luma_row_q[t]  <= job_i.luma_base + (dy_addr_t'(geom_i.tile[t].first_col) << LumaShift);
        luma_ctu_q[t]  <= job_i.luma_base + (dy_addr_t'(geom_i.tile[t].first_col) << LumaShift);
        cb_row_q[t]    <= job_i.cb_base + (dy_addr_t'(geom_i.tile[t].first_col) << ChromaShift);
        cb_ctu_q[t]    <= job_i.cb_base + (dy_addr_t'(geom_i.tile[t].first_col) << ChromaShift);
        cr_row_q[t]    <= job_i.cr_base + (dy_addr_t'(geom_i.tile[t].first_col) << ChromaShift);
        cr_ctu_q[t]    <= job_i.cr_base + (dy_addr_t'(geom_i.tile[t].first_col) << ChromaShift);
        qp_row_q[t]    <= job_i.qpmap_base + dy_addr_t'(geom_i.tile[t].first_col);
        qp_ctu_q[t]    <= job_i.qpmap_base + dy_addr_t'(geom_i.tile[t].first_col);
      end
      rr_q <= dy_tile_t'(NumTiles - 1);
    end else if (claim) begin
      rr_q <= pick;
      if (row_end) begin
        walk_x_q[pick]    <= geom_i.tile[pick].first_col;
        walk_y_q[pick]    <= pick_y + 1'b1;
        walk_done_q[pick] <= pick_last;
        luma_row_q[pick]  <= luma_row_q[pick] + (dy_addr_t'(job_i.luma_stride) << 6);
        luma_ctu_q[pick]  <= luma_row_q[pick] + (dy_addr_t'(job_i.luma_stride) << 6);
        cb_row_q[pick]    <= cb_row_q[pick] + (dy_addr_t'(job_i.chroma_stride) << 5);
        cb_ctu_q[pick]    <= cb_row_q[pick] + (dy_addr_t'(job_i.chroma_stride) << 5);
        cr_row_q[pick]    <= cr_row_q[pick] + (dy_addr_t'(job_i.chroma_stride) << 5);
        cr_ctu_q[pick]    <= cr_row_q[pick] + (dy_addr_t'(job_i.chroma_stride) << 5);
        qp_row_q[pick]    <= qp_row_q[pick] + dy_addr_t'(geom_i.pic_ctu_cols);
        qp_ctu_q[pick]    <= qp_row_q[pick] + dy_addr_t'(geom_i.pic_ctu_cols);
      end else begin
        walk_x_q[pick]   <= pick_x + 1'b1;
        luma_ctu_q[pick] <= luma_ctu_q[pick] + dy_addr_t'(1 << LumaShift);
        cb_ctu_q[pick]   <= cb_ctu_q[pick] + dy_addr_t'(1 << ChromaShift);
        cr_ctu_q[pick]   <= cr_ctu_q[pick] + dy_addr_t'(1 << ChromaShift);
        qp_ctu_q[pick]   <= qp_ctu_q[pick] + 1'b1;
      end
    end
  end

  // ===========================================================================
  // Burst sequencer
  // ===========================================================================

  dy_tile_t              seq_tile_q;
  logic                  seq_half_q;
  dy_plane_e             plane_q;
  logic            [5:0] row_q;
  logic            [5:0] last_row_q;
  logic            [2:0] beat_q;
  logic            [3:0] row_beats_q;
  logic            [3:0] width8_q;
  logic            [3:0] height8_q;
  dy_addr_t              row_addr_q;
  dy_addr_t              burst_addr_q;
  dy_addr_t              cb_addr_q;
  dy_addr_t              cr_addr_q;
  dy_addr_t              qp_addr_q;

  logic                  ar_valid_q;
  dy_tag_t               ar_id_q;
  dy_addr_t              ar_addr_q;
  logic            [2:0] ar_len_q;

  logic                  fifo_ready;
  logic                  issue;
  logic            [3:0] beats_left;
  logic            [8:0] page_beats;
  logic                  fits;
  logic            [3:0] burst_beats;
  logic                  row_done;
  logic                  plane_done;
  dy_stride_t            stride;
  dy_fetch_burst_t       burst;
  logic            [3:0] chroma_row_beats;

  // Beats per chroma row segment, rounded up to whole beats
  assign chroma_row_beats = (Cfg.BitDepth > 8) ? ((width8_q + 4'd1) >> 1)
                                               : ((width8_q + 4'd3) >> 2);

  assign stride = (plane_q == PlaneY) ? job_i.luma_stride : job_i.chroma_stride;
  assign beats_left = row_beats_q - {1'b0, beat_q};
  assign page_beats = 9'(PageBeats) - {1'b0, burst_addr_q[11:4]};
  assign fits = ({5'b0, beats_left} <= page_beats);
  assign burst_beats = fits ? beats_left : page_beats[3:0];
  assign row_done = fits;
  assign plane_done = row_done && (row_q == last_row_q);
  assign issue = (state_q != SeqIdle) && (!ar_valid_q || ar_ready_i) && fifo_ready && !start_i;

  always_comb begin
    burst        = '0;
    burst.tile   = seq_tile_q;
    burst.half   = seq_half_q;
    burst.width8 = width8_q;
    if (state_q == SeqQpMap) begin
      burst.qpmap    = 1'b1;
      burst.byte_sel = qp_addr_q[3:0];
      burst.addr     = {qp_addr_q[AddrWidth-1:4], 4'b0000};
    end else begin
      burst.plane     = plane_q;
      burst.row       = row_q;
      burst.beat      = beat_q;
      burst.len       = 3'(burst_beats - 4'd1);
      burst.group_end = row_done && (row_q[1:0] == 2'd3);
      burst.ctu_end   = plane_done && (plane_q == PlaneCr);
      burst.addr      = burst_addr_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= SeqIdle;
      seq_tile_q   <= '0;
      seq_half_q   <= 1'b0;
      plane_q      <= PlaneY;
      row_q        <= '0;
      last_row_q   <= '0;
      beat_q       <= '0;
      row_beats_q  <= '0;
      width8_q     <= '0;
      height8_q    <= '0;
      row_addr_q   <= '0;
      burst_addr_q <= '0;
      cb_addr_q    <= '0;
      cr_addr_q    <= '0;
      qp_addr_q    <= '0;
    end else if (start_i) begin
      state_q <= SeqIdle;
    end else if (claim) begin
      state_q      <= job_i.qpmap_en ? SeqQpMap : SeqPlane;
      seq_tile_q   <= pick;
      seq_half_q   <= fill_half_i[pick];
      plane_q      <= PlaneY;
      row_q        <= '0;
      last_row_q   <= {3'(pick_height8 - 4'd1), 3'b111};
      beat_q       <= '0;
      row_beats_q  <= (Cfg.BitDepth > 8) ? pick_width8 : ((pick_width8 + 4'd1) >> 1);
      width8_q     <= pick_width8;
      height8_q    <= pick_height8;
      row_addr_q   <= luma_ctu_q[pick];
      burst_addr_q <= luma_ctu_q[pick];
      cb_addr_q    <= cb_ctu_q[pick];
      cr_addr_q    <= cr_ctu_q[pick];
      qp_addr_q    <= qp_ctu_q[pick];
    end else if (issue) begin
      if (state_q == SeqQpMap) begin
        state_q <= SeqPlane;
      end else if (!row_done) begin
        // Split at the 4 KB page, resume at the next page
        beat_q       <= beat_q + burst_beats[2:0];
        burst_addr_q <= {burst_addr_q[AddrWidth-1:12] + 1'b1, 12'h000};
      end else if (!plane_done) begin
        row_q        <= row_q + 1'b1;
        beat_q       <= '0;
        row_addr_q   <= row_addr_q + dy_addr_t'(stride);
        burst_addr_q <= row_addr_q + dy_addr_t'(stride);
      end else begin
        row_q       <= '0;
        beat_q      <= '0;
        last_row_q  <= {1'b0, 3'(height8_q - 4'd1), 2'b11};
        row_beats_q <= chroma_row_beats;
        case (plane_q)
          PlaneY: begin
            plane_q      <= PlaneCb;
            row_addr_q   <= cb_addr_q;
            burst_addr_q <= cb_addr_q;
          end
          PlaneCb: begin
            plane_q      <= PlaneCr;
            row_addr_q   <= cr_addr_q;
            burst_addr_q <= cr_addr_q;
          end
          default: begin
            state_q <= SeqIdle;
          end
        endcase
      end
    end
  end

  // ===========================================================================
  // AR register and burst queue
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_valid_q <= 1'b0;
      ar_id_q    <= '0;
      ar_addr_q  <= '0;
      ar_len_q   <= '0;
    end else if (issue) begin
      ar_valid_q <= 1'b1;
      ar_id_q    <= job_i.job_tag;
      ar_addr_q  <= burst.addr;
      ar_len_q   <= burst.len;
    end else if (ar_ready_i) begin
      ar_valid_q <= 1'b0;
    end
  end

  assign reads_done_o = (&walk_done_q) && (state_q == SeqIdle) && (outstanding_o == '0);

  assign ar_valid_o = ar_valid_q;
  assign ar_id_o    = ar_id_q;
  assign ar_addr_o  = ar_addr_q;
  assign ar_len_o   = ar_len_q;

  // The queue holds every burst from issue to its last beat, so its depth is
  // the outstanding limit and its count includes the burst waiting on AR.
  dy_fifo #(
      .data_t(dy_fetch_burst_t),
      .Depth (Cfg.MaxOutstanding)
  ) u_burst_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (issue),
      .in_ready_o (fifo_ready),
      .in_data_i  (burst),
      .out_valid_o(burst_valid_o),
      .out_ready_i(burst_pop_i),
      .out_data_o (burst_o),
      .count_o    (outstanding_o)
  );

`ifndef SYNTHESIS
  // ===========================================================================
  // Assertions
  // ===========================================================================

  a_ar_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ar_valid_q && !ar_ready_i |=> ar_valid_q && $stable(
      ar_addr_q
  ) && $stable(
      ar_len_q
  ));

  a_no_page_cross :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ar_valid_q |-> ({1'b0, ar_addr_q[11:0]} + (13'(ar_len_q) + 13'd1) * 13'(BeatBytes))
                   <= 13'h1000);

  a_outstanding :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(outstanding_o) <= Cfg.MaxOutstanding);

  a_aligned :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ar_valid_q |-> (ar_addr_q[3:0] == 4'h0));

  a_claim_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) claim |-> room_i[pick]);

  a_burst_in_row :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    issue && (state_q == SeqPlane) |-> (4'(beat_q) + burst_beats) <= row_beats_q);
`endif

endmodule
