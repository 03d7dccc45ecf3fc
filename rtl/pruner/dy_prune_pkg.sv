// =============================================================================
// dy_prune_pkg.sv : mode pruner widths and sample stream
// =============================================================================

package dy_prune_pkg;

  import dy_pkg::*;

  // ===========================================================================
  // Widths
  // ===========================================================================

  localparam int unsigned NumBins = 32;  // modes 2 to 33
  localparam int unsigned BinFirst = 2;
  localparam int unsigned GradLanes = 4;  // samples per cycle
  localparam int unsigned MagWidth = 13;  // |gx| + |gy| below 8 * 2^10
  localparam int unsigned Hist8Width = 19;  // 64 samples
  localparam int unsigned Hist16Width = 21;
  localparam int unsigned Hist32Width = 23;
  localparam int unsigned WordCols = 8;  // store word, 8 wide
  localparam int unsigned WordRows = 4;  // and 4 tall

  typedef logic [$clog2(NumBins)-1:0] dy_prune_bin_t;
  typedef logic [MagWidth-1:0] dy_prune_mag_t;

  // ===========================================================================
  // Gradient sample stream into the histograms
  // ===========================================================================

  // Four samples of one row of one 8x8 block
  typedef struct packed {
    logic [1:0]                    region;
    logic [1:0]                    blk_row;   // 8x8 block in the region
    logic [1:0]                    blk_col;
    logic [2:0]                    blk_cols;  // in-picture blocks across
    logic [2:0]                    blk_rows;  // and down
    logic                          acc_buf;
    logic                          first;     // first samples of the block
    logic                          row_last;  // last samples of the block row
    logic                          ctu_last;  // region is the CTU's last
    dy_prune_mag_t [GradLanes-1:0] mag;
    dy_prune_bin_t [GradLanes-1:0] bin;
  } dy_prune_smp_t;

endpackage
