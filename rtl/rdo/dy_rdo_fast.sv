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
  localparam int unsigned JobStages = FastRspDelay - 1;
  localparam int unsigned Log2Size = 2;
  localparam int unsigned SampleBits = BitDepth + 1;
  localparam int unsigned PartialWidth = SampleBits + 10;
  localparam int unsigned RowShift = Log2Size + BitDepth - 9;
  localparam int unsigned ColShift = Log2Size + 6;
  localparam int unsigned InvColShift = 7;
  localparam int unsigned InvRowShift = 20 - BitDepth;
  localparam int unsigned DequantShift = BitDepth + Log2Size - 5;
  localparam int unsigned QuantScaleWidth = 15;
  localparam int unsigned LevelScaleWidth = 7;
  localparam int unsigned UpShiftWidth = 4;
  localparam int unsigned MaxUpShift = 10;
  localparam int unsigned QuantRound = 171;
  localparam int unsigned ScaledWidth = 31;
  localparam int unsigned SquareWidth = 2 * BitDepth;
  localparam int unsigned MaxSample = (1 << BitDepth) - 1;

  typedef logic [BlkSize-1:0][BitDepth-1:0] samples_t;
  typedef logic [BlkSize-1:0][CoefWidth-1:0] block_t;

  typedef struct packed {
    dy_rdo_job_t                job;
    logic                       upper;
    logic [QuantScaleWidth-1:0] quant_scale;
    logic [ScaledWidth-1:0]     offset;
    logic [LevelScaleWidth-1:0] level_scale;
    logic [UpShiftWidth-1:0]    up_shift;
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
  // less its bdShift is taken three higher, so that it never goes negative,
  // and the three come off after the product with the rounding constant 4.
  always_comb begin
    int qp_div;
    int qp_mod;
    int qbits;
    qp_div = int'(QpDiv6[head.req.qp_prime]);
    qp_mod = int'(QpMod6[head.req.qp_prime]);
    qbits = 29 - int'(BitDepth) - int'(Log2Size) + qp_div;
    issue_stage.job = head;
    issue_stage.upper = (head.req.plane == PlaneY) && head.req.pred_slot[0];
    issue_stage.quant_scale = QuantScale[qp_mod];
    issue_stage.offset = ScaledWidth'(QuantRound) << (qbits - 9);
    issue_stage.level_scale = LevelScale[qp_mod];
    issue_stage.up_shift = UpShiftWidth'(qp_div + 7 - int'(DequantShift));
  end

  // ===========================================================================
  // Stage controls
  // ===========================================================================

  logic   [Stages:1] valid_q;
  stage_t            stage_q [1:JobStages];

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
    for (int stage = 2; stage <= JobStages; stage++) begin
      stage_q[stage] <= stage_q[stage-1];
    end
  end

  // ===========================================================================
  // Stages 1 and 2: port registers and the prediction row products
  // ===========================================================================

  samples_t                                 pred;
  samples_t                                 orig;
  logic     [BlkSize-1:0][  SampleBits-1:0] pred_wide;
  logic     [BlkSize-1:0][PartialWidth-1:0] pred_partial_q;
  samples_t                                 pred_q         [ 2:3];
  samples_t                                 orig_q         [3:10];

  always_comb begin
    for (int idx = 0; idx < BlkSize; idx++) begin
      pred[idx] = pred_rdata_i[((stage_q[1].upper?LaneSamples : 0)+idx)*BitDepth+:BitDepth];
      orig[idx] = orig_rsp_i.samples[idx][BitDepth-1:0];
      pred_wide[idx] = {1'b0, pred_q[2][idx]};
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
      .dst_i(stage_q[2].job.dst),
      .x_i  (pred_wide),
      .add_i('0),
      .y_o  (pred_partial_q)
  );

  // ===========================================================================
  // Stage 3: forward row transform
  // ===========================================================================

  logic   [BlkSize-1:0][SampleBits-1:0] orig_wide;
  logic   [BlkSize-1:0][SampleBits-1:0] resid;
  block_t                               row_q;
  logic   [BlkSize-1:0][SampleBits-1:0] resid_q   [4:9];

  always_comb begin
    for (int idx = 0; idx < BlkSize; idx++) begin
      orig_wide[idx] = {1'b0, orig_q[3][idx]};
      resid[idx]     = {1'b0, orig_q[3][idx]} - {1'b0, pred_q[3][idx]};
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
      .dst_i(stage_q[3].job.dst),
      .x_i  (orig_wide),
      .add_i(pred_partial_q),
      .y_o  (row_q)
  );

  // ===========================================================================
  // Stage 4: forward column transform
  // ===========================================================================

  // The clip to 16 bits is left out because it never acts on a 4x4 block. A
  // row of the DCT or DST has magnitudes summing to at most 256, so the row
  // pass and then the column pass stay within 2**BitDepth * 2**15 / 2**8
  // before their shifts, that is within 32,736. The extra output bit only
  // feeds the assertion.
  logic   [BlkSize-1:0][CoefWidth:0] col_q;
  block_t                            coef;

  dy_rdo_fast_xform #(
      .Inverse (1'b0),
      .Vertical(1'b1),
      .Negate  (1'b0),
      .InWidth (CoefWidth),
      .AddWidth(1),
      .OutWidth(CoefWidth + 1),
      .Shift   (ColShift),
      .Round   (1 << (ColShift - 1)),
      .Clip    (1'b0)
  ) u_col (
      .clk_i(clk_i),
      .dst_i(stage_q[4].job.dst),
      .x_i  (row_q),
      .add_i('0),
      .y_o  (col_q)
  );

  always_comb begin
    for (int idx = 0; idx < BlkSize; idx++) begin
      coef[idx] = col_q[idx][CoefWidth-1:0];
    end
  end

  // ===========================================================================
  // Stage 5: quantizer product
  // ===========================================================================

  // The quantizer shift is always the dequantizer up shift plus 17, and the
  // scaled value has 31 bits, so only its upper 14 bits reach a level, which
  // therefore never meets the clamp at 32,767. The product's rows are reduced
  // to two here, and only the carry out of the low 17 bits is resolved. The
  // magnitude is the inverted value plus one, and the one joins the rows as
  // a second copy of the scale.
  localparam int unsigned QuantRows = QuantScaleWidth + 2;
  localparam int unsigned DropBits = 17;
  localparam int unsigned UpLevelWidth = ScaledWidth - DropBits;

  typedef logic [ScaledWidth-1:0] row_t;

  function automatic int rows_after(input int levels);
    int count;
    count = QuantRows;
    for (int step = 0; step < levels; step++) begin
      count = 2 * (count / 3) + count % 3;
    end
    return count;
  endfunction

  function automatic int tree_levels();
    int levels;
    levels = 0;
    while (rows_after(
        levels
    ) > 2) begin
      levels++;
    end
    return levels;
  endfunction

  localparam int unsigned TreeLevels = tree_levels();

  logic [BlkSize-1:0][UpLevelWidth-1:0] upper_sum_q;
  logic [BlkSize-1:0][UpLevelWidth-1:0] upper_carry_q;
  logic [BlkSize-1:0]                   low_carry_q;
  logic [BlkSize-1:0]                   negative_q    [6:7];

  always_ff @(posedge clk_i) begin
    for (int idx = 0; idx < BlkSize; idx++) begin
      logic                 negative;
      logic [CoefWidth-1:0] folded;
      row_t                 rows     [QuantRows];
      logic [   DropBits:0] low;
      negative = coef[idx][CoefWidth-1];
      folded   = coef[idx] ^ {CoefWidth{negative}};
      for (int bit_idx = 0; bit_idx < QuantScaleWidth; bit_idx++) begin
        rows[bit_idx] = stage_q[5].quant_scale[bit_idx] ? row_t'(folded) << bit_idx : '0;
      end
      rows[QuantScaleWidth]   = negative ? row_t'(stage_q[5].quant_scale) : '0;
      rows[QuantScaleWidth+1] = stage_q[5].offset;

      // Carry-save levels of full adders
      for (int depth = 0; depth < int'(TreeLevels); depth++) begin
        row_t next[QuantRows];
        next = rows;
        for (int group = 0; group < int'(QuantRows) / 3; group++) begin
          if (group < rows_after(depth) / 3) begin
            next[2*group] = rows[3*group] ^ rows[3*group+1] ^ rows[3*group+2];
            next[2*group+1] = ((rows[3*group] & rows[3*group+1]) | (rows[3*group] & rows[3*group+2]) |
                               (rows[3*group+1] & rows[3*group+2])) << 1;
          end
        end
        for (int rest = 0; rest < 2; rest++) begin
          if (rest < rows_after(depth) % 3) begin
            next[2*(rows_after(depth)/3)+rest] = rows[3*(rows_after(depth)/3)+rest];
          end
        end
        rows = next;
      end

      low = (DropBits + 1)'(rows[0][DropBits-1:0]) + (DropBits + 1)'(rows[1][DropBits-1:0]);
      upper_sum_q[idx]   <= rows[0][ScaledWidth-1:DropBits];
      upper_carry_q[idx] <= rows[1][ScaledWidth-1:DropBits];
      low_carry_q[idx]   <= low[DropBits];
      negative_q[6][idx] <= negative;
    end
  end

  // ===========================================================================
  // Stage 6: level and dequantizer product
  // ===========================================================================

  // The level shifted up by the dequantizer shift is the upper part with its
  // low up-shift bits cleared, so the level scale product needs no shifter
  localparam int unsigned DequantWidth = UpLevelWidth + LevelScaleWidth;
  localparam int unsigned RoundedWidth = DequantWidth + 2;

  logic [BlkSize-1:0][   CoefWidth-1:0] magnitude_q;
  logic [BlkSize-1:0][DequantWidth-1:0] dequant_product_q;

  always_ff @(posedge clk_i) begin
    logic [UpLevelWidth-1:0] keep;
    keep = {UpLevelWidth{1'b1}} << stage_q[6].up_shift;
    for (int idx = 0; idx < BlkSize; idx++) begin
      logic [UpLevelWidth-1:0] upper;
      upper = upper_sum_q[idx] + upper_carry_q[idx] + UpLevelWidth'(low_carry_q[idx]);
      magnitude_q[idx] <= CoefWidth'(upper >> stage_q[6].up_shift);
      dequant_product_q[idx] <= DequantWidth'(upper & keep) * DequantWidth'(stage_q[6].level_scale);
    end
  end

  // ===========================================================================
  // Stage 7: dequantization, scan order and rate counts
  // ===========================================================================

  block_t signed_level;
  block_t dequant_q;
  block_t scan_q       [8:10];

  always_comb begin
    for (int idx = 0; idx < BlkSize; idx++) begin
      signed_level[idx] = negative_q[7][idx] ? -magnitude_q[idx] : magnitude_q[idx];
    end
  end

  // A negative level gives (4 - product) >> 3, taken as the inverted product
  // plus five
  always_ff @(posedge clk_i) begin
    for (int idx = 0; idx < BlkSize; idx++) begin
      logic signed [RoundedWidth-1:0] rounded;
      logic signed [RoundedWidth-4:0] value;
      rounded = $signed(RoundedWidth'(dequant_product_q[idx]) ^ {RoundedWidth{negative_q[7][idx]}})
          + $signed(RoundedWidth'(negative_q[7][idx] ? 5 : 4));
      value = (RoundedWidth - 3)'(rounded >>> 3);
      if (!value[RoundedWidth-4] && (|value[RoundedWidth-5:15])) begin
        dequant_q[idx] <= CoefWidth'(32767);
      end else if (value[RoundedWidth-4] && !(&value[RoundedWidth-5:15])) begin
        dequant_q[idx] <= CoefWidth'(-32768);
      end else begin
        dequant_q[idx] <= CoefWidth'(value);
      end
      scan_q[8][idx] <= signed_level[ScanFwd[2][stage_q[7].job.scan_idx][idx]];
    end
  end

  dy_bits_t                 bits;
  logic                     cbf;
  logic     [CostWidth-1:0] lambda_term;

  dy_rdo_fast_rate u_rate (
      .clk_i        (clk_i),
      .weights_i    (weights_i),
      .magnitude_i  (magnitude_q),
      .scan_idx_i   (stage_q[7].job.scan_idx),
      .mode_bits_i  (stage_q[8].job.req.mode_bits),
      .lambda_i     (stage_q[9].job.req.lambda),
      .bits_o       (bits),
      .cbf_o        (cbf),
      .lambda_term_o(lambda_term)
  );

  // ===========================================================================
  // Stages 8 and 9: inverse transform
  // ===========================================================================

  block_t inv_col_q;
  block_t diff_q;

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
      .dst_i(stage_q[8].job.dst),
      .x_i  (dequant_q),
      .add_i('0),
      .y_o  (inv_col_q)
  );

  // The row pass returns orig - pred - r' directly: its weights are negated,
  // the residual enters shifted up, and the rounding constant becomes
  // 2**(shift - 1) - 1 so that the floor of the negated sum is exact
  localparam int unsigned ResidAddWidth = SampleBits + InvRowShift;

  logic [BlkSize-1:0][ResidAddWidth-1:0] resid_up;

  always_comb begin
    for (int idx = 0; idx < BlkSize; idx++) begin
      resid_up[idx] = ResidAddWidth'($signed(resid_q[9][idx])) << InvRowShift;
    end
  end

  dy_rdo_fast_xform #(
      .Inverse (1'b1),
      .Vertical(1'b0),
      .Negate  (1'b1),
      .InWidth (CoefWidth),
      .AddWidth(ResidAddWidth),
      .OutWidth(CoefWidth),
      .Shift   (InvRowShift),
      .Round   ((1 << (InvRowShift - 1)) - 1),
      .Clip    (1'b0)
  ) u_inv_row (
      .clk_i(clk_i),
      .dst_i(stage_q[9].job.dst),
      .x_i  (inv_col_q),
      .add_i(resid_up),
      .y_o  (diff_q)
  );

  // ===========================================================================
  // Stage 10: reconstruction, data beat and squared error
  // ===========================================================================

  // The residual r' is below 2**13 in magnitude, so orig - pred - r' and the
  // reconstruction orig less that fit 16 bits
  block_t                                  sum;
  samples_t                                recon;
  logic     [BlkSize-1:0][SquareWidth-1:0] square_q;

  always_comb begin
    for (int idx = 0; idx < BlkSize; idx++) begin
      sum[idx] = CoefWidth'(orig_q[10][idx]) - diff_q[idx];
    end
  end

  always_comb begin
    for (int idx = 0; idx < BlkSize; idx++) begin
      if (sum[idx][CoefWidth-1]) begin
        recon[idx] = '0;
      end else if (|sum[idx][CoefWidth-2:BitDepth]) begin
        recon[idx] = BitDepth'(MaxSample);
      end else begin
        recon[idx] = BitDepth'(sum[idx]);
      end
    end
  end

  // A clipped sample has error orig or orig - max, whose square is that of
  // the inverted original. All three squares are formed from registers and
  // the clip picks one, so no adder sits ahead of a square.
  always_ff @(posedge clk_i) begin
    for (int idx = 0; idx < BlkSize; idx++) begin
      logic signed [ SampleBits-1:0] error;
      logic        [SquareWidth-1:0] square_low;
      logic        [SquareWidth-1:0] square_high;
      logic        [SquareWidth-1:0] square_diff;
      logic        [   BitDepth-1:0] inverted;
      error       = $signed(diff_q[idx][SampleBits-1:0]);
      inverted    = ~orig_q[10][idx];
      square_low  = SquareWidth'(orig_q[10][idx]) * SquareWidth'(orig_q[10][idx]);
      square_high = SquareWidth'(inverted) * SquareWidth'(inverted);
      square_diff = SquareWidth'(error * error);
      if (sum[idx][CoefWidth-1]) begin
        square_q[idx] <= square_low;
      end else if (|sum[idx][CoefWidth-2:BitDepth]) begin
        square_q[idx] <= square_high;
      end else begin
        square_q[idx] <= square_diff;
      end
    end
  end

  always_comb begin
    data_valid_o    = valid_q[FastBeatDelay];
    data_o.tile     = stage_q[FastBeatDelay].job.req.tile;
    data_o.plane    = stage_q[FastBeatDelay].job.req.plane;
    data_o.level    = stage_q[FastBeatDelay].job.req.level;
    data_o.x4       = stage_q[FastBeatDelay].job.req.x4;
    data_o.y4       = stage_q[FastBeatDelay].job.req.y4;
    data_o.rdo_cand = stage_q[FastBeatDelay].job.req.rdo_cand;
    data_o.epoch    = stage_q[FastBeatDelay].job.req.epoch;
    data_o.beat     = '0;
    for (int idx = 0; idx < BlkSize; idx++) begin
      data_o.recon[idx]               = '0;
      data_o.recon[idx][BitDepth-1:0] = recon[idx];
      data_o.coef[idx]                = scan_q[10][idx];
    end
  end

  // ===========================================================================
  // Stage 11: distortion, cost and the response register
  // ===========================================================================

  // The cost has its own adder tree so that it does not wait for the SSE.
  // Sixteen squares stay below 2**(SquareWidth + 4), so both trees are that
  // wide, and the upper cost bits take the tree's carry by selection.
  localparam int unsigned TreeWidth = SquareWidth + 4;

  localparam int unsigned CostHighWidth = CostWidth - TreeWidth;

  logic        [    TreeWidth-1:0] square_sum;
  logic        [      TreeWidth:0] cost_low;
  logic        [CostHighWidth-1:0] lambda_high;
  logic        [CostHighWidth-1:0] lambda_high_next;
  dy_rdo_rsp_t                     rsp_q;

  assign lambda_high      = lambda_term[CostWidth-1:TreeWidth];
  assign lambda_high_next = lambda_high + 1'b1;

  always_comb begin
    square_sum = '0;
    cost_low   = (TreeWidth + 1)'(lambda_term[TreeWidth-1:0]);
    for (int idx = 0; idx < BlkSize; idx++) begin
      square_sum = square_sum + TreeWidth'(square_q[idx]);
      cost_low   = cost_low + (TreeWidth + 1)'(square_q[idx]);
    end
  end

  always_ff @(posedge clk_i) begin
    rsp_q.tile <= stage_q[11].job.req.tile;
    rsp_q.plane <= stage_q[11].job.req.plane;
    rsp_q.level <= stage_q[11].job.req.level;
    rsp_q.x4 <= stage_q[11].job.req.x4;
    rsp_q.y4 <= stage_q[11].job.req.y4;
    rsp_q.rdo_cand <= stage_q[11].job.req.rdo_cand;
    rsp_q.epoch <= stage_q[11].job.req.epoch;
    rsp_q.sse <= SseWidth'(square_sum);
    rsp_q.bits <= bits;
    rsp_q.cost <= {cost_low[TreeWidth] ? lambda_high_next : lambda_high, cost_low[TreeWidth-1:0]};
    rsp_q.cbf <= cbf;
  end

  assign rsp_valid_o = valid_q[FastRspDelay];
  assign rsp_o       = rsp_q;

  // ===========================================================================
  // Sample delays
  // ===========================================================================

  always_ff @(posedge clk_i) begin
    pred_q[2]  <= pred;
    pred_q[3]  <= pred_q[2];
    orig_q[3]  <= orig;
    resid_q[4] <= resid;
    for (int stage = 4; stage <= 10; stage++) begin
      orig_q[stage] <= orig_q[stage-1];
    end
    for (int stage = 5; stage <= 9; stage++) begin
      resid_q[stage] <= resid_q[stage-1];
    end
    negative_q[7] <= negative_q[6];
    scan_q[9]     <= scan_q[8];
    scan_q[10]    <= scan_q[9];
  end

  if ((29 - int'(BitDepth) - int'(Log2Size)) - (7 - int'(DequantShift)) != int'(DropBits)) begin : gen_shift_check
    $error("dy_rdo_fast: the quantizer shift is not the up shift plus %0d", DropBits);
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
  a_fast_up_shift :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                                       valid_q[6] |-> stage_q[6].up_shift <= UpShiftWidth'(MaxUpShift));
  a_fast_qp_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                                       issue |-> int'(head.req.qp_prime) <=
                                       51 + 6 * (int'(BitDepth) - 8));

  for (genvar idx = 0; idx < BlkSize; idx++) begin : gen_coef_check
    a_fast_coef_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                                         valid_q[5] |-> col_q[idx][CoefWidth] == col_q[idx][CoefWidth-1]);
  end
`endif

endmodule
