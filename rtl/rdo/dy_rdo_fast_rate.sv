// =============================================================================
// dy_rdo_fast_rate.sv : rate and lambda term of a 4x4 TU
// =============================================================================

module dy_rdo_fast_rate
  import dy_pkg::*;
  import dy_rdo_pkg::*;
(
    input logic clk_i,

    input dy_weights_t weights_i,

    // Stage 1: level magnitudes in raster order
    input logic         [BlkSize-1:0][CoefWidth-1:0] magnitude_i,
    input dy_scan_idx_t                              scan_idx_i,

    // Stage 2 and 3 take the mode bits and lambda of the job then there
    input dy_bits_t   mode_bits_i,
    input dy_lambda_t lambda_i,

    // Bits after stage 2, lambda term after stage 4
    output dy_bits_t                 bits_o,
    output logic                     cbf_o,
    output logic     [CostWidth-1:0] lambda_term_o
);

  localparam int unsigned CountWidth = 5;
  localparam int unsigned LengthWidth = 3;
  localparam int unsigned SumWidth = BitsWidth + 2;
  localparam int unsigned HalfBits = BitsWidth / 2;
  localparam int unsigned PartWidth = LambdaWidth + HalfBits;

  // ===========================================================================
  // Counts and last position
  // ===========================================================================

  logic [ CountWidth-1:0] nonzero_q;
  logic [ CountWidth-1:0] mag1_q;
  logic [ CountWidth-1:0] mag2_q;
  logic [ CountWidth-1:0] mag3_q;
  logic [ CountWidth-1:0] mag4_q;
  logic [LengthWidth-1:0] last_length_q;

  always_ff @(posedge clk_i) begin
    logic [ CountWidth-1:0] nonzero;
    logic [ CountWidth-1:0] mag1;
    logic [ CountWidth-1:0] mag2;
    logic [ CountWidth-1:0] mag3;
    logic [ CountWidth-1:0] mag4;
    logic [LengthWidth-1:0] last_length;
    nonzero     = '0;
    mag1        = '0;
    mag2        = '0;
    mag3        = '0;
    mag4        = '0;
    last_length = '0;
    for (int idx = 0; idx < BlkSize; idx++) begin
      logic [CoefWidth-1:0] magnitude;
      logic [          3:0] position;
      magnitude = magnitude_i[idx];
      position  = 4'(ScanInv[2][scan_idx_i][idx]);
      if (magnitude != '0) begin
        nonzero = nonzero + 1'b1;
        for (int bit_idx = 0; bit_idx < 4; bit_idx++) begin
          if (position[bit_idx] && LengthWidth'(bit_idx + 1) > last_length) begin
            last_length = LengthWidth'(bit_idx + 1);
          end
        end
      end
      mag1 = mag1 + CountWidth'(magnitude == CoefWidth'(1));
      mag2 = mag2 + CountWidth'(magnitude == CoefWidth'(2));
      mag3 = mag3 + CountWidth'(magnitude >= CoefWidth'(3) && magnitude <= CoefWidth'(15));
      mag4 = mag4 + CountWidth'(magnitude >= CoefWidth'(16));
    end
    nonzero_q     <= nonzero;
    mag1_q        <= mag1;
    mag2_q        <= mag2;
    mag3_q        <= mag3;
    mag4_q        <= mag4;
    last_length_q <= last_length;
  end

  // ===========================================================================
  // Weighted sum with the mode bits
  // ===========================================================================

  // Register the weights at the port so that the sum's longest path starts
  // at a flop. They are static while the job runs, so the two register
  // stages are never seen. The mode weights are read by the predictor and
  // quadtree.
  localparam int unsigned ClassWidth = $bits(dy_weight_t) + 1;

  /* verilator lint_off UNUSEDSIGNAL */
  dy_weights_t weights_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [ClassWidth-1:0] class1_q;
  logic [ClassWidth-1:0] class2_q;
  logic [ClassWidth-1:0] class3_q;
  logic [ClassWidth-1:0] class4_q;

  // Every nonzero level falls in exactly one magnitude class, so the nonzero
  // weight joins each class weight and its own product drops out of the sum
  always_ff @(posedge clk_i) begin
    weights_q <= weights_i;
    class1_q  <= ClassWidth'(weights_q.nonzero) + ClassWidth'(weights_q.mag1);
    class2_q  <= ClassWidth'(weights_q.nonzero) + ClassWidth'(weights_q.mag2);
    class3_q  <= ClassWidth'(weights_q.nonzero) + ClassWidth'(weights_q.mag3);
    class4_q  <= ClassWidth'(weights_q.nonzero) + ClassWidth'(weights_q.mag4);
  end

  // The bit length of the largest scan position equals the largest bit length,
  // so the last position needs no priority search
  logic                    any;
  logic     [SumWidth-1:0] sum;
  dy_bits_t                bits_q;
  logic                    cbf_q;

  assign any = (nonzero_q != '0);

  always_comb begin
    if (any) begin
      sum = SumWidth'(mode_bits_i) + SumWidth'(weights_q.last) * SumWidth'(last_length_q) +
          SumWidth'(class1_q) * SumWidth'(mag1_q) + SumWidth'(class2_q) * SumWidth'(mag2_q) +
          SumWidth'(class3_q) * SumWidth'(mag3_q) + SumWidth'(class4_q) * SumWidth'(mag4_q);
    end else begin
      sum = SumWidth'(mode_bits_i) + SumWidth'(weights_q.zero);
    end
  end

  always_ff @(posedge clk_i) begin
    bits_q <= (|sum[SumWidth-1:BitsWidth]) ? '1 : BitsWidth'(sum);
    cbf_q  <= any;
  end

  // ===========================================================================
  // Lambda product in two halves
  // ===========================================================================

  logic     [PartWidth-1:0] part_low_q;
  logic     [PartWidth-1:0] part_high_q;
  dy_bits_t                 bits2_q;
  logic                     cbf2_q;
  dy_bits_t                 bits3_q;
  logic                     cbf3_q;

  always_ff @(posedge clk_i) begin
    part_low_q  <= PartWidth'(lambda_i * bits_q[HalfBits-1:0]);
    part_high_q <= PartWidth'(lambda_i * bits_q[BitsWidth-1:HalfBits]);
    bits2_q     <= bits_q;
    cbf2_q      <= cbf_q;
  end

  // The high half is a whole multiple of 2**12, so the shift splits exactly
  always_ff @(posedge clk_i) begin
    lambda_term_o <= CostWidth'(part_high_q) + CostWidth'(part_low_q >> HalfBits);
    bits3_q       <= bits2_q;
    cbf3_q        <= cbf2_q;
  end

  assign bits_o = bits3_q;
  assign cbf_o  = cbf3_q;

  if (HalfBits != 12) begin : gen_half_check
    $error("dy_rdo_fast_rate: the lambda split assumes a shift of 12");
  end

endmodule
