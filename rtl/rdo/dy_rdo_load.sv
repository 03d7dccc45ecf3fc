// =============================================================================
// dy_rdo_load.sv : residual fetch and forward row transform
// =============================================================================

module dy_rdo_load
  import dy_pkg::*;
  import dy_rdo_pkg::*;
#(
    parameter  dy_cfg_t     Cfg           = DyCfg10bit,
    parameter  int unsigned MaxLog2n      = 5,
    parameter  int unsigned PredDepth     = 64,
    parameter  int unsigned SideDepth     = 64,
    parameter  int unsigned T1Slots       = 2,
    localparam int unsigned BitDepth      = Cfg.BitDepth,
    localparam int unsigned MaxN          = 1 << MaxLog2n,
    localparam int unsigned MaxBlocks     = MaxN / 4,
    localparam int unsigned PredAddrWidth = $clog2(PredDepth),
    localparam int unsigned SideAddrWidth = $clog2(SideDepth),
    localparam int unsigned T1SlotWidth   = $clog2(T1Slots),
    localparam int unsigned T1AddrWidth   = $clog2(T1Slots * (MaxN / 4) * (MaxN / 4)),
    localparam int unsigned PredWordWidth = PredSamples * BitDepth,
    localparam int unsigned SideWordWidth = 2 * LaneSamples * BitDepth
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic                            start_i,
    output logic        [       MaxLog2n:2] ready_o,
    input  dy_rdo_job_t                     job_i,
    input  logic        [  T1SlotWidth-1:0] slot_i,
    input  logic        [PredAddrWidth-1:0] pred_base_i,
    input  logic                            pred_upper_i,

    output logic                     pred_re_o,
    output logic [PredAddrWidth-1:0] pred_raddr_o,
    input  logic [PredWordWidth-1:0] pred_rdata_i,

    output logic             orig_req_valid_o,
    output dy_rdo_orig_req_t orig_req_o,
    input  dy_rdo_orig_rsp_t orig_rsp_i,

    output logic                                  t1_we_o,
    output logic [T1AddrWidth-1:0]                t1_waddr_o,
    output logic [    BlkSize-1:0][CoefWidth-1:0] t1_wdata_o,
    output logic                                  t1_done_o,
    output logic [T1SlotWidth-1:0]                t1_done_slot_o,

    output logic                     side_we_o,
    output logic [SideAddrWidth-1:0] side_waddr_o,
    output logic [SideWordWidth-1:0] side_wdata_o
);

  localparam int unsigned IndexWidth = (MaxBlocks > 1) ? $clog2(MaxBlocks) : 1;
  localparam int unsigned OrigDelay = 2;

  typedef logic [IndexWidth-1:0] index_t;

  typedef struct packed {
    logic                   valid;
    index_t                 strip;
    index_t                 block;
    logic                   strip_last;
    logic                   tu_last;
    dy_log2n_t              log2n;
    logic [T1SlotWidth-1:0] slot;
    dy_side_slot_t          side_slot;
    logic                   upper;
  } issue_t;

  typedef struct packed {
    logic [T1SlotWidth-1:0] slot;
    index_t                 strip;
    logic                   tu_last;
  } xform_meta_t;

  // ===========================================================================
  // Issue sequencer
  // ===========================================================================

  logic                            busy;
  logic                            seq_ready;
  // The scan index travels with the job but is used after the transforms
  /* verilator lint_off UNUSEDSIGNAL */
  dy_rdo_job_t                     job_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [  T1SlotWidth-1:0] slot_q;
  logic        [PredAddrWidth-1:0] base_q;
  logic                            upper_q;
  dy_log2n_t                       tu_log2n;
  index_t                          strip_index;
  index_t                          block_index;
  logic                            strip_last;
  index_t                          pred_words;
  logic                            issue_last;
  issue_t                          issue;
  issue_t                          issue_q     [OrigDelay];

  dy_rdo_seq #(
      .MaxLog2n(MaxLog2n),
      .GapScale(1)
  ) u_seq (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .start_i     (start_i),
      .log2n_i     (job_i.log2n),
      .ready_o     (seq_ready),
      .busy_o      (busy),
      .log2n_o     (tu_log2n),
      .strip_o     (strip_index),
      .block_o     (block_index),
      .strip_last_o(strip_last),
      .last_o      (issue_last)
  );

  // Readiness for each TU size
  // The sequencer's gap rule is evaluated for every size, and the lane picks
  // the one of its queue head. That keeps the job port out of the path to
  // ready_o, which would otherwise run straight through this stage.
  logic [IndexWidth+1:0] idle_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      idle_q <= '1;
    end else if (busy) begin
      idle_q <= '0;
    end else if (idle_q != '1) begin
      idle_q <= idle_q + 1'b1;
    end
  end

  always_comb begin
    for (int size = 2; size <= int'(MaxLog2n); size++) begin
      int                    previous;
      int                    next;
      logic [IndexWidth+1:0] gap;
      previous = 1 << (tu_log2n - 2);
      next = 1 << (size - 2);
      gap = (previous > next) ? (IndexWidth + 2)'(previous - next) : '0;
      ready_o[size] = (!busy || issue_last) && (busy ? (gap == '0) : (int'(idle_q) + 1 >= int'(gap)));
    end
  end

  assign pred_words = (tu_log2n <= 4'd3) ? index_t'(1) : index_t'(1 << (tu_log2n - 3));

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      job_q   <= job_i;
      slot_q  <= slot_i;
      base_q  <= pred_base_i;
      upper_q <= pred_upper_i;
    end
  end

  assign issue = '{
          valid: busy,
          strip: strip_index,
          block: block_index,
          strip_last: strip_last,
          tu_last: issue_last,
          log2n: tu_log2n,
          slot: slot_q,
          side_slot: job_q.side_slot,
          upper: upper_q
      };

  assign orig_req_valid_o = busy;
  assign orig_req_o = '{
          tile: job_q.req.tile,
          plane: job_q.req.plane,
          x4: job_q.req.x4 + dy_pos_t'(block_index),
          y4: job_q.req.y4 + dy_pos_t'(strip_index)
      };

  assign pred_re_o = busy && (block_index < pred_words);
  assign pred_raddr_o = base_q + PredAddrWidth'(strip_index * pred_words) +
                        PredAddrWidth'(block_index);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int stage = 0; stage < OrigDelay; stage++) begin
        issue_q[stage] <= '0;
      end
    end else begin
      issue_q[0] <= issue;
      for (int stage = 1; stage < OrigDelay; stage++) begin
        issue_q[stage] <= issue_q[stage-1];
      end
    end
  end

  // ===========================================================================
  // Strip gather
  // ===========================================================================

  issue_t                                              arrive;
  logic   [PredWordWidth-1:0]                          pred_word_q;
  logic   [    StripRows-1:0][MaxN-1:0][ BitDepth-1:0] gather_pred_q;
  logic   [    StripRows-1:0][MaxN-1:0][ BitDepth-1:0] gather_orig_q;
  logic   [    StripRows-1:0][MaxN-1:0][ BitDepth-1:0] merged_pred;
  logic   [    StripRows-1:0][MaxN-1:0][ BitDepth-1:0] merged_orig;
  logic   [    StripRows-1:0][MaxN-1:0][ BitDepth-1:0] held_pred_q;
  logic   [    StripRows-1:0][MaxN-1:0][ BitDepth-1:0] held_orig_q;
  logic   [    StripRows-1:0][MaxN-1:0][CoefWidth-1:0] residual;

  assign arrive = issue_q[OrigDelay-1];

  always_ff @(posedge clk_i) begin
    pred_word_q <= pred_rdata_i;
  end

  // Each gather cell knows, per TU size, which prediction word and sample feed
  // it, so only the word number is compared at run time.
  always_comb begin
    merged_pred = gather_pred_q;
    merged_orig = gather_orig_q;
    for (int row = 0; row < StripRows; row++) begin
      for (int col = 0; col < MaxN; col++) begin
        logic in_tu;
        logic [2:0] word;
        int sample;
        case (arrive.log2n)
          4'd5: begin
            in_tu  = 1'b1;
            word   = 3'(row);
            sample = col % 32;
          end
          4'd4: begin
            in_tu  = (col < 16);
            word   = 3'(row / 2);
            sample = (row % 2) * 16 + col % 16;
          end
          4'd3: begin
            in_tu  = (col < 8);
            word   = '0;
            sample = row * 8 + col % 8;
          end
          default: begin
            in_tu  = (col < 4);
            word   = '0;
            sample = (arrive.upper ? 16 : 0) + row * 4 + col % 4;
          end
        endcase
        if (in_tu && word == 3'(arrive.block)) begin
          merged_pred[row][col] = pred_word_q[sample*BitDepth+:BitDepth];
        end
        if (index_t'(col / 4) == arrive.block) begin
          merged_orig[row][col] = BitDepth'(orig_rsp_i.samples[row*4+col%4]);
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (arrive.valid) begin
      gather_pred_q <= merged_pred;
      gather_orig_q <= merged_orig;
    end
    if (arrive.valid && arrive.strip_last) begin
      held_pred_q <= merged_pred;
      held_orig_q <= merged_orig;
    end
  end

  always_comb begin
    for (int row = 0; row < StripRows; row++) begin
      for (int col = 0; col < MaxN; col++) begin
        residual[row][col] = CoefWidth
            '($signed({1'b0, merged_orig[row][col]}) - $signed({1'b0, merged_pred[row][col]}));
      end
    end
  end

  // ===========================================================================
  // Forward row transform into the first transpose buffer
  // ===========================================================================

  logic                                     xform_valid;
  index_t                                   xform_index;
  logic                                     xform_last;
  logic        [BlkSize-1:0][CoefWidth-1:0] xform_data;
  xform_meta_t                              xform_meta;
  dy_shift_t                                row_shift;

  assign row_shift = dy_shift_t'(arrive.log2n) + dy_shift_t'(BitDepth - 9);

  dy_rdo_xform #(
      .MaxLog2n (MaxLog2n),
      .Inverse  (1'b0),
      .RasterOut(1'b0),
      .OutWidth (CoefWidth),
      .meta_t   (xform_meta_t)
  ) u_row (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .load_i (arrive.valid && arrive.strip_last),
      .strip_i(residual),
      .log2n_i(arrive.log2n),
      .shift_i(row_shift),
      .clip_i (1'b0),
      .meta_i ('{slot: arrive.slot, strip: arrive.strip, tu_last: arrive.tu_last}),
      .valid_o(xform_valid),
      .index_o(xform_index),
      .last_o (xform_last),
      .data_o (xform_data),
      .meta_o (xform_meta)
  );

  assign t1_we_o = xform_valid;
  assign t1_waddr_o     = T1AddrWidth'(int'(xform_meta.slot) * MaxBlocks * MaxBlocks +
                                       int'(xform_meta.strip) * MaxBlocks + int'(xform_index));
  assign t1_wdata_o = xform_data;
  assign t1_done_o = xform_valid && xform_last && xform_meta.tu_last;
  assign t1_done_slot_o = xform_meta.slot;

  // ===========================================================================
  // Raster copy of prediction and original
  // ===========================================================================

  logic          side_busy_q;
  index_t        side_beat_q;
  index_t        side_last_q;
  index_t        side_strip_q;
  dy_log2n_t     side_log2n_q;
  dy_side_slot_t side_slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      side_busy_q <= 1'b0;
      side_beat_q <= '0;
    end else if (arrive.valid && arrive.strip_last) begin
      side_busy_q <= 1'b1;
      side_beat_q <= '0;
    end else if (side_busy_q) begin
      side_busy_q <= (side_beat_q != side_last_q);
      side_beat_q <= side_beat_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (arrive.valid && arrive.strip_last) begin
      side_last_q  <= index_t'((1 << (arrive.log2n - 2)) - 1);
      side_strip_q <= arrive.strip;
      side_log2n_q <= arrive.log2n;
      side_slot_q  <= arrive.side_slot;
    end
  end

  always_comb begin
    logic [2:0] beat;
    beat = 3'(side_beat_q);
    for (int idx = 0; idx < LaneSamples; idx++) begin
      logic [1:0] row;
      // Upper column bits only matter in the large lane
      /* verilator lint_off UNUSEDSIGNAL */
      logic [4:0] col;
      /* verilator lint_on UNUSEDSIGNAL */
      case (side_log2n_q)
        4'd5: begin
          row = beat[2:1];
          col = {beat[0], 4'(idx)};
        end
        4'd4: begin
          row = beat[1:0];
          col = 5'(idx);
        end
        4'd3: begin
          row = {beat[0], 1'(idx / 8)};
          col = 5'(idx % 8);
        end
        default: begin
          row = 2'(idx / 4);
          col = 5'(idx % 4);
        end
      endcase
      side_wdata_o[idx*BitDepth+:BitDepth]               = held_pred_q[row][col[MaxLog2n-1:0]];
      side_wdata_o[(LaneSamples+idx)*BitDepth+:BitDepth] = held_orig_q[row][col[MaxLog2n-1:0]];
    end
  end

  assign side_we_o = side_busy_q;
  assign side_waddr_o = SideAddrWidth'(int'(side_slot_q) * MaxBlocks * MaxBlocks +
                                       (int'(side_strip_q) << (side_log2n_q - 2)) +
                                       int'(side_beat_q));

`ifndef SYNTHESIS
  a_ready_matches_seq :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                                        (job_i.log2n >= 4'd2 && job_i.log2n <= 4'(MaxLog2n)) |->
                                        ready_o[job_i.log2n[$clog2(
      MaxLog2n+1
  )-1:0]] == seq_ready);
  a_lane_size :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                                        start_i |-> (job_i.log2n <= 4'(MaxLog2n)));
`endif

endmodule
