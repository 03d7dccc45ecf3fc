// =============================================================================
// dy_qt_region.sv : region records and hand-off to the packer
// =============================================================================

module dy_qt_region
  import dy_pkg::*;
#(
    parameter int unsigned Tile = 0
) (
    input logic clk_i,
    input logic rst_ni,

    input logic start_i,

    // New luma region
    input logic                new_i,
    input logic                buffer_i,
    input logic         [ 1:0] region_i,
    input logic         [ 3:0] present_i,
    input logic         [15:0] in_pic_i,
    input dy_ctu_info_t        ctu_i,

    // Node outcomes of the luma region
    input logic                 split_i,
    input logic                 unsplit_i,
    input dy_level_t            level_i,
    input logic      [1:0]      node16_i,
    input logic      [3:0]      node_blk_i,
    input dy_mode_t             mode_i,
    input logic                 cbf_i,
    input logic                 mpm_flag_i,
    input logic      [1:0]      mpm_idx_i,
    input logic      [4:0]      rem_i,
    input dy_mode_t  [3:0]      pu_mode_i,
    input logic      [3:0]      pu_cbf_i,
    input logic      [3:0]      pu_flag_i,
    input logic      [3:0][1:0] pu_idx_i,
    input logic      [3:0][4:0] pu_rem_i,

    // Chroma of the previous region
    input  logic                     luma_done_i,
    output logic                     hand_idle_o,
    output logic                     chroma_start_o,
    input  logic                     chroma_done_i,
    output logic                     chroma_buffer_o,
    output dy_blk_info_t [15:0]      chroma_blk_o,
    input  logic                     info_we_i,
    input  logic         [ 3:0]      info_blk_i,
    input  logic                     info_cbf_cb_i,
    input  logic                     info_cbf_cr_i,
    input  logic         [ 2:0]      info_ipm_i,
    input  dy_mode_t                 info_mode_i,
    input  logic         [ 1:0][7:0] copy_count_i,

    // Original store window
    output logic orig_release_o,
    output logic orig_seq_o,
    output logic orig_guard_o,

    // Packer
    output logic            [1:0] buf_busy_o,
    output logic                  out_valid_o,
    input  logic                  out_ready_i,
    output dy_region_info_t       out_o,
    input  logic                  free_valid_i,
    input  logic                  free_buffer_i
);

  typedef enum logic [1:0] {
    HandIdle,
    HandChroma,
    HandCopies,
    HandOut
  } hand_e;

  hand_e                       hand_q;
  logic                        chroma_buffer_q;
  logic                        orig_seq_q;
  logic            [1:0]       guard_q;
  logic            [1:0]       buf_busy_q;
  dy_blk_info_t    [1:0][15:0] blk_q;
  dy_region_info_t [1:0]       rec_q;
  logic            [3:0]       earlier;
  logic            [3:0]       later;
  logic            [4:0]       node_blocks;

  always_comb begin
    for (int r = 0; r < 4; r++) begin
      earlier[r] = (r < int'(region_i));
      later[r]   = (r > int'(region_i));
    end
  end

  assign node_blocks    = 5'd1 << (2 * (level_i - 2'd1));
  assign hand_idle_o    = (hand_q == HandIdle);
  assign chroma_start_o = luma_done_i && (hand_q == HandIdle);

  // ===========================================================================
  // Region records
  // ===========================================================================

  // Records are written through decoded enables with constant indices, because
  // dynamic indices into the whole array made elaboration very slow. Later
  // writes below win within a cycle, as they did in one process.
  logic        nxn_level;
  logic [15:0] node_mask;

  assign nxn_level = (level_i != Level32) && (level_i != Level16);
  assign node_mask = 16'(((17'd1 << node_blocks) - 17'd1) << node_blk_i);

  for (genvar buffer = 0; buffer < 2; buffer++) begin : g_buffer
    logic luma_sel;
    logic open_we;
    logic chroma_sel;

    assign luma_sel   = !start_i && (buffer_i == 1'(buffer));
    assign open_we    = luma_sel && new_i;
    assign chroma_sel = !start_i && info_we_i && (chroma_buffer_q == 1'(buffer));

    // Region header
    dy_region_info_t header_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        header_q <= '0;
      end else begin
        if (open_we) begin
          header_q          <= '0;
          header_q.tile     <= dy_tile_t'(Tile);
          header_q.buffer   <= 1'(buffer);
          header_q.ctu_x    <= ctu_i.ctu_x;
          header_q.ctu_y    <= ctu_i.ctu_y;
          header_q.qp       <= ctu_i.qp;
          header_q.region   <= region_i;
          header_q.first    <= (present_i & earlier) == '0;
          header_q.last     <= (present_i & later) == '0;
          header_q.ctu_last <= ctu_i.last && ((present_i & later) == '0);
        end

        if (luma_sel && split_i) begin
          if (level_i == Level32) begin
            header_q.split32 <= 1'b1;
          end else if (level_i == Level16) begin
            header_q.split16[node16_i] <= 1'b1;
          end
        end

        if (luma_sel && unsplit_i) begin
          if (level_i == Level32) begin
            header_q.split32 <= 1'b0;
            header_q.split16 <= '0;
          end else if (level_i == Level16) begin
            header_q.split16[node16_i] <= 1'b0;
          end
        end
      end
    end

    assign rec_q[buffer] = header_q;

    // Block records
    for (genvar b = 0; b < 16; b++) begin : g_blk
      logic         nxn_we;
      logic         cu_we;
      logic         chroma_we;
      dy_blk_info_t blk_info_q;

      assign nxn_we    = luma_sel && split_i && nxn_level && (node_blk_i == 4'(b));
      assign cu_we     = luma_sel && unsplit_i && node_mask[b];
      assign chroma_we = chroma_sel && (info_blk_i == 4'(b));

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          blk_info_q <= '0;
        end else begin
          if (open_we) begin
            blk_info_q        <= '0;
            blk_info_q.in_pic <= in_pic_i[b];
          end

          // Split outcome, the NxN PUs for an 8x8
          if (nxn_we) begin
            blk_info_q.cu_origin    <= 1'b1;
            blk_info_q.log2_size_m3 <= 2'd0;
            blk_info_q.part_nxn     <= 1'b1;
            blk_info_q.luma_mode    <= pu_mode_i;
            blk_info_q.cbf_luma     <= pu_cbf_i;
            blk_info_q.mpm_flag     <= pu_flag_i;
            blk_info_q.mpm_idx      <= pu_idx_i;
            blk_info_q.rem_mode     <= pu_rem_i;
          end

          // Unsplit outcome, written over the children
          if (cu_we) begin
            blk_info_q.cu_origin    <= (4'(b) == node_blk_i);
            blk_info_q.log2_size_m3 <= level_i - 2'd1;
            blk_info_q.part_nxn     <= 1'b0;
            blk_info_q.luma_mode    <= {18'b0, mode_i};
            blk_info_q.cbf_luma     <= {3'b0, cbf_i};
            blk_info_q.mpm_flag     <= {3'b0, mpm_flag_i};
            blk_info_q.mpm_idx      <= {6'b0, mpm_idx_i};
            blk_info_q.rem_mode     <= {15'b0, rem_i};
          end

          // Chroma outcome of one CU
          if (chroma_we) begin
            blk_info_q.cbf_cb      <= info_cbf_cb_i;
            blk_info_q.cbf_cr      <= info_cbf_cr_i;
            blk_info_q.chroma_ipm  <= info_ipm_i;
            blk_info_q.chroma_mode <= info_mode_i;
          end
        end
      end

      assign blk_q[buffer][b] = blk_info_q;
    end
  end

  // ===========================================================================
  // Hand-off
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hand_q          <= HandIdle;
      chroma_buffer_q <= 1'b0;
      orig_seq_q      <= 1'b0;
      guard_q         <= '0;
      buf_busy_q      <= '0;
    end else if (start_i) begin
      hand_q     <= HandIdle;
      orig_seq_q <= 1'b0;
      guard_q    <= '0;
      buf_busy_q <= '0;
    end else begin
      if (guard_q != '0) begin
        guard_q <= guard_q - 2'd1;
      end

      if (new_i) begin
        buf_busy_q[buffer_i] <= 1'b1;
      end

      // Chroma, copies, then the packer
      case (hand_q)
        HandIdle: begin
          if (chroma_start_o) begin
            hand_q          <= HandChroma;
            chroma_buffer_q <= buffer_i;
          end
        end

        // The ready of the original store is stale for two cycles after a release
        HandChroma: begin
          if (chroma_done_i) begin
            hand_q     <= HandCopies;
            orig_seq_q <= !orig_seq_q;
            guard_q    <= 2'd2;
          end
        end

        HandCopies: begin
          if (copy_count_i[chroma_buffer_q] == '0) begin
            hand_q <= HandOut;
          end
        end

        default: begin
          if (out_ready_i) begin
            hand_q <= HandIdle;
          end
        end
      endcase

      if (free_valid_i) begin
        buf_busy_q[free_buffer_i] <= 1'b0;
      end
    end
  end

  assign chroma_buffer_o = chroma_buffer_q;
  assign chroma_blk_o    = blk_q[chroma_buffer_q];
  assign orig_release_o  = (hand_q == HandChroma) && chroma_done_i;
  assign orig_seq_o      = orig_seq_q;
  assign orig_guard_o    = (guard_q != '0);
  assign buf_busy_o      = buf_busy_q;
  assign out_valid_o     = (hand_q == HandOut);

  // The record is complete once its copies have retired, so it is taken into
  // the output register on the way to HandOut, which keeps the buffer select
  // off the port
  dy_region_info_t out_q;

  always_ff @(posedge clk_i) begin
    if ((hand_q == HandCopies) && (copy_count_i[chroma_buffer_q] == '0)) begin
      out_q     <= rec_q[chroma_buffer_q];
      out_q.blk <= blk_q[chroma_buffer_q];
    end
  end

  assign out_o = out_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_out_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_valid_o && !out_ready_i |=> out_valid_o && $stable(
      out_o
  ));

  dy_region_info_t out_live;

  always_comb begin
    out_live     = rec_q[chroma_buffer_q];
    out_live.blk = blk_q[chroma_buffer_q];
  end

  a_out_current :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_valid_o |-> (out_o == out_live));

  a_free_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    free_valid_i |-> buf_busy_q[free_buffer_i]);

  a_new_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) new_i |-> !buf_busy_q[buffer_i]);

  // A region leaves only after its copies have retired
  a_copies_before_handoff :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_valid_o |-> (copy_count_i[chroma_buffer_q] == '0));

  a_outcome_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(split_i && unsplit_i));
`endif

endmodule
