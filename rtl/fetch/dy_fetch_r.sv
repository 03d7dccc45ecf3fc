// =============================================================================
// dy_fetch_r.sv : AXI read data assembly into MD store words
// =============================================================================

module dy_fetch_r
  import dy_pkg::*;
#(
    parameter dy_cfg_t Cfg = DyCfg10bit,
    localparam int unsigned WordWidth = MdWordSamples * Cfg.BitDepth
) (
    input logic clk_i,
    input logic rst_ni,

    // Only the tag and picture QP of the descriptor are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input dy_job_t job_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic    start_i,

    // R channel, always ready
    input logic                      r_valid_i,
    input dy_tag_t                   r_id_i,
    input logic    [StreamWidth-1:0] r_data_i,
    input logic    [            1:0] r_resp_i,
    input logic                      r_last_i,

    // Oldest burst in flight
    input  logic            burst_valid_i,
    // Only the assertions read it
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic            reads_done_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  dy_fetch_burst_t burst_i,
    output logic            burst_pop_o,

    // MD store word write
    output logic                     wr_valid_o,
    output dy_tile_t                 wr_tile_o,
    output logic                     wr_half_o,
    output logic     [          7:0] wr_addr_o,
    output logic     [WordWidth-1:0] wr_data_o,

    // CTU QP from the map
    output logic     qp_valid_o,
    output dy_tile_t qp_tile_o,
    output logic     qp_half_o,
    output dy_qp_t   qp_o,

    // Last word of a CTU written
    output logic     filled_o,
    output dy_tile_t filled_tile_o,
    output logic     filled_half_o,

    output logic     error_o,
    output dy_addr_t error_addr_o
);

  // ===========================================================================
  // Widths and constants
  // ===========================================================================

  localparam int unsigned SampleBytes = (Cfg.BitDepth > 8) ? 2 : 1;
  localparam int unsigned BeatSamples = StreamWidth / (8 * SampleBytes);
  localparam int unsigned BeatWidth = BeatSamples * Cfg.BitDepth;
  localparam int unsigned RowBeats = CtuSize / BeatSamples;
  localparam int unsigned BeatIdxWidth = $clog2(RowBeats);
  localparam int unsigned BeatOffWidth = $clog2(BeatSamples);
  localparam int unsigned GroupRows = 4;
  localparam int unsigned WordCols = 8;
  localparam int QpBdOffsetY = 6 * (int'(Cfg.BitDepth) - 8);
  localparam int QpMax = 51;
  localparam logic [7:0] CbWordBase = 8'd128;
  localparam logic [7:0] CrWordBase = 8'd160;

  typedef logic [BeatWidth-1:0] beat_t;

  // ===========================================================================
  // Beat acceptance
  // ===========================================================================

  logic                     take;
  logic                     beat_error;
  logic                     beat_last;
  logic  [             2:0] beat_q;
  beat_t                    beat_samples;
  logic  [BeatIdxWidth-1:0] beat_col;

  assign take        = r_valid_i && (r_id_i == job_i.job_tag) && burst_valid_i;
  assign beat_error  = (r_resp_i == AxiRespSlverr) || (r_resp_i == AxiRespDecerr);
  assign beat_last   = (beat_q == burst_i.len);
  assign burst_pop_o = take && beat_last;
  assign beat_col    = BeatIdxWidth'({1'b0, burst_i.beat} + {1'b0, beat_q});

  always_comb begin
    for (int i = 0; i < BeatSamples; i++) begin
      beat_samples[i*Cfg.BitDepth+:Cfg.BitDepth] = r_data_i[i*8*SampleBytes+:Cfg.BitDepth];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_q <= '0;
    end else if (start_i) begin
      beat_q <= '0;
    end else if (take) begin
      beat_q <= beat_last ? 3'd0 : beat_q + 1'b1;
    end
  end

  // ===========================================================================
  // Row group assembly
  // ===========================================================================

  // Two group buffers, so the next group fills while the previous one drains
  logic asm_sel_q;
  logic launch;

  assign launch = take && beat_last && !burst_i.qpmap && burst_i.group_end;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      asm_sel_q <= 1'b0;
    end else if (start_i) begin
      asm_sel_q <= 1'b0;
    end else if (launch) begin
      asm_sel_q <= !asm_sel_q;
    end
  end

  // ===========================================================================
  // Word write-out
  // ===========================================================================

  logic            out_active_q;
  logic            out_sel_q;
  logic      [2:0] out_idx_q;
  logic      [2:0] out_last_idx_q;
  dy_plane_e       out_plane_q;
  logic      [3:0] out_group_q;
  dy_tile_t        out_tile_q;
  logic            out_half_q;
  logic            out_ctu_end_q;
  logic            out_done;
  logic      [3:0] launch_words;

  assign out_done = out_active_q && (out_idx_q == out_last_idx_q);
  assign launch_words = (burst_i.plane == PlaneY) ? burst_i.width8 : ((burst_i.width8 + 4'd1) >> 1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_active_q   <= 1'b0;
      out_sel_q      <= 1'b0;
      out_idx_q      <= '0;
      out_last_idx_q <= '0;
      out_plane_q    <= PlaneY;
      out_group_q    <= '0;
      out_tile_q     <= '0;
      out_half_q     <= 1'b0;
      out_ctu_end_q  <= 1'b0;
    end else if (start_i) begin
      out_active_q <= 1'b0;
    end else if (launch) begin
      out_active_q   <= 1'b1;
      out_sel_q      <= asm_sel_q;
      out_idx_q      <= '0;
      out_last_idx_q <= 3'(launch_words - 4'd1);
      out_plane_q    <= burst_i.plane;
      out_group_q    <= burst_i.row[5:2];
      out_tile_q     <= burst_i.tile;
      out_half_q     <= burst_i.half;
      out_ctu_end_q  <= burst_i.ctu_end;
    end else if (out_done) begin
      out_active_q <= 1'b0;
    end else if (out_active_q) begin
      out_idx_q <= out_idx_q + 1'b1;
    end
  end

  // Row buffers and word gather
  logic [WordWidth-1:0] out_word;
  logic [          7:0] out_addr;

  // Each row is its own small flop array, because a word gathers all four
  // rows in one cycle and so needs four read ports.
  for (genvar r = 0; r < GroupRows; r++) begin : g_row
    beat_t                             row_q    [2][RowBeats];
    logic  [WordCols*Cfg.BitDepth-1:0] row_word;

    always_ff @(posedge clk_i) begin
      if (take && !burst_i.qpmap && (burst_i.row[1:0] == 2'(r))) begin
        row_q[asm_sel_q][beat_col] <= beat_samples;
      end
    end

    always_comb begin
      for (int c = 0; c < WordCols; c++) begin
        logic [BeatIdxWidth+BeatOffWidth-1:0] col;
        col = (BeatIdxWidth + BeatOffWidth)'(out_idx_q) * WordCols[BeatIdxWidth+BeatOffWidth-1:0]
            + c[BeatIdxWidth+BeatOffWidth-1:0];
        row_word[c*Cfg.BitDepth+:Cfg.BitDepth] =
          row_q[out_sel_q][col[BeatIdxWidth+BeatOffWidth-1:BeatOffWidth]]
               [col[BeatOffWidth-1:0]*Cfg.BitDepth+:Cfg.BitDepth];
      end
    end

    assign out_word[r*WordCols*Cfg.BitDepth+:WordCols*Cfg.BitDepth] = row_word;
  end

  always_comb begin
    case (out_plane_q)
      PlaneY:  out_addr = {1'b0, out_group_q, out_idx_q};
      PlaneCb: out_addr = CbWordBase + {3'b000, out_group_q[2:0], out_idx_q[1:0]};
      default: out_addr = CrWordBase + {3'b000, out_group_q[2:0], out_idx_q[1:0]};
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_valid_o    <= 1'b0;
      wr_tile_o     <= '0;
      wr_half_o     <= 1'b0;
      wr_addr_o     <= '0;
      filled_o      <= 1'b0;
      filled_tile_o <= '0;
      filled_half_o <= 1'b0;
    end else begin
      wr_valid_o    <= out_active_q && !start_i;
      wr_tile_o     <= out_tile_q;
      wr_half_o     <= out_half_q;
      wr_addr_o     <= out_addr;
      filled_o      <= out_done && out_ctu_end_q && !start_i;
      filled_tile_o <= out_tile_q;
      filled_half_o <= out_half_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (out_active_q) begin
      wr_data_o <= out_word;
    end
  end

  // ===========================================================================
  // QP map byte
  // ===========================================================================

  logic signed [7:0] map_delta;
  logic signed [8:0] qp_sum;
  dy_qp_t            qp_clip;

  assign map_delta = r_data_i[{burst_i.byte_sel, 3'b000}+:8];
  assign qp_sum    = 9'(job_i.pic_qp) + 9'(map_delta);

  always_comb begin
    if (qp_sum < -9'(QpBdOffsetY)) begin
      qp_clip = -QpWidth'(QpBdOffsetY);
    end else if (qp_sum > 9'(QpMax)) begin
      qp_clip = QpWidth'(QpMax);
    end else begin
      qp_clip = qp_sum[QpWidth-1:0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      qp_valid_o <= 1'b0;
      qp_tile_o  <= '0;
      qp_half_o  <= 1'b0;
      qp_o       <= '0;
    end else begin
      qp_valid_o <= take && burst_i.qpmap && !start_i;
      qp_tile_o  <= burst_i.tile;
      qp_half_o  <= burst_i.half;
      qp_o       <= qp_clip;
    end
  end

  // ===========================================================================
  // Error report
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      error_o      <= 1'b0;
      error_addr_o <= '0;
    end else begin
      error_o <= take && beat_error && !start_i;
      if (take && beat_error) begin
        error_addr_o <= burst_i.addr;
      end
    end
  end

`ifndef SYNTHESIS
  // ===========================================================================
  // Assertions
  // ===========================================================================

  // Beats of bursts issued before a reset can arrive at any time with any
  // RID, so a beat of the job's tag must match a burst only from START until
  // every read of the job has returned
  logic reads_live_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reads_live_q <= 1'b0;
    end else if (start_i) begin
      reads_live_q <= 1'b1;
    end else if (reads_done_i) begin
      reads_live_q <= 1'b0;
    end
  end

  a_burst_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    reads_live_q && r_valid_i && (r_id_i == job_i.job_tag) |-> burst_valid_i);

  a_rlast :
  assert property (@(posedge clk_i) disable iff (!rst_ni) take |-> (r_last_i == beat_last));

  a_writeout_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) launch |-> !out_active_q || out_done);

  a_beat_in_row :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    take && !burst_i.qpmap |-> (32'(burst_i.beat) + 32'(beat_q)) < RowBeats);
`endif

endmodule
