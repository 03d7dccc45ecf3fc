// =============================================================================
// dy_prune_grad.sv : Sobel gradients, weights and direction bins
// =============================================================================

module dy_prune_grad
  import dy_pkg::*;
  import dy_prune_pkg::*;
#(
    parameter  dy_cfg_t     Cfg       = DyCfg10bit,
    localparam int unsigned WordWidth = MdWordSamples * Cfg.BitDepth
) (
    input logic clk_i,
    input logic rst_ni,
    input logic start_i,

    // CTU to process
    input  logic       ctu_start_i,
    input  logic       ctu_slot_i,
    input  logic [3:0] ctu_width8_i,
    input  logic [3:0] ctu_height8_i,
    output logic       idle_o,

    // Pruner store read, data one cycle after a grant
    output logic                 rd_req_o,
    output logic [          7:0] rd_addr_o,
    input  logic                 rd_gnt_i,
    input  logic [WordWidth-1:0] rd_data_i,

    // Histogram buffer freed by the scan
    input logic scan_done_i,
    input logic scan_done_buf_i,

    output logic          smp_valid_o,
    output dy_prune_smp_t smp_o
);

  // ===========================================================================
  // Types and constants
  // ===========================================================================

  localparam int unsigned Depth = Cfg.BitDepth;
  localparam int unsigned NumBands = 3;
  localparam int unsigned NumSlots = 4;
  localparam int unsigned SumWidth = Depth + 2;
  localparam int unsigned GradWidth = Depth + 3;
  localparam int unsigned AbsWidth = Depth + 2;
  localparam int unsigned ProdWidth = AbsWidth + 5;
  localparam int unsigned NumSteps = 8;

  localparam int unsigned StepN[NumSteps] = '{2, 5, 9, 13, 17, 21, 26, 32};

  typedef logic [Depth-1:0] pel_t;
  typedef logic signed [GradWidth-1:0] grad_t;
  typedef logic [AbsWidth-1:0] abs_t;
  typedef logic [ProdWidth-1:0] prod_t;
  typedef logic [1:0] band_buf_t;

  typedef struct packed {
    logic [1:0] region;
    logic [1:0] blk_row;
    logic [1:0] blk_col;
    logic [2:0] blk_cols;
    logic [2:0] blk_rows;
    logic       acc_buf;
    logic       first;
    logic       row_last;
    logic       ctu_last;
    logic       left_edge;   // lane 0 is column 0 of the region
    logic       right_edge;  // lane 3 is the region's last column
  } meta_t;

  // ===========================================================================
  // Region sequence
  // ===========================================================================

  logic       active_q;
  logic       slot_q;
  logic [3:0] width8_q;
  logic [3:0] height8_q;
  logic [1:0] region_q;
  logic [2:0] cols_q;  // words across the region, 1 to 4
  logic [3:0] bands_q;  // 4-row bands down the region, 2 to 8
  logic       region_end;
  logic       next_found;
  logic [1:0] next_region;
  logic [2:0] next_cols;
  logic [3:0] next_bands;

  function automatic logic [2:0] region_cols(logic right, logic [3:0] width8);
    if (right) begin
      region_cols = (width8 > 4'd4) ? 3'(width8 - 4'd4) : 3'd0;
    end else begin
      region_cols = (width8 > 4'd4) ? 3'd4 : 3'(width8);
    end
  endfunction

  function automatic logic [2:0] region_rows(logic lower, logic [3:0] height8);
    if (lower) begin
      region_rows = (height8 > 4'd4) ? 3'(height8 - 4'd4) : 3'd0;
    end else begin
      region_rows = (height8 > 4'd4) ? 3'd4 : 3'(height8);
    end
  endfunction

  // Next region with samples inside the picture, in z-order
  always_comb begin
    next_found  = 1'b0;
    next_region = '0;
    for (int r = 3; r > 0; r--) begin
      if ((2'(r) > region_q) && (region_cols(
              r[0], width8_q
          ) != '0) && (region_rows(
              r[1], height8_q
          ) != '0)) begin
        next_found  = 1'b1;
        next_region = 2'(r);
      end
    end
    next_cols  = region_cols(next_region[0], width8_q);
    next_bands = {region_rows(next_region[1], height8_q), 1'b0};
  end

  // ===========================================================================
  // Store reads
  // ===========================================================================

  logic      [2:0] rd_band_q;
  logic      [1:0] rd_col_q;
  logic            rd_done_q;
  band_buf_t       rd_buf_q;
  logic      [2:0] out_band_q;
  logic            rd_take;
  logic            arr_q;
  logic      [1:0] arr_col_q;
  band_buf_t       arr_buf_q;
  logic      [5:0] arr_count_q;

  function automatic band_buf_t buf_next(band_buf_t b);
    return (b == 2'd2) ? 2'd0 : b + 2'd1;
  endfunction

  function automatic band_buf_t buf_prev(band_buf_t b);
    return (b == 2'd0) ? 2'd2 : b - 2'd1;
  endfunction

  // A band may be read once the band two above it has been used up
  assign rd_req_o  = active_q && !rd_done_q && ({1'b0, rd_band_q} <= ({1'b0, out_band_q} + 4'd1));
  assign rd_take   = rd_req_o && rd_gnt_i;
  assign rd_addr_o = {slot_q, region_q[1], rd_band_q, region_q[0], rd_col_q};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_band_q <= '0;
      rd_col_q  <= '0;
      rd_done_q <= 1'b0;
      rd_buf_q  <= '0;
      arr_q     <= 1'b0;
      arr_col_q <= '0;
      arr_buf_q <= '0;
    end else if (start_i || ctu_start_i || region_end) begin
      rd_band_q <= '0;
      rd_col_q  <= '0;
      rd_done_q <= 1'b0;
      rd_buf_q  <= '0;
      arr_q     <= 1'b0;
    end else begin
      arr_q     <= rd_take;
      arr_col_q <= rd_col_q;
      arr_buf_q <= rd_buf_q;
      if (rd_take) begin
        if (3'(rd_col_q) == cols_q - 3'd1) begin
          rd_col_q <= '0;
          rd_buf_q <= buf_next(rd_buf_q);
          if (4'(rd_band_q) == bands_q - 4'd1) begin
            rd_done_q <= 1'b1;
          end else begin
            rd_band_q <= rd_band_q + 3'd1;
          end
        end else begin
          rd_col_q <= rd_col_q + 2'd1;
        end
      end
    end
  end

  // ===========================================================================
  // Band buffers
  // ===========================================================================

  // Three bands are kept, because the outputs of a band need the last row of
  // the band above and the first row of the band below.
  pel_t band_q[NumBands][NumSlots][WordRows][WordCols];

  always_ff @(posedge clk_i) begin
    if (arr_q) begin
      for (int r = 0; r < WordRows; r++) begin
        for (int c = 0; c < WordCols; c++) begin
          band_q[arr_buf_q][arr_col_q][r][c] <= rd_data_i[(r*WordCols+c)*Depth+:Depth];
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arr_count_q <= '0;
    end else if (start_i || ctu_start_i || region_end) begin
      arr_count_q <= '0;
    end else if (arr_q) begin
      arr_count_q <= arr_count_q + 6'd1;
    end
  end

  // ===========================================================================
  // Output sequence
  // ===========================================================================

  logic      [1:0] out_col_q;
  logic      [1:0] out_row_q;
  logic            out_half_q;
  band_buf_t       out_buf_q;
  logic            acc_buf_q;
  logic      [1:0] acc_busy_q;
  logic      [2:0] need_band;
  logic      [1:0] need_col;
  logic      [5:0] need_index;
  logic            out_row_start;
  logic            out_ready;
  logic            out_go;
  logic            out_word_end;
  logic            out_band_end;
  logic            out_last;

  // Outputs of word (band, col) need word (band + 1, col + 1) in the buffers
  always_comb begin
    need_band = (4'(out_band_q) == bands_q - 4'd1) ? out_band_q : out_band_q + 3'd1;
    need_col = (3'(out_col_q) == cols_q - 3'd1) ? out_col_q : out_col_q + 2'd1;
    need_index = (cols_q[2] ? {1'b0, need_band, 2'b00} : 6'd0)
               + (cols_q[1] ? {2'b00, need_band, 1'b0} : 6'd0)
               + (cols_q[0] ? {3'b000, need_band} : 6'd0) + 6'(need_col);
  end

  assign out_row_start = !out_band_q[0] && (out_row_q == '0) && !out_half_q && (out_col_q == '0);
  assign out_ready     = active_q && (arr_count_q > need_index)
                      && !(out_row_start && acc_busy_q[acc_buf_q]);
  assign out_go = out_ready;
  assign out_word_end = (out_row_q == 2'd3) && out_half_q;
  assign out_band_end = out_word_end && (3'(out_col_q) == cols_q - 3'd1);
  assign out_last = out_band_end && (4'(out_band_q) == bands_q - 4'd1);
  assign region_end = out_go && out_last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q   <= 1'b0;
      slot_q     <= 1'b0;
      width8_q   <= '0;
      height8_q  <= '0;
      region_q   <= '0;
      cols_q     <= '0;
      bands_q    <= '0;
      out_band_q <= '0;
      out_col_q  <= '0;
      out_row_q  <= '0;
      out_half_q <= 1'b0;
      out_buf_q  <= '0;
      acc_buf_q  <= 1'b0;
      acc_busy_q <= '0;
    end else if (start_i) begin
      active_q   <= 1'b0;
      acc_buf_q  <= 1'b0;
      acc_busy_q <= '0;
    end else begin
      if (scan_done_i) begin
        acc_busy_q[scan_done_buf_i] <= 1'b0;
      end

      if (ctu_start_i) begin
        active_q   <= 1'b1;
        slot_q     <= ctu_slot_i;
        width8_q   <= ctu_width8_i;
        height8_q  <= ctu_height8_i;
        region_q   <= '0;
        cols_q     <= region_cols(1'b0, ctu_width8_i);
        bands_q    <= {region_rows(1'b0, ctu_height8_i), 1'b0};
        out_band_q <= '0;
        out_col_q  <= '0;
        out_row_q  <= '0;
        out_half_q <= 1'b0;
        out_buf_q  <= '0;
      end else if (out_go) begin
        out_half_q <= !out_half_q;
        if (out_row_start) begin
          acc_busy_q[acc_buf_q] <= 1'b1;
        end
        if (out_half_q) begin
          out_row_q <= out_row_q + 2'd1;
        end
        if (out_word_end) begin
          out_col_q <= out_band_end ? 2'd0 : out_col_q + 2'd1;
        end
        if (out_band_end) begin
          out_band_q <= out_band_q + 3'd1;
          out_buf_q  <= buf_next(out_buf_q);
          if (out_band_q[0]) begin
            acc_buf_q <= !acc_buf_q;
          end
        end
        if (out_last) begin
          out_band_q <= '0;
          out_buf_q  <= '0;
          if (next_found) begin
            region_q <= next_region;
            cols_q   <= next_cols;
            bands_q  <= next_bands;
          end else begin
            active_q <= 1'b0;
          end
        end
      end
    end
  end

  // ===========================================================================
  // Window of three rows
  // ===========================================================================

  logic  [4:0] out_y;
  logic  [4:0] out_yc;
  logic  [4:0] last_y;
  meta_t       meta;

  assign out_y  = {out_band_q, out_row_q};
  assign last_y = 5'({bands_q, 2'b00} - 6'd1);

  // Samples in the outer rows take the gradient of the row inside them
  always_comb begin
    if (out_y == '0) begin
      out_yc = 5'd1;
    end else if (out_y == last_y) begin
      out_yc = last_y - 5'd1;
    end else begin
      out_yc = out_y;
    end
  end

  always_comb begin
    meta.region     = region_q;
    meta.blk_row    = out_band_q[2:1];
    meta.blk_col    = out_col_q;
    meta.blk_cols   = cols_q;
    meta.blk_rows   = bands_q[3:1];
    meta.acc_buf    = acc_buf_q;
    meta.first      = !out_band_q[0] && (out_row_q == '0) && !out_half_q;
    meta.row_last   = out_band_end && out_band_q[0];
    meta.ctu_last   = !next_found;
    meta.left_edge  = (out_col_q == '0) && !out_half_q;
    meta.right_edge = (3'(out_col_q) == cols_q - 3'd1) && out_half_q;
  end

  logic  win_valid_q;
  meta_t win_meta_q;
  pel_t  win_q       [3][6];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      win_valid_q <= 1'b0;
      win_meta_q  <= '0;
    end else begin
      win_valid_q <= out_go && !start_i;
      win_meta_q  <= meta;
    end
  end

  always_ff @(posedge clk_i) begin
    if (out_go) begin
      for (int t = 0; t < 3; t++) begin
        logic      [4:0] row;
        band_buf_t       row_buf;
        pel_t            row_pel [10];
        row = out_yc + 5'(t) - 5'd1;
        if (row[4:2] == out_band_q) begin
          row_buf = out_buf_q;
        end else if (row[4:2] < out_band_q) begin
          row_buf = buf_prev(out_buf_q);
        end else begin
          row_buf = buf_next(out_buf_q);
        end

        // Column 0 of the row segment is the last column of the word to the left
        row_pel[0] = band_q[row_buf][out_col_q-2'd1][row[1:0]][WordCols-1];
        for (int c = 0; c < WordCols; c++) begin
          row_pel[c+1] = band_q[row_buf][out_col_q][row[1:0]][c];
        end
        row_pel[9] = band_q[row_buf][out_col_q+2'd1][row[1:0]][0];

        for (int j = 0; j < 6; j++) begin
          win_q[t][j] <= out_half_q ? row_pel[j+4] : row_pel[j];
        end
      end
    end
  end

  // ===========================================================================
  // Sobel gradients
  // ===========================================================================

  logic                  grad_valid_q;
  meta_t                 grad_meta_q;
  grad_t [GradLanes-1:0] gx_q;
  grad_t [GradLanes-1:0] gy_q;
  grad_t [GradLanes-1:0] gx;
  grad_t [GradLanes-1:0] gy;

  always_comb begin
    for (int i = 0; i < GradLanes; i++) begin
      logic [SumWidth-1:0] right;
      logic [SumWidth-1:0] left;
      logic [SumWidth-1:0] below;
      logic [SumWidth-1:0] above;
      right = SumWidth'(win_q[0][i+2]) + {1'b0, win_q[1][i+2], 1'b0} + SumWidth'(win_q[2][i+2]);
      left  = SumWidth'(win_q[0][i]) + {1'b0, win_q[1][i], 1'b0} + SumWidth'(win_q[2][i]);
      below = SumWidth'(win_q[2][i]) + {1'b0, win_q[2][i+1], 1'b0} + SumWidth'(win_q[2][i+2]);
      above = SumWidth'(win_q[0][i]) + {1'b0, win_q[0][i+1], 1'b0} + SumWidth'(win_q[0][i+2]);
      gx[i] = grad_t'({1'b0, right}) - grad_t'({1'b0, left});
      gy[i] = grad_t'({1'b0, below}) - grad_t'({1'b0, above});
    end
  end

  // Samples in the outer columns take the gradient of the column inside them
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      grad_valid_q <= 1'b0;
      grad_meta_q  <= '0;
      gx_q         <= '0;
      gy_q         <= '0;
    end else begin
      grad_valid_q <= win_valid_q && !start_i;
      grad_meta_q  <= win_meta_q;
      gx_q         <= gx;
      gy_q         <= gy;
      if (win_meta_q.left_edge) begin
        gx_q[0] <= gx[1];
        gy_q[0] <= gy[1];
      end
      if (win_meta_q.right_edge) begin
        gx_q[GradLanes-1] <= gx[GradLanes-2];
        gy_q[GradLanes-1] <= gy[GradLanes-2];
      end
    end
  end

  // ===========================================================================
  // Magnitudes
  // ===========================================================================

  logic                          abs_valid_q;
  // The edge flags are used up one stage earlier
  /* verilator lint_off UNUSEDSIGNAL */
  meta_t                         abs_meta_q;
  /* verilator lint_on UNUSEDSIGNAL */
  abs_t          [GradLanes-1:0] small_q;
  abs_t          [GradLanes-1:0] large_q;
  logic          [GradLanes-1:0] steep_q;  // |gx| <= |gy|
  logic          [GradLanes-1:0] same_sign_q;
  dy_prune_mag_t [GradLanes-1:0] mag_q;
  abs_t          [GradLanes-1:0] ax;
  abs_t          [GradLanes-1:0] ay;

  always_comb begin
    for (int i = 0; i < GradLanes; i++) begin
      ax[i] = abs_t'(gx_q[i][GradWidth-1] ? -gx_q[i] : gx_q[i]);
      ay[i] = abs_t'(gy_q[i][GradWidth-1] ? -gy_q[i] : gy_q[i]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      abs_valid_q <= 1'b0;
      abs_meta_q  <= '0;
      small_q     <= '0;
      large_q     <= '0;
      steep_q     <= '0;
      same_sign_q <= '0;
      mag_q       <= '0;
    end else begin
      abs_valid_q <= grad_valid_q && !start_i;
      abs_meta_q  <= grad_meta_q;
      for (int i = 0; i < GradLanes; i++) begin
        steep_q[i] <= (ax[i] <= ay[i]);
        small_q[i] <= (ax[i] <= ay[i]) ? ax[i] : ay[i];
        large_q[i] <= (ax[i] <= ay[i]) ? ay[i] : ax[i];
        same_sign_q[i] <= (gx_q[i][GradWidth-1] == gy_q[i][GradWidth-1])
                       || (gx_q[i] == '0) || (gy_q[i] == '0);
        mag_q[i] <= dy_prune_mag_t'(ax[i]) + dy_prune_mag_t'(ay[i]);
      end
    end
  end

  // ===========================================================================
  // Direction bins
  // ===========================================================================

  // Shift-and-add multiples of the larger component
  function automatic prod_t times_step(abs_t v, int unsigned n);
    prod_t p;
    p = prod_t'(v);
    case (n)
      2:       times_step = p << 1;
      5:       times_step = (p << 2) + p;
      9:       times_step = (p << 3) + p;
      13:      times_step = (p << 3) + (p << 2) + p;
      17:      times_step = (p << 4) + p;
      21:      times_step = (p << 4) + (p << 2) + p;
      26:      times_step = (p << 4) + (p << 3) + (p << 1);
      default: times_step = p << 5;
    endcase
  endfunction

  dy_prune_smp_t smp;

  always_comb begin
    smp          = '0;
    smp.region   = abs_meta_q.region;
    smp.blk_row  = abs_meta_q.blk_row;
    smp.blk_col  = abs_meta_q.blk_col;
    smp.blk_cols = abs_meta_q.blk_cols;
    smp.blk_rows = abs_meta_q.blk_rows;
    smp.acc_buf  = abs_meta_q.acc_buf;
    smp.first    = abs_meta_q.first;
    smp.row_last = abs_meta_q.row_last;
    smp.ctu_last = abs_meta_q.ctu_last;
    for (int i = 0; i < GradLanes; i++) begin
      logic  [3:0] count;
      logic  [5:0] mode;
      prod_t       scaled;
      scaled = prod_t'(small_q[i]) << 5;
      count  = '0;
      for (int s = 0; s < NumSteps; s++) begin
        count = count + 4'(scaled >= times_step(large_q[i], StepN[s]));
      end
      if (steep_q[i]) begin
        mode = same_sign_q[i] ? 6'd10 - 6'(count) : 6'd10 + 6'(count);
      end else begin
        mode = same_sign_q[i] ? 6'd26 + 6'(count) : 6'd26 - 6'(count);
      end
      smp.mag[i] = mag_q[i];
      smp.bin[i] = dy_prune_bin_t'(mode - 6'(BinFirst));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      smp_valid_o <= 1'b0;
      smp_o       <= '0;
    end else begin
      smp_valid_o <= abs_valid_q && !start_i;
      smp_o       <= smp;
    end
  end

  assign idle_o = !active_q && !win_valid_q && !grad_valid_q && !abs_valid_q && !smp_valid_o;

`ifndef SYNTHESIS
  // ===========================================================================
  // Assertions
  // ===========================================================================

  a_start_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ctu_start_i |-> !active_q);

  a_read_in_region :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rd_req_o |-> (3'(rd_col_q) < cols_q) && (4'(rd_band_q) < bands_q));

  a_arrivals_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni) arr_count_q <= 6'd32);

  a_band_lead :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    arr_q |-> ({1'b0, rd_band_q} <= ({1'b0, out_band_q} + 4'd2)));
`endif

endmodule
