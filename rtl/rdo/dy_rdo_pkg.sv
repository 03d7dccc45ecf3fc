// =============================================================================
// dy_rdo_pkg.sv : RDO transform, scan and quantizer tables
// =============================================================================

package dy_rdo_pkg;

  import dy_pkg::*;

  // ===========================================================================
  // Widths and lane geometry
  // ===========================================================================

  localparam int unsigned TcoefWidth = 8;
  localparam int unsigned BlkSize = 16;  // one 4x4 block per beat
  localparam int unsigned StripRows = 4;

  typedef logic signed [TcoefWidth-1:0] dy_tcoef_t;
  typedef dy_tcoef_t [31:0][31:0] dy_tmatrix_t;
  typedef logic [3:0] dy_log2n_t;
  typedef logic [1:0] dy_scan_idx_t;
  typedef logic [3:0] dy_shift_t;
  typedef logic [4:0] dy_side_slot_t;

  // Job as it travels through one lane
  typedef struct packed {
    dy_rdo_req_t   req;
    dy_log2n_t     log2n;
    logic          dst;
    dy_scan_idx_t  scan_idx;
    dy_side_slot_t side_slot;
  } dy_rdo_job_t;

  // Rate and cost terms of a finished TU
  typedef struct packed {
    dy_bits_t             bits;
    logic [CostWidth-1:0] lambda_term;
    logic                 cbf;
  } dy_rdo_rate_t;

  // ===========================================================================
  // Transform matrices
  // ===========================================================================

  // First column of the 32-point matrix, which fixes every other entry
  localparam dy_tcoef_t DctColumn0[32] = '{
      8'sd64,
      8'sd90,
      8'sd90,
      8'sd90,
      8'sd89,
      8'sd88,
      8'sd87,
      8'sd85,
      8'sd83,
      8'sd82,
      8'sd80,
      8'sd78,
      8'sd75,
      8'sd73,
      8'sd70,
      8'sd67,
      8'sd64,
      8'sd61,
      8'sd57,
      8'sd54,
      8'sd50,
      8'sd46,
      8'sd43,
      8'sd38,
      8'sd36,
      8'sd31,
      8'sd25,
      8'sd22,
      8'sd18,
      8'sd13,
      8'sd9,
      8'sd4
  };

  function automatic dy_tmatrix_t dct_matrix();
    dy_tmatrix_t m;
    for (int k = 0; k < 32; k++) begin
      for (int j = 0; j < 32; j++) begin
        int phase;
        phase = (k * (2 * j + 1)) % 128;
        if (k == 0) begin
          m[k][j] = 8'sd64;
        end else if (phase < 32) begin
          m[k][j] = DctColumn0[phase];
        end else if (phase == 32 || phase == 96) begin
          m[k][j] = '0;
        end else if (phase < 64) begin
          m[k][j] = -DctColumn0[64-phase];
        end else if (phase < 96) begin
          m[k][j] = -DctColumn0[phase-64];
        end else begin
          m[k][j] = DctColumn0[128-phase];
        end
      end
    end
    return m;
  endfunction

  localparam dy_tmatrix_t DctMatrix = dct_matrix();

  typedef dy_tcoef_t [3:0][3:0] dy_dst_t;

  function automatic dy_dst_t dst_matrix();
    dy_dst_t m;
    m[0] = {8'sd84, 8'sd74, 8'sd55, 8'sd29};
    m[1] = {-8'sd74, 8'sd0, 8'sd74, 8'sd74};
    m[2] = {8'sd55, -8'sd74, -8'sd29, 8'sd84};
    m[3] = {-8'sd29, 8'sd74, -8'sd84, 8'sd55};
    return m;
  endfunction

  // Rows are frequencies, element 0 of each row is the first sample
  localparam dy_dst_t DstMatrix = dst_matrix();

  // Transposed matrix, so a multiplier finds its column with a constant index
  function automatic dy_tmatrix_t transpose(input dy_tmatrix_t m);
    dy_tmatrix_t t;
    for (int k = 0; k < 32; k++) begin
      for (int j = 0; j < 32; j++) begin
        t[j][k] = m[k][j];
      end
    end
    return t;
  endfunction

  localparam dy_tmatrix_t DctColumns = transpose(DctMatrix);

  // ===========================================================================
  // Scans
  // ===========================================================================

  typedef logic [63:0][5:0] dy_scan_t;

  // Raster index (y * width + x) of each scan position
  function automatic dy_scan_t scan_order(input int log2w, input int scan_idx);
    dy_scan_t order;
    int       width;
    int       pos;
    int       x;
    int       y;
    order = '0;
    width = 1 << log2w;
    pos   = 0;
    if (scan_idx == 1) begin
      for (int i = 0; i < width * width; i++) begin
        order[i] = 6'(i);
      end
    end else if (scan_idx == 2) begin
      for (int i = 0; i < width * width; i++) begin
        order[i] = 6'((i % width) * width + i / width);
      end
    end else begin
      for (int diag = 0; diag < 2 * width - 1; diag++) begin
        y = diag;
        x = 0;
        while (y >= 0) begin
          if (x < width && y < width) begin
            order[pos] = 6'(y * width + x);
            pos++;
          end
          y--;
          x++;
        end
      end
    end
    return order;
  endfunction

  function automatic dy_scan_t scan_inverse(input int log2w, input int scan_idx);
    dy_scan_t order;
    dy_scan_t inverse;
    order   = scan_order(log2w, scan_idx);
    inverse = '0;
    for (int i = 0; i < (1 << (2 * log2w)); i++) begin
      inverse[order[i]] = 6'(i);
    end
    return inverse;
  endfunction

  // Sub-block arrays of 1, 2, 4 and 8 blocks a side, per scanIdx
  typedef dy_scan_t [3:0][2:0] dy_scan_set_t;

  function automatic dy_scan_set_t scan_set(input logic inverse);
    dy_scan_set_t set;
    for (int log2w = 0; log2w < 4; log2w++) begin
      for (int scan_idx = 0; scan_idx < 3; scan_idx++) begin
        set[log2w][scan_idx] = inverse ? scan_inverse(log2w, scan_idx) :
            scan_order(log2w, scan_idx);
      end
    end
    return set;
  endfunction

  localparam dy_scan_set_t ScanFwd = scan_set(1'b0);
  localparam dy_scan_set_t ScanInv = scan_set(1'b1);

  function automatic dy_scan_idx_t scan_idx_of(input dy_plane_e plane, input dy_level_t level,
                                               input dy_mode_t mode);
    logic         small_tu;
    dy_scan_idx_t scan_idx;
    small_tu = (plane == PlaneY) ? (level <= Level8) : (level == Level4);
    if (small_tu && mode >= 6'd6 && mode <= 6'd14) begin
      scan_idx = 2'd2;
    end else if (small_tu && mode >= 6'd22 && mode <= 6'd30) begin
      scan_idx = 2'd1;
    end else begin
      scan_idx = 2'd0;
    end
    return scan_idx;
  endfunction

  // ===========================================================================
  // Quantizer tables
  // ===========================================================================

  typedef logic [5:0][14:0] dy_qscale_t;
  typedef logic [5:0][6:0] dy_lscale_t;

  localparam dy_qscale_t QuantScale = {
    15'd14564, 15'd16384, 15'd18396, 15'd20560, 15'd23302, 15'd26214
  };
  localparam dy_lscale_t LevelScale = {7'd72, 7'd64, 7'd57, 7'd51, 7'd45, 7'd40};

  typedef logic [63:0][3:0] dy_qp_split_t;

  function automatic dy_qp_split_t qp_div6();
    dy_qp_split_t t;
    for (int q = 0; q < 64; q++) begin
      t[q] = 4'(q / 6);
    end
    return t;
  endfunction

  function automatic dy_qp_split_t qp_mod6();
    dy_qp_split_t t;
    for (int q = 0; q < 64; q++) begin
      t[q] = 4'(q % 6);
    end
    return t;
  endfunction

  localparam dy_qp_split_t QpDiv6 = qp_div6();
  localparam dy_qp_split_t QpMod6 = qp_mod6();

  // ===========================================================================
  // Pipeline depths
  // ===========================================================================

  // Load of a strip to the first output of the 1-D transform
  function automatic int xform_latency(input int max_log2n);
    return 5 + max_log2n;
  endfunction

  localparam int unsigned QuantLatency = 4;
  localparam int unsigned DequantLatency = 4;

  // Issue of a 4x4 TU to its data beat and response at the lane ports
  localparam int unsigned FastBeatDelay = 10;
  localparam int unsigned FastRspDelay = 12;

endpackage
