// =============================================================================
// dy_satd.sv : Hadamard SATD of one 32-sample residual beat
// =============================================================================

module dy_satd
  import dy_pkg::*;
#(
    parameter type         tag_t         = logic,
    parameter int unsigned ResidualWidth = SampleWidth + 1
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                                          valid_i,
    input logic                                          quad_i,
    input logic                                          bottom_i,
    input dy_satd_t [            1:0]                    bias_i,
    input tag_t                                          tag_i,
    input logic     [PredSamples-1:0][ResidualWidth-1:0] residual_i,

    output logic           valid_o,
    output tag_t           tag_o,
    output tag_t           tag_next_o,
    output dy_satd_t [1:0] satd_o
);

  // ===========================================================================
  // Widths
  // ===========================================================================

  localparam int unsigned NumLanes = PredSamples;
  localparam int unsigned RowWidth = ResidualWidth + 3;
  localparam int unsigned ColWidth = RowWidth + 2;
  localparam int unsigned CoefWidth8 = ColWidth + 1;
  localparam int unsigned GroupWidth = CoefWidth8 + 4;

  typedef logic signed [ResidualWidth-1:0] residual_t;
  typedef logic signed [RowWidth-1:0] row_t;
  typedef logic signed [ColWidth-1:0] col_t;
  typedef logic signed [CoefWidth8-1:0] coef_t;
  typedef logic [GroupWidth-1:0] group_t;

  localparam dy_satd_t RoundEight = dy_satd_t'(2);

  // ===========================================================================
  // Pipeline control
  // ===========================================================================

  logic     [2:0]      valid_q;
  logic     [2:0]      quad_q;
  logic                bottom_q;
  dy_satd_t [2:0][1:0] bias_q;
  tag_t     [2:0]      tag_q;
  logic                out_valid_q;
  tag_t                out_tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q     <= '0;
      out_valid_q <= 1'b0;
    end else begin
      valid_q     <= {valid_q[1:0], valid_i};
      out_valid_q <= valid_q[2];
    end
  end

  always_ff @(posedge clk_i) begin
    quad_q    <= {quad_q[1:0], quad_i};
    bias_q    <= {bias_q[1:0], bias_i};
    bottom_q  <= bottom_i;
    tag_q     <= {tag_q[1:0], tag_i};
    out_tag_q <= tag_q[2];
  end

  // ===========================================================================
  // Row transform
  // ===========================================================================

  // Four-point transforms on each group of four lanes, then a butterfly
  // between the two groups of an eight-sample row.
  function automatic row_t [3:0] hadamard4_row(residual_t [3:0] value);
    row_t a0;
    row_t a1;
    row_t a2;
    row_t a3;
    a0 = row_t'(value[0]) + row_t'(value[1]);
    a1 = row_t'(value[0]) - row_t'(value[1]);
    a2 = row_t'(value[2]) + row_t'(value[3]);
    a3 = row_t'(value[2]) - row_t'(value[3]);
    return {a1 - a3, a0 - a2, a1 + a3, a0 + a2};
  endfunction

  row_t [NumLanes-1:0] row_d;
  row_t [NumLanes-1:0] row_q;

  always_comb begin
    row_t [7:0][3:0] group;
    for (int g = 0; g < 8; g++) begin
      residual_t [3:0] input_group;
      for (int k = 0; k < 4; k++) begin
        input_group[k] = residual_t'(residual_i[4*g+k]);
      end
      group[g] = hadamard4_row(input_group);
    end

    for (int r = 0; r < 4; r++) begin
      for (int k = 0; k < 4; k++) begin
        if (quad_i) begin
          row_d[8*r+k]   = group[2*r][k];
          row_d[8*r+4+k] = group[2*r+1][k];
        end else begin
          row_d[8*r+k]   = group[2*r][k] + group[2*r+1][k];
          row_d[8*r+4+k] = group[2*r][k] - group[2*r+1][k];
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    row_q <= row_d;
  end

  // ===========================================================================
  // Column transform and half combine
  // ===========================================================================

  // A 4x4 block occupies 16 lanes with a row stride of four. An 8x4 half
  // block has a row stride of eight. The top half of an 8x8 block is kept
  // until its bottom half arrives in the next beat.
  col_t  [  NumLanes-1:0] col_d;
  col_t  [  NumLanes-1:0] top_q;
  coef_t [2*NumLanes-1:0] coef_d;
  coef_t [2*NumLanes-1:0] coef_q;

  function automatic col_t [3:0] hadamard4_col(row_t [3:0] value);
    col_t b0;
    col_t b1;
    col_t b2;
    col_t b3;
    b0 = col_t'(value[0]) + col_t'(value[1]);
    b1 = col_t'(value[0]) - col_t'(value[1]);
    b2 = col_t'(value[2]) + col_t'(value[3]);
    b3 = col_t'(value[2]) - col_t'(value[3]);
    return {b1 - b3, b0 - b2, b1 + b3, b0 + b2};
  endfunction

  col_t [NumLanes-1:0] col_quad;
  col_t [NumLanes-1:0] col_half;

  always_comb begin
    for (int column = 0; column < 8; column++) begin
      row_t [3:0] quad_column;
      row_t [3:0] half_column;
      col_t [3:0] quad_result;
      col_t [3:0] half_result;
      for (int r = 0; r < 4; r++) begin
        quad_column[r] = row_q[16*(column/4)+4*r+column%4];
        half_column[r] = row_q[8*r+column];
      end
      quad_result = hadamard4_col(quad_column);
      half_result = hadamard4_col(half_column);
      for (int r = 0; r < 4; r++) begin
        col_quad[16*(column/4)+4*r+column%4] = quad_result[r];
        col_half[8*r+column]                 = half_result[r];
      end
    end
  end

  always_comb begin
    col_d = quad_q[0] ? col_quad : col_half;

    for (int k = 0; k < NumLanes; k++) begin
      if (quad_q[0]) begin
        coef_d[k]          = coef_t'(col_d[k]);
        coef_d[NumLanes+k] = '0;
      end else begin
        coef_d[k]          = coef_t'(top_q[k]) + coef_t'(col_d[k]);
        coef_d[NumLanes+k] = coef_t'(top_q[k]) - coef_t'(col_d[k]);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    coef_q <= coef_d;
    if (valid_q[0] && !quad_q[0] && !bottom_q) begin
      top_q <= col_d;
    end
  end

  // ===========================================================================
  // Absolute sums
  // ===========================================================================

  group_t [7:0] group_d;
  group_t [7:0] group_q;

  // Balanced adder tree per half group of 8 magnitudes. The last level of
  // each group is added in the next stage, because the absolute values and
  // four levels do not fit in one cycle.
  always_comb begin
    for (int h = 0; h < 8; h++) begin
      group_t [7:0] level;
      for (int k = 0; k < 8; k++) begin
        coef_t value;
        coef_t magnitude;
        value     = coef_q[8*h+k];
        magnitude = value[CoefWidth8-1] ? -value : value;
        level[k]  = GroupWidth'(magnitude);
      end
      for (int width = 4; width >= 1; width = width / 2) begin
        for (int k = 0; k < width; k++) begin
          level[k] = level[2*k] + level[2*k+1];
        end
      end
      group_d[h] = level[0];
    end
  end

  always_ff @(posedge clk_i) begin
    group_q <= group_d;
  end

  // ===========================================================================
  // Block SATD
  // ===========================================================================

  localparam int unsigned TotalWidth = GroupWidth + 2;

  typedef logic [TotalWidth-1:0] total_t;

  dy_satd_t [1:0] satd_d;
  dy_satd_t [1:0] satd_q;
  group_t   [3:0] group_sum;
  total_t         total;
  total_t         total_round;

  // A 4x4 block takes its rounding and any cost term from the bias, which is
  // added before the halving (2·rate + 1 adds rate after rounding).
  always_comb begin
    for (int g = 0; g < 4; g++) begin
      group_sum[g] = group_q[2*g] + group_q[2*g+1];
    end
    total = TotalWidth'(group_sum[0]) + TotalWidth'(group_sum[1])
          + TotalWidth'(group_sum[2]) + TotalWidth'(group_sum[3]);
    total_round = total + TotalWidth'(RoundEight);

    if (quad_q[2]) begin
      satd_d[0] = (SatdWidth'(group_sum[0]) + bias_q[2][0]) >> 1;
      satd_d[1] = (SatdWidth'(group_sum[1]) + bias_q[2][1]) >> 1;
    end else begin
      satd_d[0] = SatdWidth'(total_round >> 2);
      satd_d[1] = '0;
    end
  end

  always_ff @(posedge clk_i) begin
    satd_q <= satd_d;
  end

  assign valid_o    = out_valid_q;
  assign tag_o      = out_tag_q;
  assign tag_next_o = tag_q[2];
  assign satd_o     = satd_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // verilog_format: off
`ifndef SYNTHESIS
  // Halves of an 8x8 block arrive top first, with no other beat between
  logic top_pending_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      top_pending_q <= 1'b0;
    end else if (valid_i) begin
      top_pending_q <= !quad_i && !bottom_i;
    end
  end

  a_bottom_after_top :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    valid_i && !quad_i && bottom_i |-> top_pending_q);
  a_top_completed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    valid_i && top_pending_q |-> !quad_i && bottom_i);
`endif
// verilog_format: on

endmodule
