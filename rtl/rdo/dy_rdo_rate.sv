// =============================================================================
// dy_rdo_rate.sv : coefficient rate estimate and lambda term
// =============================================================================

module dy_rdo_rate
  import dy_pkg::*;
  import dy_rdo_pkg::*;
#(
    parameter int unsigned Slots = 2,
    localparam int unsigned SlotWidth = $clog2(Slots)
) (
    input logic clk_i,
    input logic rst_ni,

    // Mode weights are read by the predictor and quadtree, not here
    /* verilator lint_off UNUSEDSIGNAL */
    input dy_weights_t weights_i,
    /* verilator lint_on UNUSEDSIGNAL */

    input logic                                        valid_i,
    input logic                                        first_i,
    input logic                                        last_i,
    input logic         [  BlkSize-1:0][CoefWidth-1:0] level_i,      // raster in the 4x4 block
    input logic         [          2:0]                xs_i,
    input logic         [          2:0]                ys_i,
    input dy_log2n_t                                   log2n_i,
    input dy_scan_idx_t                                scan_idx_i,
    input logic         [SlotWidth-1:0]                half_i,
    input dy_bits_t     [    Slots-1:0]                mode_bits_i,  // per slot
    input dy_lambda_t   [    Slots-1:0]                lambda_i,

    output logic                         valid_o,
    output logic         [SlotWidth-1:0] half_o,
    output dy_rdo_rate_t                 rate_o
);

  localparam int unsigned CountWidth = 11;
  localparam int unsigned PosWidth = 10;
  localparam int unsigned TermWidth = WeightWidth + CountWidth;
  localparam int unsigned SumWidth = TermWidth + 3;
  localparam int unsigned HalfBits = BitsWidth / 2;
  localparam int unsigned PartWidth = LambdaWidth + HalfBits;

  typedef struct packed {
    logic [CountWidth-1:0] nonzero;
    logic [CountWidth-1:0] mag1;
    logic [CountWidth-1:0] mag2;
    logic [CountWidth-1:0] mag3;
    logic [CountWidth-1:0] mag4;
    logic                  any;
    logic [PosWidth-1:0]   last_pos;
  } stats_t;

  // ===========================================================================
  // Block statistics
  // ===========================================================================

  stats_t block_stats;
  stats_t block_q;
  logic block_valid_q;
  logic block_first_q;
  logic block_last_q;
  logic [SlotWidth-1:0] block_half_q;

  // The last position in the block is the highest scan position that holds a
  // level, found by a priority encoder over the levels in scan order
  function automatic logic [3:0] highest_set(input logic [BlkSize-1:0] flags);
    logic [7:0] upper8;
    logic [3:0] upper4;
    logic [3:0] index;
    index[3] = |flags[15:8];
    upper8   = index[3] ? flags[15:8] : flags[7:0];
    index[2] = |upper8[7:4];
    upper4   = index[2] ? upper8[7:4] : upper8[3:0];
    casez (upper4)
      4'b1???: index[1:0] = 2'd3;
      4'b01??: index[1:0] = 2'd2;
      4'b001?: index[1:0] = 2'd1;
      default: index[1:0] = 2'd0;
    endcase
    return index;
  endfunction

  always_comb begin
    logic [BlkSize-1:0] nonzero;
    logic [BlkSize-1:0] nonzero_scan;
    logic [        5:0] block_pos;
    logic [        2:0] width_log2;
    block_stats = '0;
    width_log2  = 3'(log2n_i - 4'd2);
    block_pos   = ScanInv[width_log2][scan_idx_i][(6'(ys_i)<<width_log2)+6'(xs_i)];
    for (int idx = 0; idx < BlkSize; idx++) begin
      logic [CoefWidth-1:0] magnitude;
      magnitude    = level_i[idx][CoefWidth-1] ? -level_i[idx] : level_i[idx];
      nonzero[idx] = level_i[idx] != '0;
      if (nonzero[idx]) begin
        block_stats.nonzero = block_stats.nonzero + 1'b1;
      end
      if (magnitude == CoefWidth'(1)) begin
        block_stats.mag1 = block_stats.mag1 + 1'b1;
      end
      if (magnitude == CoefWidth'(2)) begin
        block_stats.mag2 = block_stats.mag2 + 1'b1;
      end
      if (magnitude >= CoefWidth'(3) && magnitude <= CoefWidth'(15)) begin
        block_stats.mag3 = block_stats.mag3 + 1'b1;
      end
      if (magnitude >= CoefWidth'(16)) begin
        block_stats.mag4 = block_stats.mag4 + 1'b1;
      end
    end
    for (int pos = 0; pos < BlkSize; pos++) begin
      nonzero_scan[pos] = nonzero[4'(ScanFwd[2][scan_idx_i][pos])];
    end
    block_stats.any      = |nonzero;
    block_stats.last_pos = {block_pos, highest_set(nonzero_scan)};
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      block_valid_q <= 1'b0;
    end else begin
      block_valid_q <= valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    block_q       <= block_stats;
    block_first_q <= first_i;
    block_last_q  <= last_i;
    block_half_q  <= half_i;
  end

  // ===========================================================================
  // Accumulation over the TU
  // ===========================================================================

  stats_t total_q;
  stats_t total;
  stats_t final_q;
  logic final_valid_q;
  logic [SlotWidth-1:0] final_half_q;

  always_comb begin
    total = block_q;
    if (!block_first_q) begin
      total.nonzero  = total_q.nonzero + block_q.nonzero;
      total.mag1     = total_q.mag1 + block_q.mag1;
      total.mag2     = total_q.mag2 + block_q.mag2;
      total.mag3     = total_q.mag3 + block_q.mag3;
      total.mag4     = total_q.mag4 + block_q.mag4;
      total.any      = total_q.any | block_q.any;
      total.last_pos = total_q.last_pos;
      if (block_q.any && block_q.last_pos > total_q.last_pos) begin
        total.last_pos = block_q.last_pos;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      final_valid_q <= 1'b0;
    end else begin
      final_valid_q <= block_valid_q && block_last_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (block_valid_q) begin
      total_q <= total;
    end
    if (block_valid_q && block_last_q) begin
      final_q      <= total;
      final_half_q <= block_half_q;
    end
  end

  // Valid and half follow the six register stages after the totals
  localparam int unsigned SumStages = 6;

  logic [SumStages-1:0] valid_pipe_q;
  logic [SlotWidth-1:0] half_pipe_q  [SumStages];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_pipe_q <= '0;
      for (int stage = 0; stage < SumStages; stage++) begin
        half_pipe_q[stage] <= '0;
      end
    end else begin
      valid_pipe_q   <= {valid_pipe_q[SumStages-2:0], final_valid_q};
      half_pipe_q[0] <= final_half_q;
      for (int stage = 1; stage < SumStages; stage++) begin
        half_pipe_q[stage] <= half_pipe_q[stage-1];
      end
    end
  end

  assign valid_o = valid_pipe_q[SumStages-1];
  assign half_o  = half_pipe_q[SumStages-1];

  // ===========================================================================
  // Weighted sum
  // ===========================================================================

  // The weights are registered from the port in every cycle. They are static
  // while a job runs, so the register adds no cycle to a TU.
  typedef struct packed {
    dy_weight_t zero;
    dy_weight_t nonzero;
    dy_weight_t last;
    dy_weight_t mag1;
    dy_weight_t mag2;
    dy_weight_t mag3;
    dy_weight_t mag4;
  } rate_weights_t;

  rate_weights_t weights_q;

  always_ff @(posedge clk_i) begin
    weights_q <= '{
        zero: weights_i.zero,
        nonzero: weights_i.nonzero,
        last: weights_i.last,
        mag1: weights_i.mag1,
        mag2: weights_i.mag2,
        mag3: weights_i.mag3,
        mag4: weights_i.mag4
    };
  end

  logic [          3:0] last_length;
  logic [TermWidth-1:0] term_q      [6];
  logic                 any_q;

  always_comb begin
    last_length = '0;
    for (int bit_idx = 0; bit_idx < PosWidth; bit_idx++) begin
      if (final_q.last_pos[bit_idx]) begin
        last_length = 4'(bit_idx + 1);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    term_q[0] <= TermWidth'(weights_q.nonzero * final_q.nonzero);
    term_q[1] <= TermWidth'(weights_q.last * last_length);
    term_q[2] <= TermWidth'(weights_q.mag1 * final_q.mag1);
    term_q[3] <= TermWidth'(weights_q.mag2 * final_q.mag2);
    term_q[4] <= TermWidth'(weights_q.mag3 * final_q.mag3);
    term_q[5] <= TermWidth'(weights_q.mag4 * final_q.mag4);
    any_q     <= final_q.any;
  end

  // Sum of the six terms in two steps
  logic [SumWidth-1:0] pair_q     [3];
  logic                any2_q;
  logic [SumWidth-1:0] term_sum_q;
  logic                any3_q;

  always_ff @(posedge clk_i) begin
    for (int pair = 0; pair < 3; pair++) begin
      pair_q[pair] <= SumWidth'(term_q[2*pair]) + SumWidth'(term_q[2*pair+1]);
    end
    any2_q     <= any_q;
    term_sum_q <= pair_q[0] + pair_q[1] + pair_q[2];
    any3_q     <= any2_q;
  end

  // ===========================================================================
  // Mode bits and lambda product
  // ===========================================================================

  // The TU bits saturate at the width of dy_bits_t before the mode bits are
  // added, and the sum saturates again
  dy_bits_t tu_bits;

  always_comb begin
    if (!any3_q) begin
      tu_bits = BitsWidth'(weights_q.zero);
    end else if (term_sum_q > SumWidth'({BitsWidth{1'b1}})) begin
      tu_bits = '1;
    end else begin
      tu_bits = BitsWidth'(term_sum_q);
    end
  end

  // The slot's lambda is taken with its mode bits, a stage ahead of the
  // multiply, because the 16-slot select and the multiply do not fit one
  // cycle. The slot's entry holds until the product is formed.

  logic       [              BitsWidth:0] bits_sum;
  dy_bits_t                               bits_q;
  dy_lambda_t                             lambda_q;
  logic                                   cbf_q;
  logic       [            PartWidth-1:0] part_low_q;
  logic       [            PartWidth-1:0] part_high_q;
  logic                                   cbf2_q;
  dy_bits_t                               bits2_q;
  logic       [LambdaWidth+BitsWidth-1:0] product;

  assign bits_sum = {1'b0, tu_bits} + {1'b0, mode_bits_i[half_pipe_q[2]]};

  always_ff @(posedge clk_i) begin
    bits_q      <= bits_sum[BitsWidth] ? '1 : bits_sum[BitsWidth-1:0];
    lambda_q    <= lambda_i[half_pipe_q[2]];
    cbf_q       <= any3_q;
    part_low_q  <= PartWidth'(lambda_q * bits_q[HalfBits-1:0]);
    part_high_q <= PartWidth'(lambda_q * bits_q[BitsWidth-1:HalfBits]);
    cbf2_q      <= cbf_q;
    bits2_q     <= bits_q;
  end

  assign product = ((LambdaWidth + BitsWidth)'(part_high_q) << HalfBits) +
                   (LambdaWidth + BitsWidth)'(part_low_q);

  always_ff @(posedge clk_i) begin
    rate_o.lambda_term <= CostWidth'(product >> 12);
    rate_o.bits        <= bits2_q;
    rate_o.cbf         <= cbf2_q;
  end


`ifndef SYNTHESIS
  a_lambda_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                                       valid_pipe_q[3] |-> lambda_q == lambda_i[half_pipe_q[3]]);

  a_first_then_last :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                                       valid_i && first_i && last_i |-> log2n_i == 4'd2);
`endif

endmodule
