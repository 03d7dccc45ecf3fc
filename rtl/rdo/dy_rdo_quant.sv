// =============================================================================
// dy_rdo_quant.sv : forward quantizer and dequantizer, one block
// =============================================================================

module dy_rdo_quant
  import dy_pkg::*;
  import dy_rdo_pkg::*;
#(
    parameter dy_cfg_t Cfg    = DyCfg10bit,
    parameter type     meta_t = logic
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                                      valid_i,
    input logic         [BlkSize-1:0][CoefWidth-1:0] coef_i,
    input dy_log2n_t                                 log2n_i,
    input dy_qp_prime_t                              qp_i,
    input meta_t                                     meta_i,

    output logic                               level_valid_o,
    output logic  [BlkSize-1:0][CoefWidth-1:0] level_o,
    output meta_t                              level_meta_o,

    output logic                               dequant_valid_o,
    output logic  [BlkSize-1:0][CoefWidth-1:0] dequant_o,
    output meta_t                              dequant_meta_o
);

  localparam int unsigned BitDepth = Cfg.BitDepth;
  localparam int unsigned Stages = QuantLatency + DequantLatency;

  localparam int unsigned QuantScaleWidth = 15;
  localparam int unsigned ScaleLowWidth = 8;
  localparam int unsigned LowWidth = CoefWidth + ScaleLowWidth;
  localparam int unsigned HighWidth = CoefWidth + QuantScaleWidth - ScaleLowWidth;
  localparam int unsigned ScaledWidth = 31;
  localparam int unsigned LevelScaleWidth = 7;
  localparam int unsigned QuantRound = 171;

  // The dequantizer shifts left by qP / 6 + 4 - bdShift + DequantGuard, which
  // is never negative for TUs up to 32x32, and takes the guard bits off after.
  // Its rounding offset for the right shift is the top guard bit after the
  // left shift, so it is added there.
  localparam int unsigned DequantGuard = 6;
  localparam int unsigned UpShiftWidth = 4;
  localparam int unsigned MaxUpShift = 15;
  localparam int unsigned ProductWidth = CoefWidth + LevelScaleWidth + 1;
  localparam int unsigned ShiftedWidth = ProductWidth + MaxUpShift;
  localparam int unsigned ValueWidth = ShiftedWidth - DequantGuard;

  typedef struct packed {
    logic                       valid;
    logic [QuantScaleWidth-1:0] quant_scale;
    logic [ScaledWidth-1:0]     offset;
    logic [4:0]                 qbits;
    logic [LevelScaleWidth-1:0] level_scale;
    logic [UpShiftWidth-1:0]    up_shift;
    logic                       dequant_round;
    meta_t                      meta;
  } ctrl_t;

  // ===========================================================================
  // Per-beat controls
  // ===========================================================================

  // Every constant of the block is formed here from qP and the size, so the
  // datapath stages see registers only
  ctrl_t ctrl_in;
  ctrl_t ctrl_q  [Stages];

  always_comb begin
    int qp_div;
    int qp_mod;
    int qbits;
    int up_shift;
    qp_div = int'(QpDiv6[qp_i]);
    qp_mod = int'(QpMod6[qp_i]);
    qbits = 29 - int'(BitDepth) - int'(log2n_i) + qp_div;
    up_shift = qp_div + 4 - (int'(BitDepth) + int'(log2n_i) - 5) + int'(DequantGuard);
    ctrl_in.valid = valid_i;
    ctrl_in.quant_scale = QuantScale[qp_mod];
    ctrl_in.offset = ScaledWidth'(QuantRound) << (qbits - 9);
    ctrl_in.qbits = 5'(qbits);
    ctrl_in.level_scale = LevelScale[qp_mod];
    ctrl_in.up_shift = UpShiftWidth'(up_shift);
    ctrl_in.dequant_round = (up_shift < int'(DequantGuard));
    ctrl_in.meta = meta_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int stage = 0; stage < Stages; stage++) begin
        ctrl_q[stage] <= '0;
      end
    end else begin
      ctrl_q[0] <= ctrl_in;
      for (int stage = 1; stage < Stages; stage++) begin
        ctrl_q[stage] <= ctrl_q[stage-1];
      end
    end
  end

  // ===========================================================================
  // Datapath per coefficient
  // ===========================================================================

  for (genvar idx = 0; idx < BlkSize; idx++) begin : gen_coef
    logic                           neg_q;
    logic        [   CoefWidth-1:0] absolute_q;
    logic                           neg2_q;
    logic        [    LowWidth-1:0] low_q;
    logic        [   HighWidth-1:0] high_q;
    logic                           neg3_q;
    logic        [ ScaledWidth-1:0] biased_q;
    logic        [ ScaledWidth-1:0] quotient;
    logic        [   CoefWidth-1:0] magnitude;
    logic signed [ProductWidth-1:0] product_q;
    logic signed [ShiftedWidth-1:0] shifted_q;
    logic signed [  ValueWidth-1:0] value;
    logic        [   CoefWidth-1:0] clipped_q;

    // Sign and absolute value
    // The absolute value of -32768 fills all 16 bits unsigned
    always_ff @(posedge clk_i) begin
      neg_q      <= coef_i[idx][CoefWidth-1];
      absolute_q <= coef_i[idx][CoefWidth-1] ? -coef_i[idx] : coef_i[idx];
    end

    // Scale in two partial products
    always_ff @(posedge clk_i) begin
      low_q <= LowWidth'(absolute_q) * LowWidth'(ctrl_q[0].quant_scale[ScaleLowWidth-1:0]);
      high_q <= HighWidth'(absolute_q) *
          HighWidth'(ctrl_q[0].quant_scale[QuantScaleWidth-1:ScaleLowWidth]);
      neg2_q <= neg_q;
    end

    // Partial product sum and offset
    always_ff @(posedge clk_i) begin
      biased_q <= (ScaledWidth'(high_q) << ScaleLowWidth) + ScaledWidth'(low_q) + ctrl_q[1].offset;
      neg3_q   <= neg2_q;
    end

    // Shift by qbits, clip and sign
    assign quotient = biased_q >> ctrl_q[2].qbits;
    assign magnitude = (|quotient[ScaledWidth-1:CoefWidth-1]) ? CoefWidth'(32767) :
        CoefWidth'(quotient);

    always_ff @(posedge clk_i) begin
      level_o[idx] <= neg3_q ? -magnitude : magnitude;
    end

    // Dequantization with flat scaling
    always_ff @(posedge clk_i) begin
      product_q <= ProductWidth'($signed(
          level_o[idx]
      )) * $signed(
          ProductWidth'(ctrl_q[QuantLatency-1].level_scale)
      );
      shifted_q <= (ShiftedWidth'(product_q) <<< ctrl_q[QuantLatency].up_shift) +
          (ShiftedWidth'(ctrl_q[QuantLatency].dequant_round) << (DequantGuard - 1));
    end

    assign value = ValueWidth'(shifted_q >>> DequantGuard);

    always_ff @(posedge clk_i) begin
      if (!value[ValueWidth-1] && (|value[ValueWidth-2:CoefWidth-1])) begin
        clipped_q <= CoefWidth'(32767);
      end else if (value[ValueWidth-1] && !(&value[ValueWidth-2:CoefWidth-1])) begin
        clipped_q <= CoefWidth'(-32768);
      end else begin
        clipped_q <= CoefWidth'(value);
      end
      dequant_o[idx] <= clipped_q;
    end
  end

  assign level_valid_o   = ctrl_q[QuantLatency-1].valid;
  assign level_meta_o    = ctrl_q[QuantLatency-1].meta;
  assign dequant_valid_o = ctrl_q[Stages-1].valid;
  assign dequant_meta_o  = ctrl_q[Stages-1].meta;

`ifndef SYNTHESIS
  localparam int unsigned MaxQp = 51 + 6 * (BitDepth - 8);

  if (MaxQp < 63) begin : gen_qp_check
    a_qp_in_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i |-> (qp_i <= 6'(MaxQp)));
  end

  a_size_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i |-> log2n_i inside {[2 : 5]});
`endif

endmodule
