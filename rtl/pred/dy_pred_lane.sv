// =============================================================================
// dy_pred_lane.sv : one sample lane of the intra predictor
// =============================================================================

module dy_pred_lane
  import dy_pkg::*;
#(
    parameter  dy_cfg_t     Cfg        = DyCfg10bit,
    parameter  int unsigned Position   = 0,
    // Lane k of a group reads within k samples of the group's first lane
    localparam int unsigned Reach      = 2 * Position + 2,
    localparam int unsigned IndexWidth = 8
) (
    input logic clk_i,

    // Index stage
    input  logic                         index_en_i,
    input  logic        [           4:0] x_i,
    input  logic        [           4:0] y_i,
    input  dy_level_t                    level_i,
    input  logic                         planar_i,
    input  logic                         dc_i,
    input  logic                         vertical_i,
    input  logic signed [           6:0] angle_i,
    input  logic                         edge_filter_i,
    output logic signed [IndexWidth-1:0] index_o,
    output logic        [           4:0] side_o,
    input  logic signed [IndexWidth-1:0] base_index_i,
    input  logic        [           4:0] base_side_i,

    // Tap stage
    input logic                    tap_en_i,
    input dy_sample_t [ Reach-1:0] reach_i,
    input dy_sample_t [Position:0] side_reach_i,

    // Product stage
    input logic       product_en_i,
    input dy_sample_t top_right_i,
    input dy_sample_t bottom_left_i,

    // Sample stage
    input  logic       sample_en_i,
    input  dy_level_t  sample_level_i,
    input  dy_sample_t corner_i,
    input  dy_sample_t dc_value_i,
    output dy_sample_t sample_o
);

  // ===========================================================================
  // Types and constants
  // ===========================================================================

  typedef enum logic [2:0] {
    OpAngular  = 3'd0,
    OpEdge     = 3'd1,
    OpPlanar   = 3'd2,
    OpDc       = 3'd3,
    OpDcCorner = 3'd4,
    OpDcTop    = 3'd5,
    OpDcLeft   = 3'd6
  } op_e;

  typedef logic signed [IndexWidth-1:0] index_t;
  typedef logic [5:0] weight_t;
  typedef logic [15:0] product_t;

  localparam int unsigned OffsetWidth = 4;
  localparam int unsigned SideWidth = 3;

  typedef logic [OffsetWidth-1:0] offset_t;
  typedef logic [SideWidth-1:0] side_offset_t;

  localparam int unsigned SumWidth = 18;
  localparam dy_sample_t MaxSample = dy_sample_t'((1 << Cfg.BitDepth) - 1);

  localparam logic [SumWidth-1:0] RoundShift2 = SumWidth'(2);
  localparam logic [SumWidth-1:0] RoundShift5 = SumWidth'(16);

  // ===========================================================================
  // Index stage: reference offsets and weights
  // ===========================================================================

  logic         [ 4:0] along;
  logic         [ 4:0] across;
  logic signed  [11:0] angle_product;
  logic signed  [ 6:0] int_offset;
  logic         [ 4:0] fraction;
  logic         [ 5:0] block_size;
  logic                edge_sample;
  op_e                 op_d;
  weight_t      [ 3:0] weight_d;
  logic                side_tap;
  offset_t             offset_d;
  side_offset_t        side_offset_d;

  offset_t             offset_q;
  side_offset_t        side_offset_q;
  logic                side_tap_q;
  op_e                 op_m_q;
  weight_t      [ 3:0] weight_m_q;

  always_comb begin
    along         = vertical_i ? x_i : y_i;
    across        = vertical_i ? y_i : x_i;
    angle_product = $signed({6'd0, across} + 12'sd1) * 12'(angle_i);
    int_offset    = angle_product[11:5];
    fraction      = angle_product[4:0];
    block_size    = 6'd4 << level_i;
    edge_sample   = edge_filter_i && (angle_i == 7'sd0) && (along == 5'd0);

    index_o       = index_t'({3'd0, along}) + index_t'(int_offset) + index_t'(1);
    side_o        = across;
    side_tap      = 1'b0;
    op_d          = OpAngular;
    weight_d      = '0;

    if (planar_i || dc_i) begin
      // Planar and DC read top[x] on tap 0 and left[y] on tap 1
      index_o  = index_t'({3'd0, x_i}) + index_t'(1);
      side_o   = y_i;
      side_tap = 1'b1;
    end

    if (planar_i) begin
      op_d        = OpPlanar;
      weight_d[0] = block_size - 6'd1 - {1'b0, y_i};
      weight_d[1] = block_size - 6'd1 - {1'b0, x_i};
      weight_d[2] = {1'b0, x_i} + 6'd1;
      weight_d[3] = {1'b0, y_i} + 6'd1;
    end else if (dc_i) begin
      op_d = OpDc;
      if (edge_filter_i) begin
        if (x_i == 5'd0 && y_i == 5'd0) begin
          op_d = OpDcCorner;
        end else if (y_i == 5'd0) begin
          op_d = OpDcTop;
        end else if (x_i == 5'd0) begin
          op_d = OpDcLeft;
        end
      end
    end else if (edge_sample) begin
      op_d     = OpEdge;
      side_tap = 1'b1;
    end else begin
      weight_d[0] = 6'd32 - {1'b0, fraction};
      weight_d[1] = {1'b0, fraction};
    end
  end

  // Offsets into the group windows
  assign offset_d      = offset_t'(index_o - base_index_i + index_t'(Position));
  assign side_offset_d = side_offset_t'(side_o - base_side_i);

  always_ff @(posedge clk_i) begin
    if (index_en_i) begin
      offset_q      <= offset_d;
      side_offset_q <= side_offset_d;
      side_tap_q    <= side_tap;
      op_m_q        <= op_d;
      weight_m_q    <= weight_d;
    end
  end

  // ===========================================================================
  // Tap stage
  // ===========================================================================

  dy_sample_t       tap0_d;
  dy_sample_t       tap1_d;
  dy_sample_t       tap0_q;
  dy_sample_t       tap1_q;
  op_e              op_p_q;
  weight_t    [3:0] weight_p_q;

  assign tap0_d = reach_i[offset_q];
  assign tap1_d = side_tap_q ? side_reach_i[side_offset_q] : reach_i[offset_q+offset_t'(1)];

  always_ff @(posedge clk_i) begin
    if (tap_en_i) begin
      tap0_q     <= tap0_d;
      tap1_q     <= tap1_d;
      op_p_q     <= op_m_q;
      weight_p_q <= weight_m_q;
    end
  end

  // ===========================================================================
  // Product stage
  // ===========================================================================

  product_t   [3:0] product_q;
  dy_sample_t       tap0_s_q;
  dy_sample_t       tap1_s_q;
  op_e              op_s_q;

  always_ff @(posedge clk_i) begin
    if (product_en_i) begin
      product_q[0] <= product_t'(weight_p_q[0]) * product_t'(tap0_q);
      product_q[1] <= product_t'(weight_p_q[1]) * product_t'(tap1_q);
      product_q[2] <= product_t'(weight_p_q[2]) * product_t'(top_right_i);
      product_q[3] <= product_t'(weight_p_q[3]) * product_t'(bottom_left_i);
      tap0_s_q     <= tap0_q;
      tap1_s_q     <= tap1_q;
      op_s_q       <= op_p_q;
    end
  end

  // ===========================================================================
  // Sample stage
  // ===========================================================================

  logic        [SumWidth-1:0] sum_pair;
  logic        [SumWidth-1:0] sum_planar;
  logic        [SumWidth-1:0] dc_wide;
  logic        [SumWidth-1:0] dc_triple;
  logic signed [SumWidth-1:0] edge_value;
  logic        [SumWidth-1:0] value;
  dy_sample_t                 sample_d;
  dy_sample_t                 sample_q;

  always_comb begin
    sum_pair = SumWidth'(product_q[0]) + SumWidth'(product_q[1]);
    sum_planar = sum_pair + SumWidth'(product_q[2]) + SumWidth'(product_q[3])
               + SumWidth'(7'd4 << sample_level_i);
    dc_wide = SumWidth'(dc_value_i);
    dc_triple = (dc_wide << 1) + dc_wide;
    edge_value = $signed(SumWidth'(tap0_s_q)) +
        ($signed(SumWidth'(tap1_s_q) - SumWidth'(corner_i)) >>> 1);

    case (op_s_q)
      OpEdge: begin
        value = edge_value[SumWidth-1] ? '0 : edge_value;
      end
      OpPlanar: begin
        value = sum_planar >> (3'(sample_level_i) + 3'd3);
      end
      OpDc: begin
        value = dc_wide;
      end
      OpDcCorner: begin
        value = (SumWidth'(tap0_s_q) + SumWidth'(tap1_s_q) + (dc_wide << 1) + RoundShift2) >> 2;
      end
      OpDcTop: begin
        value = (SumWidth'(tap0_s_q) + dc_triple + RoundShift2) >> 2;
      end
      OpDcLeft: begin
        value = (SumWidth'(tap1_s_q) + dc_triple + RoundShift2) >> 2;
      end
      default: begin
        value = (sum_pair + RoundShift5) >> 5;
      end
    endcase

    sample_d = (value > SumWidth'(MaxSample)) ? MaxSample : dy_sample_t'(value);
  end

  always_ff @(posedge clk_i) begin
    if (sample_en_i) begin
      sample_q <= sample_d;
    end
  end

  assign sample_o = sample_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // verilog_format: off
`ifndef SYNTHESIS
  a_offset_reach :
  assert property (@(posedge clk_i) tap_en_i |-> 32'(offset_q) <= 2 * Position);

  if (Position < (1 << SideWidth) - 1) begin : g_side_reach
    a_side_reach :
    assert property (@(posedge clk_i) tap_en_i |-> 32'(side_offset_q) <= Position);
  end
`endif
// verilog_format: on

endmodule
