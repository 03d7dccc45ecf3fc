// =============================================================================
// dy_pred_array.sv : reference windows and the 32 sample lanes
// =============================================================================

module dy_pred_array
  import dy_pkg::*;
#(
    parameter  dy_cfg_t     Cfg        = DyCfg10bit,
    parameter  int unsigned MainLow    = 32,
    parameter  int unsigned MainSize   = 98,
    parameter  int unsigned PairLow    = 4,
    parameter  int unsigned PairSize   = 14,
    localparam int unsigned NumLanes   = PredSamples,
    localparam int unsigned IndexWidth = 8
) (
    input logic clk_i,

    // Index stage
    input logic                          index_en_i,
    input logic      [NumLanes-1:0][4:0] x_i,
    input logic      [NumLanes-1:0][4:0] y_i,
    input dy_level_t                     level_i,
    input logic                          quad_i,
    input logic      [         1:0]      planar_i,
    input logic      [         1:0]      dc_i,
    input logic      [         1:0]      vertical_i,
    input logic      [         1:0][6:0] angle_i,
    input logic                          edge_filter_i,

    // Tap stage
    input logic                      tap_en_i,
    input logic                      tap_quad_i,
    input dy_sample_t [MainSize-1:0] main_i,
    input dy_sample_t [PairSize-1:0] pair_i,

    // Product stage
    input logic       product_en_i,
    input dy_sample_t top_right_i,
    input dy_sample_t bottom_left_i,

    // Sample stage
    input  logic                      sample_en_i,
    input  dy_level_t                 sample_level_i,
    input  dy_sample_t                corner_i,
    input  dy_sample_t                dc_value_i,
    output dy_sample_t [NumLanes-1:0] sample_o
);

  // ===========================================================================
  // Parameters and types
  // ===========================================================================

  // Lanes form groups of eight. Every lane of a group lies within seven
  // samples of the group's first lane on the main reference, and within
  // seven on the side reference, so one shifter per group serves its lanes.
  localparam int unsigned GroupSize = 8;
  localparam int unsigned NumGroups = NumLanes / GroupSize;
  localparam int unsigned Margin = GroupSize - 1;
  localparam int unsigned WindowSize = 2 * GroupSize;
  localparam int unsigned SideSize = GroupSize;
  localparam int unsigned SideSpan = RegionSize;
  localparam int unsigned PaddedSize = Margin + MainSize;
  localparam int unsigned ShiftWidth = $clog2(PaddedSize);

  typedef logic signed [IndexWidth-1:0] index_t;
  typedef logic [ShiftWidth-1:0] shift_t;
  typedef logic [4:0] side_t;
  typedef dy_sample_t [PaddedSize-1:0] padded_t;
  typedef dy_sample_t [SideSpan+SideSize-1:0] side_line_t;

  // Log shifters in sample steps, largest step first so that the narrow
  // output trims every later level
  function automatic dy_sample_t [WindowSize-1:0] main_window(padded_t source, shift_t shift);
    padded_t level;
    level = source;
    for (int b = ShiftWidth - 1; b >= 0; b--) begin
      if (shift[b]) begin
        for (int k = 0; k < PaddedSize; k++) begin
          level[k] = '0;
          if (k + (1 << b) < PaddedSize) begin
            level[k] = level[k+(1<<b)];
          end
        end
      end
    end
    return level[WindowSize-1:0];
  endfunction

  function automatic dy_sample_t [SideSize-1:0] side_window_of(side_line_t source, side_t shift);
    side_line_t level;
    level = source;
    for (int b = $bits(side_t) - 1; b >= 0; b--) begin
      if (shift[b]) begin
        for (int k = 0; k < SideSpan + SideSize; k++) begin
          level[k] = '0;
          if (k + (1 << b) < SideSpan + SideSize) begin
            level[k] = level[k+(1<<b)];
          end
        end
      end
    end
    return level[SideSize-1:0];
  endfunction

  // ===========================================================================
  // Group bases
  // ===========================================================================

  index_t [ NumLanes-1:0] lane_index;
  side_t  [ NumLanes-1:0] lane_side;
  shift_t [NumGroups-1:0] shift_q;
  side_t  [NumGroups-1:0] side_base_q;

  always_ff @(posedge clk_i) begin
    if (index_en_i) begin
      for (int g = 0; g < NumGroups; g++) begin
        shift_q[g]     <= shift_t'(lane_index[GroupSize*g] + index_t'(MainLow));
        side_base_q[g] <= lane_side[GroupSize*g];
      end
    end
  end

  // ===========================================================================
  // Group windows
  // ===========================================================================

  // The upper half of a 4x4 pass predicts the second candidate from its own
  // short reference.
  dy_sample_t [ MainSize-1:0]                 upper_main;
  dy_sample_t [NumGroups-1:0][WindowSize-1:0] window;
  dy_sample_t [NumGroups-1:0][  SideSize-1:0] side_window;

  always_comb begin
    upper_main = main_i;
    if (tap_quad_i) begin
      upper_main = '0;
      upper_main[MainLow-PairLow+:PairSize] = pair_i;
    end
  end

  for (genvar g = 0; g < NumGroups; g++) begin : g_group
    padded_t    padded;
    side_line_t side;

    always_comb begin
      padded = '0;
      padded[Margin+:MainSize] = (g >= NumGroups / 2) ? upper_main : main_i;

      side = '0;
      for (int k = 0; k < SideSpan; k++) begin
        side[k] = padded[Margin+MainLow-1-k];
      end
    end

    assign window[g]      = main_window(padded, shift_q[g]);
    assign side_window[g] = side_window_of(side, side_base_q[g]);
  end

  // ===========================================================================
  // Sample lanes
  // ===========================================================================

  for (genvar lane = 0; lane < NumLanes; lane++) begin : g_lane
    localparam int unsigned Group = lane / GroupSize;
    localparam int unsigned Position = lane % GroupSize;
    localparam int unsigned Mode = (lane >= NumLanes / 2) ? 1 : 0;

    logic half;

    assign half = (Mode == 1) && quad_i;

    dy_pred_lane #(
        .Cfg     (Cfg),
        .Position(Position)
    ) u_lane (
        .clk_i         (clk_i),
        .index_en_i    (index_en_i),
        .x_i           (x_i[lane]),
        .y_i           (y_i[lane]),
        .level_i       (level_i),
        .planar_i      (planar_i[half]),
        .dc_i          (dc_i[half]),
        .vertical_i    (vertical_i[half]),
        .angle_i       (angle_i[half]),
        .edge_filter_i (edge_filter_i),
        .index_o       (lane_index[lane]),
        .side_o        (lane_side[lane]),
        .base_index_i  (lane_index[GroupSize*Group]),
        .base_side_i   (lane_side[GroupSize*Group]),
        .tap_en_i      (tap_en_i),
        .reach_i       (window[Group][Margin-Position+:2*Position+2]),
        .side_reach_i  (side_window[Group][Position:0]),
        .product_en_i  (product_en_i),
        .top_right_i   (top_right_i),
        .bottom_left_i (bottom_left_i),
        .sample_en_i   (sample_en_i),
        .sample_level_i(sample_level_i),
        .corner_i      (corner_i),
        .dc_value_i    (dc_value_i),
        .sample_o      (sample_o[lane])
    );
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // verilog_format: off
`ifndef SYNTHESIS
  // Every tap of a beat lies on the main reference, never in the padding
  for (genvar lane = 0; lane < NumLanes; lane++) begin : g_reach
    a_main_range : assert property (@(posedge clk_i)
      index_en_i |-> int'(lane_index[lane]) >= -int'(MainLow)
               && int'(lane_index[lane]) < int'(MainSize - MainLow) - 1
               && int'(lane_side[lane]) < int'(SideSpan));
  end
`endif
  // verilog_format: on

endmodule
