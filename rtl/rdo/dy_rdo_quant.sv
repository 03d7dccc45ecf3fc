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
  localparam int unsigned MagWidth = CoefWidth + 1;
  localparam int unsigned QuantWidth = 32;
  localparam int unsigned ScaledWidth = CoefWidth + 8;
  localparam int unsigned WideWidth = 48;
  localparam int unsigned Stages = QuantLatency + DequantLatency;

  localparam logic [QuantWidth-1:0] RoundBase = 171;
  localparam logic [QuantWidth-1:0] MaxLevel = 32767;

  typedef struct packed {
    logic       valid;
    logic [4:0] qbits;
    logic [4:0] up_shift;  // qP / 6 + 4
    logic [3:0] bd_shift;  // BitDepth + n - 5
    logic [3:0] qp_mod;
    meta_t      meta;
  } ctrl_t;

  // ===========================================================================
  // Per-beat controls
  // ===========================================================================

  ctrl_t ctrl_in;
  ctrl_t ctrl_q  [Stages];

  always_comb begin
    logic [3:0] qp_div;
    qp_div           = QpDiv6[qp_i];
    ctrl_in.valid    = valid_i;
    ctrl_in.qbits    = 5'(29 - BitDepth) - 5'(log2n_i) + 5'(qp_div);
    ctrl_in.up_shift = 5'(qp_div) + 5'd4;
    ctrl_in.bd_shift = 4'(BitDepth - 5) + log2n_i;
    ctrl_in.qp_mod   = QpMod6[qp_i];
    ctrl_in.meta     = meta_i;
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
    logic        [   MagWidth-1:0] mag_q;
    logic                          neg_q;
    logic        [ QuantWidth-1:0] product_q;
    logic                          neg2_q;
    logic        [ QuantWidth-1:0] biased_q;
    logic                          neg3_q;
    logic        [ QuantWidth-1:0] quotient;
    logic signed [ScaledWidth-1:0] scaled_q;
    logic signed [  WideWidth-1:0] wide_q;
    logic signed [  WideWidth-1:0] rounded_q;
    logic signed [  WideWidth-1:0] shifted;

    // Magnitude and sign
    always_ff @(posedge clk_i) begin
      neg_q <= coef_i[idx][CoefWidth-1];
      mag_q <= coef_i[idx][CoefWidth-1] ? -{1'b1, coef_i[idx]} : {1'b0, coef_i[idx]};
    end

    // Scale and round
    always_ff @(posedge clk_i) begin
      product_q <= QuantWidth'(mag_q) * QuantWidth'(QuantScale[ctrl_q[0].qp_mod]);
      neg2_q    <= neg_q;
      biased_q  <= product_q + (RoundBase << (ctrl_q[1].qbits - 5'd9));
      neg3_q    <= neg2_q;
    end

    assign quotient = biased_q >> ctrl_q[2].qbits;

    always_ff @(posedge clk_i) begin
      if (quotient > MaxLevel) begin
        level_o[idx] <= neg3_q ? -MaxLevel[CoefWidth-1:0] : MaxLevel[CoefWidth-1:0];
      end else begin
        level_o[idx] <= neg3_q ? -quotient[CoefWidth-1:0] : quotient[CoefWidth-1:0];
      end
    end

    // Dequantization with flat scaling
    always_ff @(posedge clk_i) begin
      scaled_q <= ScaledWidth'($signed(
          level_o[idx]
      ) * $signed(
          {1'b0, LevelScale[ctrl_q[QuantLatency-1].qp_mod]}
      ));
      wide_q <= WideWidth'(scaled_q) <<< ctrl_q[QuantLatency].up_shift;
      rounded_q <= wide_q + (WideWidth'(1) << (ctrl_q[QuantLatency+1].bd_shift - 1'b1));
    end

    assign shifted = rounded_q >>> ctrl_q[QuantLatency+2].bd_shift;

    always_ff @(posedge clk_i) begin
      if (shifted > WideWidth'(32767)) begin
        dequant_o[idx] <= CoefWidth'(32767);
      end else if (shifted < -WideWidth'(32768)) begin
        dequant_o[idx] <= CoefWidth'(-32768);
      end else begin
        dequant_o[idx] <= CoefWidth'(shifted);
      end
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
`endif

endmodule
