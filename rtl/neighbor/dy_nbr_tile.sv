// =============================================================================
// dy_nbr_tile.sv : working neighbor buffers of one tile
// =============================================================================

module dy_nbr_tile
  import dy_pkg::*;
#(
    parameter  int unsigned LoadSamples  = 32,
    localparam int unsigned LumaSpan     = CtuSize,
    localparam int unsigned LumaAbove    = CtuSize + RegionSize,
    localparam int unsigned LumaGroups   = CtuSize / 4,
    localparam int unsigned LumaDiags    = 2 * LumaGroups - 1,
    localparam int unsigned ChromaSpan   = CtuSize / 2,
    localparam int unsigned ChromaAbove  = ChromaSpan + RegionSize / 2,
    localparam int unsigned ChromaGroups = ChromaSpan / 4,
    localparam int unsigned ChromaDiags  = 2 * ChromaGroups - 1,
    localparam int unsigned DiagShift    = LumaGroups - ChromaGroups
) (
    input logic clk_i,

    input logic           commit_we_i,
    input dy_nbr_commit_t commit_i,

    input logic                         load_we_i,
    input dy_plane_e                    load_plane_i,
    input logic       [            1:0] load_part_i,
    input dy_sample_t [LoadSamples-1:0] load_data_i,

    input logic switch_luma_i,
    input logic switch_chroma_i,

    output dy_sample_t [  LumaSpan-1:0] line_y_o,
    output dy_sample_t [  LumaSpan-1:0] col_y_o,
    output dy_sample_t [ LumaAbove-1:0] above_y_o,
    output dy_sample_t [ LumaDiags-1:0] diag_y_o,
    output dy_sample_t                  corner_y_o,
    output dy_mode_t   [LumaGroups-1:0] mode_line_o,
    output dy_mode_t   [LumaGroups-1:0] mode_col_o,

    output dy_sample_t [1:0][ ChromaSpan-1:0] line_c_o,
    output dy_sample_t [1:0][ ChromaSpan-1:0] col_c_o,
    output dy_sample_t [1:0][ChromaAbove-1:0] above_c_o,
    output dy_sample_t [1:0][ChromaDiags-1:0] diag_c_o,
    output dy_sample_t [1:0]                  corner_c_o
);

  dy_sample_t [  LumaSpan-1:0]                  line_y_q;
  dy_sample_t [  LumaSpan-1:0]                  col_y_q;
  dy_sample_t [ LumaAbove-1:0]                  above_y_q;
  dy_sample_t [ LumaDiags-1:0]                  diag_y_q;
  dy_sample_t                                   corner_y_q;
  dy_sample_t                                   corner_y_next_q;
  dy_mode_t   [LumaGroups-1:0]                  mode_line_q;
  dy_mode_t   [LumaGroups-1:0]                  mode_col_q;

  dy_sample_t [           1:0][ ChromaSpan-1:0] line_c_q;
  dy_sample_t [           1:0][ ChromaSpan-1:0] col_c_q;
  dy_sample_t [           1:0][ChromaAbove-1:0] above_c_q;
  dy_sample_t [           1:0][ChromaDiags-1:0] diag_c_q;
  dy_sample_t [           1:0]                  corner_c_q;
  dy_sample_t [           1:0]                  corner_c_next_q;

  logic                                         commit_luma;
  logic       [           1:0]                  commit_chroma;
  dy_pos_t                                      size_mask;
  logic       [ LumaDiags-1:0]                  diag_hit;
  logic       [ LumaDiags-1:0][            2:0] diag_cell;
  logic       [ LumaDiags-1:0]                  diag_right;

  assign commit_luma      = commit_we_i && (commit_i.plane == PlaneY);
  assign commit_chroma[0] = commit_we_i && (commit_i.plane == PlaneCb);
  assign commit_chroma[1] = commit_we_i && (commit_i.plane == PlaneCr);
  assign size_mask        = dy_pos_t'((4'd1 << commit_i.level) - 4'd1);

  // Group g of a line inside the block takes cell g & size_mask of its edge
  function automatic logic [2:0] cell_of(dy_pos_t g, dy_pos_t mask);
    return 3'(g & mask);
  endfunction

  // Corner entry e holds diagonal e - (LumaGroups - 1). Relative to the
  // block's own diagonal x4 - y4, a distance d of 0 to size - 1 is the right
  // column's cell size - 1 - d, and -1 down to 1 - size the bottom row's cell
  // size - 1 + d. Chroma uses the entries of its smaller span.
  always_comb begin
    for (int e = 0; e < LumaDiags; e++) begin
      logic signed [5:0] distance;
      logic signed [5:0] last;
      distance      = 6'(e - (LumaGroups - 1)) - 6'(commit_i.x4) + 6'(commit_i.y4);
      last          = 6'(size_mask);
      diag_right[e] = (distance >= 0) && (distance <= last);
      diag_hit[e]   = diag_right[e] || ((distance < 0) && (distance >= -last));
      diag_cell[e]  = diag_right[e] ? 3'(last - distance) : 3'(last + distance);
    end
  end

  // ===========================================================================
  // Luma edges, modes and corners
  // ===========================================================================

  // A block writes the corner of every later block whose above-left 4x4 sits
  // on its bottom row or right column. Those corners lie on consecutive
  // diagonals x4 - y4, and along one diagonal blocks commit in z-order, so
  // one entry per diagonal keeps every corner that is still needed.
  always_ff @(posedge clk_i) begin
    if (commit_luma) begin
      for (int g = 0; g < LumaGroups; g++) begin
        if ((g >> commit_i.level) == (int'(commit_i.x4) >> commit_i.level)) begin
          mode_line_q[g] <= commit_i.mode;
          for (int i = 0; i < 4; i++) begin
            line_y_q[4*g+i] <= commit_i.bottom[{cell_of(dy_pos_t'(g), size_mask), 2'(i)}];
          end
        end
        if ((g >> commit_i.level) == (int'(commit_i.y4) >> commit_i.level)) begin
          mode_col_q[g] <= commit_i.mode;
          for (int i = 0; i < 4; i++) begin
            col_y_q[4*g+i] <= commit_i.right[{cell_of(dy_pos_t'(g), size_mask), 2'(i)}];
          end
        end
      end

      for (int e = 0; e < LumaDiags; e++) begin
        if (diag_hit[e]) begin
          diag_y_q[e] <= diag_right[e] ? commit_i.right[{diag_cell[e], 2'd3}]
                                       : commit_i.bottom[{diag_cell[e], 2'd3}];
        end
      end
    end

    // Left corners of the new CTU come from the previous CTU's right column,
    // which the first commit of the new CTU will overwrite. The above-left
    // corner of the next CTU is kept from this load, because this CTU's
    // bottom row replaces it in the picture line buffer.
    if (switch_luma_i) begin
      corner_y_q      <= corner_y_next_q;
      corner_y_next_q <= above_y_q[LumaSpan-1];
      for (int k = 1; k < LumaGroups; k++) begin
        diag_y_q[LumaGroups-1-k] <= col_y_q[4*k-1];
      end
    end

    if (load_we_i && (load_plane_i == PlaneY)) begin
      for (int i = 0; i < LoadSamples; i++) begin
        if (LoadSamples * int'(load_part_i) + i < LumaAbove) begin
          above_y_q[LoadSamples*int'(load_part_i)+i] <= load_data_i[i];
        end
      end
    end
  end

  // ===========================================================================
  // Chroma edges and corners
  // ===========================================================================

  for (genvar p = 0; p < 2; p++) begin : g_chroma
    always_ff @(posedge clk_i) begin
      if (commit_chroma[p]) begin
        for (int g = 0; g < ChromaGroups; g++) begin
          if ((g >> commit_i.level) == (int'(commit_i.x4) >> commit_i.level)) begin
            for (int i = 0; i < 4; i++) begin
              line_c_q[p][4*g+i] <= commit_i.bottom[{cell_of(dy_pos_t'(g), size_mask), 2'(i)}];
            end
          end
          if ((g >> commit_i.level) == (int'(commit_i.y4) >> commit_i.level)) begin
            for (int i = 0; i < 4; i++) begin
              col_c_q[p][4*g+i] <= commit_i.right[{cell_of(dy_pos_t'(g), size_mask), 2'(i)}];
            end
          end
        end

        // Chroma entry e is luma entry e + LumaGroups - ChromaGroups
        for (int e = 0; e < ChromaDiags; e++) begin
          if (diag_hit[e+DiagShift]) begin
            diag_c_q[p][e] <= diag_right[e+DiagShift] ? commit_i.right[{diag_cell[e+DiagShift], 2'd3}]
                                                  : commit_i.bottom[{diag_cell[e+DiagShift], 2'd3}];
          end
        end
      end

      if (switch_chroma_i) begin
        corner_c_q[p]      <= corner_c_next_q[p];
        corner_c_next_q[p] <= above_c_q[p][ChromaSpan-1];
        for (int k = 1; k < ChromaGroups; k++) begin
          diag_c_q[p][ChromaGroups-1-k] <= col_c_q[p][4*k-1];
        end
      end

      if (load_we_i && (int'(load_plane_i) == p + 1)) begin
        for (int i = 0; i < LoadSamples; i++) begin
          if (LoadSamples * int'(load_part_i) + i < ChromaAbove) begin
            above_c_q[p][LoadSamples*int'(load_part_i)+i] <= load_data_i[i];
          end
        end
      end
    end
  end

  // Tile routing is done by the caller
  logic unused_tile;
  assign unused_tile = ^commit_i.tile;

  assign line_y_o    = line_y_q;
  assign col_y_o     = col_y_q;
  assign above_y_o   = above_y_q;
  assign diag_y_o    = diag_y_q;
  assign corner_y_o  = corner_y_q;
  assign mode_line_o = mode_line_q;
  assign mode_col_o  = mode_col_q;
  assign line_c_o    = line_c_q;
  assign col_c_o     = col_c_q;
  assign above_c_o   = above_c_q;
  assign diag_c_o    = diag_c_q;
  assign corner_c_o  = corner_c_q;

endmodule
