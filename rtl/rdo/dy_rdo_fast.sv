// =============================================================================
// dy_rdo_fast.sv : one-beat pipeline for 4x4 TUs of the small lane
// =============================================================================

module dy_rdo_fast
  import dy_pkg::*;
  import dy_rdo_pkg::*;
#(
    parameter  dy_cfg_t     Cfg           = DyCfg10bit,
    localparam int unsigned BitDepth      = Cfg.BitDepth,
    localparam int unsigned PredWordWidth = PredSamples * BitDepth
) (
    input logic clk_i,
    input logic rst_ni,

    input dy_weights_t weights_i,

    input  logic        req_valid_i,
    output logic        req_ready_o,
    input  dy_rdo_job_t req_i,

    // Shared reads and result ports of the small lane
    output logic        pending_o,
    input  logic        shared_busy_i,
    input  logic        beat_taken_i,
    input  logic        rsp_taken_i,
    output logic        issue_o,
    output dy_rdo_job_t issue_job_o,

    input logic             [PredWordWidth-1:0] pred_rdata_i,
    input dy_rdo_orig_rsp_t                     orig_rsp_i,

    output logic         data_valid_o,
    output dy_rdo_data_t data_o,

    output logic        rsp_valid_o,
    output dy_rdo_rsp_t rsp_o
);

  localparam int unsigned Stages = FastRspDelay;
  localparam int unsigned Log2Size = 2;
  localparam int unsigned SampleBits = BitDepth + 1;
  localparam int unsigned PartialWidth = SampleBits + 10;
  localparam int unsigned RowShift = Log2Size + BitDepth - 9;
  localparam int unsigned ColShift = Log2Size + 6;
  localparam int unsigned InvColShift = 7;
  localparam int unsigned InvRowShift = 20 - BitDepth;
  localparam int unsigned DequantShift = BitDepth + Log2Size - 5;
  localparam int unsigned QuantScaleWidth = 15;
  localparam int unsigned QbitsWidth = 5;
  localparam int unsigned DequantScaleWidth = 14;
  localparam int unsigned DequantShiftWidth = 2;
  localparam int unsigned QuantRound = 171;
  localparam int unsigned ScaledWidth = 31;
  localparam int unsigned ProductWidth = CoefWidth + DequantScaleWidth + 1;
  localparam int unsigned SquareWidth = 2 * BitDepth;
  localparam int unsigned MaxSample = (1 << BitDepth) - 1;

  typedef logic [BlkSize-1:0][BitDepth-1:0] samples_t;
  typedef logic [BlkSize-1:0][CoefWidth-1:0] block_t;

  typedef struct packed {
    dy_rdo_job_t                  job;
    logic                         upper;
    logic [QuantScaleWidth-1:0]   quant_scale;
    logic [QbitsWidth-1:0]        qbits;
    logic [ScaledWidth-1:0]       offset;
    logic [DequantScaleWidth-1:0] dequant_scale;
    logic [DequantShiftWidth-1:0] dequant_shift;
  } stage_t;

  // ===========================================================================
  // Request queue and issue
  // ===========================================================================

  logic              head_valid;
  dy_rdo_job_t       head;
  logic        [1:0] req_count;
  logic              issue;
  stage_t            issue_stage;

  dy_fifo #(
      .data_t(dy_rdo_job_t),
      .Depth (2)
  ) u_req_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (req_valid_i),
      .in_ready_o (req_ready_o),
      .in_data_i  (req_i),
      .out_valid_o(head_valid),
      .out_ready_i(issue),
      .out_data_o (head),
      .count_o    (req_count)
  );

  // A job issues only when its beat and response cycles are free of small
  // lane results, so nothing behind the issue ever waits
  assign issue       = head_valid && !shared_busy_i && !beat_taken_i && !rsp_taken_i;
  assign pending_o   = head_valid;
  assign issue_o     = issue;
  assign issue_job_o = head;

  // Quantizer constants of a 4x4 TU. The dequantizer's up shift qP / 6 + 4
  // and its bdShift are folded into one scale and one right shift.
  always_comb begin
    int qp_div;
    int qp_mod;
    int qbits;
    int up_shift;
    qp_div = int'(QpDiv6[head.req.qp_prime]);
    qp_mod = int'(QpMod6[head.req.qp_prime]);
    qbits = 29 - int'(BitDepth) - int'(Log2Size) + qp_div;
    up_shift = qp_div + 4 - int'(DequantShift);
    issue_stage.job = head;
    issue_stage.upper = (head.req.plane == PlaneY) && head.req.pred_slot[0];
    issue_stage.quant_scale = QuantScale[qp_mod];
    issue_stage.qbits = QbitsWidth'(qbits);
    issue_stage.offset = ScaledWidth'(QuantRound) << (qbits - 9);
    issue_stage.dequant_scale = DequantScaleWidth'(LevelScale[qp_mod]) << ((up_shift > 0) ?
                                                                          up_shift : 0);
    issue_stage.dequant_shift = DequantShiftWidth'((up_shift < 0) ? -up_shift : 0);
  end

  // ===========================================================================
  // Stage controls
  // ===========================================================================

  logic   [Stages:1] valid_q;
  stage_t            stage_q [1:Stages];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Stages-1:1], issue};
    end
  end

  // Job fields travel with the valid bit but need no reset
  always_ff @(posedge clk_i) begin
    stage_q[1] <= issue_stage;
    for (int stage = 2; stage <= Stages; stage++) begin
      stage_q[stage] <= stage_q[stage-1];
    end
  end

  // ===========================================================================
  // Stage 1: prediction and its row products
  // ===========================================================================

  samples_t                                 pred;
  logic     [BlkSize-1:0][  SampleBits-1:0] pred_wide;
  logic     [BlkSize-1:0][PartialWidth-1:0] pred_partial_q;
  samples_t                                 pred_q         [2:8];

  always_comb begin
    for (int idx = 0; idx < BlkSize; idx++) begin
      pred[idx] = pred_rdata_i[((stage_q[1].upper?LaneSamples : 0)+idx)*BitDepth+:BitDepth];
      pred_wide[idx] = {1'b0, pred[idx]};
    end
  end

  // Minus the prediction's share of the row transform, so the row stage adds
  // only the original
  dy_rdo_fast_xform #(
      .Inverse (1'b0),
      .Vertical(1'b0),
      .Negate  (1'b1),
      .InWidth (SampleBits),
      .AddWidth(1),
      .OutWidth(PartialWidth),
      .Shift   (0),
      .Round   (0),
      .Clip    (1'b0)
  ) u_pred_row (
      .clk_i(clk_i),
      .dst_i(stage_q[1].job.dst),
      .x_i  (pred_wide),
      .add_i('0),
      .y_o  (pred_partial_q)
  );

  // ===========================================================================
  // Stage 2: original and forward row transform
  // ===========================================================================

  samples_t                               orig;
  logic     [BlkSize-1:0][SampleBits-1:0] orig_wide;
  logic     [BlkSize-1:0][SampleBits-1:0] resid;
  block_t                                 row_q;
  samples_t                               orig_q    [3:9];
  logic     [BlkSize-1:0][SampleBits-1:0] resid_q   [3:8];

  always_comb begin
    for (int idx = 0; idx < BlkSize; idx++) begin
      orig[idx]      = orig_rsp_i.samples[idx][BitDepth-1:0];
      orig_wide[idx] = {1'b0, orig[idx]};
      resid[idx]     = {1'b0, orig[idx]} - {1'b0, pred_q[2][idx]};
    end
  end

  dy_rdo_fast_xform #(
      .Inverse (1'b0),
      .Vertical(1'b0),
      .Negate  (1'b0),
      .InWidth (SampleBits),
      .AddWidth(PartialWidth),
      .OutWidth(CoefWidth),
      .Shift   (RowShift),
      .Round   (1 << (RowShift - 1)),
      .Clip    (1'b0)
  ) u_row (
      .clk_i(clk_i),
      .dst_i(stage_q[2].job.dst),
      .x_i  (orig_wide),
      .add_i(pred_partial_q),
      .y_o  (row_q)
  );

  // ===========================================================================
  // Stage 3: forward column transform
  // ===========================================================================

  block_t coef_q;

  dy_rdo_fast_xform #(
      .Inverse (1'b0),
      .Vertical(1'b1),
      .Negate  (1'b0),
      .InWidth (CoefWidth),
      .AddWidth(1),
      .OutWidth(CoefWidth),
      .Shift   (ColShift),
      .Round   (1 << (ColShift - 1)),
      .Clip    (1'b1)
  ) u_col (
      .clk_i(clk_i),
      .dst_i(stage_q[3].job.dst),
      .x_i  (row_q),
      .add_i('0),
      .y_o  (coef_q)
  );

  // ===========================================================================
  // Stages 4 and 5: quantization
  // ===========================================================================

  logic   [BlkSize-1:0][ScaledWidth-1:0] scaled_q;
  logic   [BlkSize-1:0]                  negative_q;
  block_t                                level_q;

  // The magnitude is the inverted value plus one, and the one joins the sum
  // as a second copy of the scale, so the stage keeps a single adder
  always_ff @(posedge clk_i) begin
    for (int idx = 0; idx < BlkSize; idx++) begin
      logic                 negative;
      logic [CoefWidth-1:0] folded;
      negative = coef_q[idx][CoefWidth-1];
      folded   = coef_q[idx] ^ {CoefWidth{negative}};
      scaled_q[idx] <= ScaledWidth'(folded) * ScaledWidth'(stage_q[4].quant_scale) +
          (negative ? ScaledWidth'(stage_q[4].quant_scale) : '0) + stage_q[4].offset;
      negative_q[idx] <= negative;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int idx = 0; idx < BlkSize; idx++) begin
      logic [ScaledWidth-1:0] quotient;
      logic [  CoefWidth-1:0] magnitude;
      quotient  = scaled_q[idx] >> stage_q[5].qbits;
      magnitude = (quotient > ScaledWidth'(32767)) ? CoefWidth'(32767) : CoefWidth'(quotient);
      level_q[idx] <= negative_q[idx] ? -magnitude : magnitude;
    end
  end

  // ===========================================================================
  // Stage 6: dequantization, scan order and rate counts
  // ===========================================================================

  block_t dequant_q;
  block_t scan_q    [7:9];

  always_ff @(posedge clk_i) begin
    for (int idx = 0; idx < BlkSize; idx++) begin
      logic signed [ProductWidth-1:0] product;
      logic signed [ProductWidth-1:0] shifted;
      product = ProductWidth'($signed(level_q[idx])) *
          $signed({1'b0, (ProductWidth - 1)'(stage_q[6].dequant_scale)}) +
          ((stage_q[6].dequant_shift != '0) ?
           ProductWidth'(1) << (stage_q[6].dequant_shift - 1'b1) : '0);
      shifted = product >>> stage_q[6].dequant_shift;
      if (shifted > ProductWidth'(32767)) begin
        dequant_q[idx] <= CoefWidth'(32767);
      end else if (shifted < -ProductWidth'(32768)) begin
        dequant_q[idx] <= CoefWidth'(-32768);
      end else begin
        dequant_q[idx] <= CoefWidth'(shifted);
      end
      scan_q[7][idx] <= level_q[ScanFwd[2][stage_q[6].job.scan_idx][idx]];
    end
  end

  dy_bits_t                 bits;
  logic                     cbf;
  logic     [CostWidth-1:0] lambda_term;

  dy_rdo_fast_rate u_rate (
      .clk_i        (clk_i),
      .weights_i    (weights_i),
      .level_i      (level_q),
      .scan_idx_i   (stage_q[6].job.scan_idx),
      .mode_bits_i  (stage_q[7].job.req.mode_bits),
      .lambda_i     (stage_q[8].job.req.lambda),
      .bits_o       (bits),
      .cbf_o        (cbf),
      .lambda_term_o(lambda_term)
  );

  // ===========================================================================
  // Stages 7 and 8: inverse transform with the prediction added
  // ===========================================================================

  block_t                                         inv_col_q;
  logic   [BlkSize-1:0][InvRowShift+BitDepth+1:0] pred_scaled;
  logic   [BlkSize-1:0][InvRowShift+BitDepth+1:0] resid_scaled;
  block_t                                         sum_q;
  block_t                                         diff_q;

  dy_rdo_fast_xform #(
      .Inverse (1'b1),
      .Vertical(1'b1),
      .Negate  (1'b0),
      .InWidth (CoefWidth),
      .AddWidth(1),
      .OutWidth(CoefWidth),
      .Shift   (InvColShift),
      .Round   (1 << (InvColShift - 1)),
      .Clip    (1'b1)
  ) u_inv_col (
      .clk_i(clk_i),
      .dst_i(stage_q[7].job.dst),
      .x_i  (dequant_q),
      .add_i('0),
      .y_o  (inv_col_q)
  );

  always_comb begin
    for (int idx = 0; idx < BlkSize; idx++) begin
      pred_scaled[idx]  = (InvRowShift + BitDepth + 2)'({2'b00, pred_q[8][idx]}) << InvRowShift;
      resid_scaled[idx] = (InvRowShift + BitDepth + 2)'($signed(resid_q[8][idx])) << InvRowShift;
    end
  end

  // The sum gives the unclipped reconstruction pred + r', and the difference
  // the error orig - (pred + r'), floored the same way
  dy_rdo_fast_xform #(
      .Inverse (1'b1),
      .Vertical(1'b0),
      .Negate  (1'b0),
      .InWidth (CoefWidth),
      .AddWidth(InvRowShift + BitDepth + 2),
      .OutWidth(CoefWidth),
      .Shift   (InvRowShift),
      .Round   (1 << (InvRowShift - 1)),
      .Clip    (1'b0)
  ) u_inv_row (
      .clk_i(clk_i),
      .dst_i(stage_q[8].job.dst),
      .x_i  (inv_col_q),
      .add_i(pred_scaled),
      .y_o  (sum_q)
  );

  dy_rdo_fast_xform #(
      .Inverse (1'b1),
      .Vertical(1'b0),
      .Negate  (1'b1),
      .InWidth (CoefWidth),
      .AddWidth(InvRowShift + BitDepth + 2),
      .OutWidth(CoefWidth),
      .Shift   (InvRowShift),
      .Round   ((1 << (InvRowShift - 1)) - 1),
      .Clip    (1'b0)
  ) u_inv_diff (
      .clk_i(clk_i),
      .dst_i(stage_q[8].job.dst),
      .x_i  (inv_col_q),
      .add_i(resid_scaled),
      .y_o  (diff_q)
  );

  // ===========================================================================
  // Stage 9: reconstruction and squared error
  // ===========================================================================

  samples_t                                recon;
  logic     [BlkSize-1:0][SquareWidth-1:0] square_q;

  // A clipped sample has error orig or orig - max, whose square is that of
  // the inverted original, so no subtraction sits ahead of the squares
  always_comb begin
    for (int idx = 0; idx < BlkSize; idx++) begin
      if (sum_q[idx][CoefWidth-1]) begin
        recon[idx] = '0;
      end else if (sum_q[idx] > CoefWidth'(MaxSample)) begin
        recon[idx] = BitDepth'(MaxSample);
      end else begin
        recon[idx] = BitDepth'(sum_q[idx]);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int idx = 0; idx < BlkSize; idx++) begin
      logic signed [SampleBits-1:0] error;
      if (sum_q[idx][CoefWidth-1]) begin
        error = $signed({1'b0, orig_q[9][idx]});
      end else if (sum_q[idx] > CoefWidth'(MaxSample)) begin
        error = $signed({1'b0, ~orig_q[9][idx]});
      end else begin
        error = $signed(diff_q[idx][SampleBits-1:0]);
      end
      square_q[idx] <= SquareWidth'(error * error);
    end
  end

  always_comb begin
    data_valid_o    = valid_q[9];
    data_o.tile     = stage_q[9].job.req.tile;
    data_o.plane    = stage_q[9].job.req.plane;
    data_o.level    = stage_q[9].job.req.level;
    data_o.x4       = stage_q[9].job.req.x4;
    data_o.y4       = stage_q[9].job.req.y4;
    data_o.rdo_cand = stage_q[9].job.req.rdo_cand;
    data_o.epoch    = stage_q[9].job.req.epoch;
    data_o.beat     = '0;
    for (int idx = 0; idx < BlkSize; idx++) begin
      data_o.recon[idx]               = '0;
      data_o.recon[idx][BitDepth-1:0] = recon[idx];
      data_o.coef[idx]                = scan_q[9][idx];
    end
  end

  // ===========================================================================
  // Stage 10: distortion, cost and response
  // ===========================================================================

  // The cost has its own adder tree so that it does not wait for the SSE
  dy_sse_t  sse;
  dy_cost_t cost;

  always_comb begin
    sse  = '0;
    cost = lambda_term;
    for (int idx = 0; idx < BlkSize; idx++) begin
      sse  = sse + SseWidth'(square_q[idx]);
      cost = cost + CostWidth'(square_q[idx]);
    end
  end

  always_comb begin
    rsp_valid_o    = valid_q[10];
    rsp_o.tile     = stage_q[10].job.req.tile;
    rsp_o.plane    = stage_q[10].job.req.plane;
    rsp_o.level    = stage_q[10].job.req.level;
    rsp_o.x4       = stage_q[10].job.req.x4;
    rsp_o.y4       = stage_q[10].job.req.y4;
    rsp_o.rdo_cand = stage_q[10].job.req.rdo_cand;
    rsp_o.epoch    = stage_q[10].job.req.epoch;
    rsp_o.sse      = sse;
    rsp_o.bits     = bits;
    rsp_o.cost     = cost;
    rsp_o.cbf      = cbf;
  end

  // ===========================================================================
  // Sample delays
  // ===========================================================================

  always_ff @(posedge clk_i) begin
    pred_q[2] <= pred;
    for (int stage = 3; stage <= 8; stage++) begin
      pred_q[stage] <= pred_q[stage-1];
    end
    orig_q[3]  <= orig;
    resid_q[3] <= resid;
    for (int stage = 4; stage <= 9; stage++) begin
      orig_q[stage] <= orig_q[stage-1];
    end
    for (int stage = 4; stage <= 8; stage++) begin
      resid_q[stage] <= resid_q[stage-1];
    end
    scan_q[8] <= scan_q[7];
    scan_q[9] <= scan_q[8];
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_fast_size :
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_valid_i |-> req_i.log2n == 4'd2);
  a_fast_dst_luma :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                                       req_valid_i |-> req_i.dst == (req_i.req.plane == PlaneY));
  a_fast_fifo_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_count <= 2'd2);
  a_fast_qp_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                                       issue |-> int'(head.req.qp_prime) <=
                                       51 + 6 * (int'(BitDepth) - 8));
`endif

endmodule
