// =============================================================================
// dy_nbr_gather.sv : raw neighbor samples and availability at open
// =============================================================================

module dy_nbr_gather
  import dy_pkg::*;
#(
    localparam int unsigned LumaSpan     = CtuSize,
    localparam int unsigned LumaAbove    = CtuSize + RegionSize,
    localparam int unsigned LumaGroups   = CtuSize / 4,
    localparam int unsigned LumaDiags    = 2 * LumaGroups - 1,
    localparam int unsigned ChromaSpan   = CtuSize / 2,
    localparam int unsigned ChromaAbove  = ChromaSpan + RegionSize / 2,
    localparam int unsigned ChromaGroups = ChromaSpan / 4,
    localparam int unsigned ChromaDiags  = 2 * ChromaGroups - 1
) (
    input dy_nbr_open_t        open_i,
    input dy_pic_dim_t         width_i,
    input dy_pic_dim_t         height_i,
    input dy_ctu_coord_t       ctu_x_i,
    input dy_ctu_coord_t       ctu_y_i,
    input dy_ctu_coord_t       tile_first_i,
    input logic          [6:0] tile_end_i,

    input dy_sample_t [  LumaSpan-1:0]                  line_y_i,
    input dy_sample_t [  LumaSpan-1:0]                  col_y_i,
    input dy_sample_t [ LumaAbove-1:0]                  above_y_i,
    input dy_sample_t [ LumaDiags-1:0]                  diag_y_i,
    input dy_sample_t                                   corner_y_i,
    input dy_mode_t   [LumaGroups-1:0]                  mode_line_i,
    input dy_mode_t   [LumaGroups-1:0]                  mode_col_i,
    input dy_sample_t [           1:0][ ChromaSpan-1:0] line_c_i,
    input dy_sample_t [           1:0][ ChromaSpan-1:0] col_c_i,
    input dy_sample_t [           1:0][ChromaAbove-1:0] above_c_i,
    input dy_sample_t [           1:0][ChromaDiags-1:0] diag_c_i,
    input dy_sample_t [           1:0]                  corner_c_i,

    output dy_sample_t [  LumaSpan-1:0] left_o,
    output dy_sample_t [  LumaSpan-1:0] top_o,
    output dy_sample_t [           1:0] corner_o,
    output logic       [LumaGroups-1:0] avail_left_o,
    output logic       [LumaGroups-1:0] avail_top_o,
    output logic                        avail_corner_o,
    output dy_mode_t                    mode_a_o,
    output dy_mode_t                    mode_b_o
);

  function automatic logic [7:0] morton(logic [3:0] x, logic [3:0] y);
    for (int b = 0; b < 4; b++) begin
      morton[2*b]   = x[b];
      morton[2*b+1] = y[b];
    end
  endfunction

  // ===========================================================================
  // Availability
  // ===========================================================================

  // Inside the CTU a 4-sample group is available when its 4x4 precedes the
  // block in z-order. Across the left CTU edge only rows inside the CTU are
  // decoded. Across the top edge the CTU row above is complete, so only the
  // picture and tile bounds apply.
  always_comb begin
    int unsigned span_groups;
    int unsigned unit_shift;
    int unsigned pic_cols;
    int unsigned pic_rows;
    int unsigned ctu_x;
    int unsigned ctu_y;
    int unsigned tile_first;
    int unsigned tile_end;
    int unsigned x4;
    int unsigned y4;
    logic [7:0] here;

    span_groups = open_i.chroma ? ChromaGroups : LumaGroups;
    unit_shift  = open_i.chroma ? $clog2(ChromaGroups) : $clog2(LumaGroups);
    pic_cols    = open_i.chroma ? 32'(width_i >> 3) : 32'(width_i >> 2);
    pic_rows    = open_i.chroma ? 32'(height_i >> 3) : 32'(height_i >> 2);
    ctu_x       = 32'(ctu_x_i);
    ctu_y       = 32'(ctu_y_i);
    tile_first  = 32'(tile_first_i);
    tile_end    = 32'(tile_end_i);
    x4          = 32'(open_i.x4);
    y4          = 32'(open_i.y4);
    here        = morton(open_i.x4, open_i.y4);

    for (int k = 0; k < LumaGroups; k++) begin
      int unsigned row;
      int unsigned col;
      row = y4 + unsigned'(k);
      col = x4 + unsigned'(k);

      if (unsigned'(k) >= span_groups || row >= span_groups
          || (ctu_y << unit_shift) + row >= pic_rows) begin
        avail_left_o[k] = 1'b0;
      end else if (x4 == 0) begin
        avail_left_o[k] = (ctu_x != tile_first);
      end else begin
        avail_left_o[k] = (morton(4'(x4 - 1), 4'(row)) < here);
      end

      if (unsigned'(k) >= span_groups || (ctu_x << unit_shift) + col >= pic_cols) begin
        avail_top_o[k] = 1'b0;
      end else if (y4 == 0) begin
        avail_top_o[k] = (ctu_y != 0) && (col < span_groups || ctu_x + 1 < tile_end);
      end else begin
        avail_top_o[k] = (col < span_groups) && (morton(4'(col), 4'(y4 - 1)) < here);
      end
    end

    avail_corner_o = (x4 != 0 || ctu_x != tile_first) && (y4 != 0 || ctu_y != 0);

    mode_a_o = (x4 != 0 || ctu_x != tile_first) ? mode_col_i[open_i.y4] : ModeDc;
    mode_b_o = (y4 != 0) ? mode_line_i[open_i.x4] : ModeDc;
  end

  // ===========================================================================
  // Raw samples
  // ===========================================================================

  // Shift the buffers to the block in steps of 4 << s samples
  always_comb begin
    dy_sample_t [ LumaSpan-1:0]                  left;
    dy_sample_t [LumaAbove-1:0]                  top;
    dy_sample_t [          1:0][ ChromaSpan-1:0] left_c;
    dy_sample_t [          1:0][ChromaAbove-1:0] top_c;

    left = col_y_i;
    top  = (open_i.y4 == 0) ? above_y_i : (LumaAbove * SampleWidth)'(line_y_i);
    for (int p = 0; p < 2; p++) begin
      left_c[p] = col_c_i[p];
      top_c[p]  = (open_i.y4 == 0) ? above_c_i[p] : (ChromaAbove * SampleWidth)'(line_c_i[p]);
    end

    for (int s = 0; s < 4; s++) begin
      if (open_i.y4[s]) begin
        left = left >> (SampleWidth * 4 * (1 << s));
        for (int p = 0; p < 2; p++) begin
          left_c[p] = left_c[p] >> (SampleWidth * 4 * (1 << s));
        end
      end
      if (open_i.x4[s]) begin
        top = top >> (SampleWidth * 4 * (1 << s));
        for (int p = 0; p < 2; p++) begin
          top_c[p] = top_c[p] >> (SampleWidth * 4 * (1 << s));
        end
      end
    end

    // Chroma packs Cb in the low half and Cr in the high half
    if (open_i.chroma) begin
      for (int p = 0; p < 2; p++) begin
        for (int j = 0; j < ChromaSpan; j++) begin
          left_o[ChromaSpan*p+j] = left_c[p][j];
          top_o[ChromaSpan*p+j]  = top_c[p][j];
        end
        if (open_i.y4 != 0) begin
          corner_o[p] = diag_c_i[p][4'(ChromaGroups-1)+open_i.x4-open_i.y4];
        end else if (open_i.x4 != 0) begin
          corner_o[p] = above_c_i[p][{open_i.x4, 2'b00}-6'd1];
        end else begin
          corner_o[p] = corner_c_i[p];
        end
      end
    end else begin
      left_o = left;
      for (int j = 0; j < LumaSpan; j++) begin
        top_o[j] = top[j];
      end
      if (open_i.y4 != 0) begin
        corner_o[0] = diag_y_i[5'(LumaGroups-1)+5'(open_i.x4)-5'(open_i.y4)];
      end else if (open_i.x4 != 0) begin
        corner_o[0] = above_y_i[{open_i.x4, 2'b00}-6'd1];
      end else begin
        corner_o[0] = corner_y_i;
      end
      corner_o[1] = '0;
    end
  end

  // Tile and level are resolved by the caller
  logic unused_open;
  assign unused_open = ^{open_i.tile, open_i.level};

endmodule
