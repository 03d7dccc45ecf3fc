// =============================================================================
// dy_prune_hist.sv : block histograms and top two modes
// =============================================================================

module dy_prune_hist
  import dy_pkg::*;
  import dy_prune_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic start_i,

    input logic          smp_valid_i,
    input dy_prune_smp_t smp_i,

    // 8x8 histogram buffer free again
    output logic scan_done_o,
    output logic scan_done_buf_o,

    // Last block of the CTU written
    output logic ctu_done_o,

    // Pruner modes of one block, CTU-relative block position
    output logic                  wr_valid_o,
    output dy_level_t             wr_level_o,
    output logic            [2:0] wr_x_o,
    output logic            [2:0] wr_y_o,
    output dy_prune_modes_t       wr_modes_o
);

  // ===========================================================================
  // Types and constants
  // ===========================================================================

  localparam int unsigned NumAccBufs = 2;
  localparam int unsigned BlocksAcross = 4;
  localparam int unsigned Pairs16 = 2;
  localparam int unsigned StepBins = 4;
  localparam int unsigned NumQuads = NumBins / StepBins;
  localparam int unsigned DeltaWidth = MagWidth + 2;

  typedef logic [Hist8Width-1:0] hist8_t;
  typedef logic [Hist16Width-1:0] hist16_t;
  typedef logic [Hist32Width-1:0] hist32_t;
  typedef logic [DeltaWidth-1:0] delta_t;

  // Bin weight and mode, compared at the 32x32 width
  typedef struct packed {
    hist32_t  weight;
    dy_mode_t mode;
  } entry_t;

  typedef enum logic [1:0] {
    ScanIdle,
    Scan8,
    Scan16,
    Scan32
  } scan_state_e;

  // ===========================================================================
  // Per-bin sums of one cycle
  // ===========================================================================

  logic                        delta_valid_q;
  // Magnitudes and bins travel in delta_q from here on
  /* verilator lint_off UNUSEDSIGNAL */
  dy_prune_smp_t               delta_smp_q;
  /* verilator lint_on UNUSEDSIGNAL */
  delta_t        [NumBins-1:0] delta_q;
  delta_t        [NumBins-1:0] delta;

  always_comb begin
    for (int b = 0; b < NumBins; b++) begin
      delta[b] = '0;
      for (int i = 0; i < GradLanes; i++) begin
        if (smp_i.bin[i] == dy_prune_bin_t'(b)) begin
          delta[b] = delta[b] + delta_t'(smp_i.mag[i]);
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      delta_valid_q <= 1'b0;
      delta_smp_q   <= '0;
      delta_q       <= '0;
    end else begin
      delta_valid_q <= smp_valid_i && !start_i;
      delta_smp_q   <= smp_i;
      delta_q       <= delta;
    end
  end

  // ===========================================================================
  // 8x8 histograms, two buffers of one block row each
  // ===========================================================================

  hist8_t acc8_q[NumAccBufs][BlocksAcross][NumBins];

  always_ff @(posedge clk_i) begin
    if (delta_valid_q) begin
      for (int b = 0; b < NumBins; b++) begin
        hist8_t base;
        base = delta_smp_q.first ? '0 : acc8_q[delta_smp_q.acc_buf][delta_smp_q.blk_col][b];
        acc8_q[delta_smp_q.acc_buf][delta_smp_q.blk_col][b] <= base + hist8_t'(delta_q[b]);
      end
    end
  end

  // ===========================================================================
  // Scan jobs
  // ===========================================================================

  // One job per finished block row. A second can arrive while the first is
  // scanned, and never a third, because the gradient side waits for the
  // buffer of the running job.
  typedef struct packed {
    logic       acc_buf;
    logic [1:0] region;
    logic [1:0] blk_row;
    logic [2:0] blk_cols;
    logic [2:0] blk_rows;
    logic       ctu_last;
  } job_t;

  logic job_push;
  job_t job_in;
  logic pend_valid_q;
  job_t pend_q;
  logic job_valid_q;
  job_t job_q;
  logic job_pop;

  assign job_push = delta_valid_q && delta_smp_q.row_last;

  always_comb begin
    job_in.acc_buf  = delta_smp_q.acc_buf;
    job_in.region   = delta_smp_q.region;
    job_in.blk_row  = delta_smp_q.blk_row;
    job_in.blk_cols = delta_smp_q.blk_cols;
    job_in.blk_rows = delta_smp_q.blk_rows;
    job_in.ctu_last = delta_smp_q.ctu_last;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pend_valid_q <= 1'b0;
      pend_q       <= '0;
      job_valid_q  <= 1'b0;
      job_q        <= '0;
    end else if (start_i) begin
      pend_valid_q <= 1'b0;
      job_valid_q  <= 1'b0;
    end else begin
      if (job_pop) begin
        job_valid_q <= 1'b0;
      end
      if (job_push) begin
        pend_valid_q <= 1'b1;
        pend_q       <= job_in;
      end
      if ((!job_valid_q || job_pop) && (pend_valid_q || job_push)) begin
        job_valid_q <= 1'b1;
        job_q       <= pend_valid_q ? pend_q : job_in;
        if (pend_valid_q) begin
          pend_valid_q <= job_push;
          pend_q       <= job_in;
        end else begin
          pend_valid_q <= 1'b0;
        end
      end
    end
  end

  // ===========================================================================
  // Scan sequence, four bins per cycle in mode order
  // ===========================================================================

  scan_state_e       state_q;
  logic        [1:0] blk_q;
  logic        [2:0] quad_q;
  logic              quad_end;
  logic              blk_end;
  logic        [1:0] blks16;
  logic              do16;
  logic              do32;

  assign quad_end = (quad_q == 3'(NumQuads - 1));
  assign blks16   = 2'((job_q.blk_cols + 3'd1) >> 1);
  assign do16     = job_q.blk_row[0] || (3'(job_q.blk_row) == job_q.blk_rows - 3'd1);
  assign do32     = (3'(job_q.blk_row) == job_q.blk_rows - 3'd1);

  always_comb begin
    case (state_q)
      Scan8:   blk_end = quad_end && (3'(blk_q) == job_q.blk_cols - 3'd1);
      Scan16:  blk_end = quad_end && (blk_q == blks16 - 2'd1);
      default: blk_end = quad_end;
    endcase
  end

  // The job stays in place until its last scan
  assign job_pop = (state_q != ScanIdle) && blk_end
                && !((state_q == Scan8) && do16) && !((state_q == Scan16) && do32);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= ScanIdle;
      blk_q   <= '0;
      quad_q  <= '0;
    end else if (start_i) begin
      state_q <= ScanIdle;
    end else begin
      case (state_q)
        ScanIdle: begin
          blk_q  <= '0;
          quad_q <= '0;
          if (job_valid_q) begin
            state_q <= Scan8;
          end
        end
        default: begin
          quad_q <= quad_q + 3'd1;
          if (quad_end) begin
            blk_q <= blk_q + 2'd1;
          end
          if (blk_end) begin
            blk_q <= '0;
            if ((state_q == Scan8) && do16) begin
              state_q <= Scan16;
            end else if ((state_q == Scan16) && do32) begin
              state_q <= Scan32;
            end else begin
              state_q <= ScanIdle;
            end
          end
        end
      endcase
    end
  end

  // ===========================================================================
  // Bin read and roll-up into the larger blocks
  // ===========================================================================

  hist16_t                  acc16_q        [Pairs16] [NumBins];
  hist32_t                  acc32_q        [NumBins];

  logic                     read_valid_q;
  dy_level_t                read_level_q;
  logic      [         1:0] read_blk_q;
  logic      [         2:0] read_quad_q;
  logic                     read_blk_end_q;
  logic                     read_ctu_end_q;
  logic      [         1:0] read_region_q;
  logic      [         1:0] read_row_q;
  logic                     read_fresh_q;
  entry_t    [StepBins-1:0] read_bins_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q   <= 1'b0;
      read_level_q   <= Level8;
      read_blk_q     <= '0;
      read_quad_q    <= '0;
      read_blk_end_q <= 1'b0;
      read_ctu_end_q <= 1'b0;
      read_region_q  <= '0;
      read_row_q     <= '0;
      read_fresh_q   <= 1'b0;
      read_bins_q    <= '0;
    end else begin
      read_valid_q   <= (state_q != ScanIdle) && !start_i;
      read_blk_q     <= blk_q;
      read_quad_q    <= quad_q;
      read_blk_end_q <= quad_end;
      read_ctu_end_q <= blk_end && (state_q == Scan32) && job_q.ctu_last;
      read_region_q  <= job_q.region;
      read_row_q     <= job_q.blk_row;
      case (state_q)
        Scan16: begin
          read_level_q <= Level16;
          read_fresh_q <= (blk_q == '0) && !job_q.blk_row[1];
        end
        Scan32: begin
          read_level_q <= Level32;
          read_fresh_q <= 1'b0;
        end
        default: begin
          read_level_q <= Level8;
          read_fresh_q <= !job_q.blk_row[0] && !blk_q[0];
        end
      endcase
      for (int i = 0; i < StepBins; i++) begin
        read_bins_q[i].mode <= dy_mode_t'(BinFirst) + dy_mode_t'({quad_q, 2'(i)});
        case (state_q)
          Scan16: read_bins_q[i].weight <= hist32_t'(acc16_q[blk_q[0]][{quad_q, 2'(i)}]);
          Scan32: read_bins_q[i].weight <= acc32_q[{quad_q, 2'(i)}];
          default:
          read_bins_q[i].weight <= hist32_t'(acc8_q[job_q.acc_buf][blk_q][{quad_q, 2'(i)}]);
        endcase
      end
    end
  end

  // Each 8x8 adds into its 16x16 and each 16x16 into the 32x32. The first
  // contribution overwrites what the previous block left.
  always_ff @(posedge clk_i) begin
    if (read_valid_q && (read_level_q == Level8)) begin
      for (int i = 0; i < StepBins; i++) begin
        hist16_t base;
        base = read_fresh_q ? '0 : acc16_q[read_blk_q[1]][{read_quad_q, 2'(i)}];
        acc16_q[read_blk_q[1]][{read_quad_q, 2'(i)}] <= base + hist16_t'(read_bins_q[i].weight);
      end
    end
    if (read_valid_q && (read_level_q == Level16)) begin
      for (int i = 0; i < StepBins; i++) begin
        hist32_t base;
        base = read_fresh_q ? '0 : acc32_q[{read_quad_q, 2'(i)}];
        acc32_q[{read_quad_q, 2'(i)}] <= base + read_bins_q[i].weight;
      end
    end
  end

  // ===========================================================================
  // Top two modes
  // ===========================================================================

  // Both pairs are ordered, and every mode of a is below every mode of b, so
  // equal weights keep the entry of a.
  function automatic entry_t [1:0] merge(entry_t [1:0] a, entry_t [1:0] b);
    entry_t [1:0] top;
    if (b[0].weight > a[0].weight) begin
      top[0] = b[0];
      top[1] = (a[0].weight >= b[1].weight) ? a[0] : b[1];
    end else begin
      top[0] = a[0];
      top[1] = (a[1].weight >= b[0].weight) ? a[1] : b[0];
    end
    return top;
  endfunction

  function automatic entry_t [1:0] order(entry_t low, entry_t high);
    entry_t [1:0] pair;
    if (high.weight > low.weight) begin
      pair[0] = high;
      pair[1] = low;
    end else begin
      pair[0] = low;
      pair[1] = high;
    end
    return pair;
  endfunction

  logic            quad_valid_q;
  dy_level_t       quad_level_q;
  logic      [1:0] quad_blk_q;
  logic            quad_first_q;
  logic            quad_last_q;
  logic            quad_ctu_end_q;
  logic      [1:0] quad_region_q;
  logic      [1:0] quad_row_q;
  entry_t    [1:0] quad_top_q;
  entry_t    [1:0] run_q;
  entry_t    [1:0] run_next;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      quad_valid_q   <= 1'b0;
      quad_level_q   <= Level8;
      quad_blk_q     <= '0;
      quad_first_q   <= 1'b0;
      quad_last_q    <= 1'b0;
      quad_ctu_end_q <= 1'b0;
      quad_region_q  <= '0;
      quad_row_q     <= '0;
      quad_top_q     <= '0;
    end else begin
      quad_valid_q <= read_valid_q && !start_i;
      quad_level_q <= read_level_q;
      quad_blk_q <= read_blk_q;
      quad_first_q <= (read_quad_q == '0);
      quad_last_q <= read_blk_end_q;
      quad_ctu_end_q <= read_ctu_end_q;
      quad_region_q <= read_region_q;
      quad_row_q <= read_row_q;
      quad_top_q <= merge(
          order(read_bins_q[0], read_bins_q[1]), order(read_bins_q[2], read_bins_q[3])
      );
    end
  end

  assign run_next = merge(quad_first_q ? '0 : run_q, quad_top_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q <= '0;
    end else if (quad_valid_q) begin
      run_q <= run_next;
    end
  end

  // ===========================================================================
  // Candidate store write
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_valid_o <= 1'b0;
      wr_level_o <= Level8;
      wr_x_o     <= '0;
      wr_y_o     <= '0;
      wr_modes_o <= '0;
      ctu_done_o <= 1'b0;
    end else begin
      wr_valid_o <= quad_valid_q && quad_last_q && !start_i;
      wr_level_o <= quad_level_q;
      ctu_done_o <= quad_valid_q && quad_ctu_end_q && !start_i;
      case (quad_level_q)
        Level16: begin
          wr_x_o <= {1'b0, quad_region_q[0], quad_blk_q[0]};
          wr_y_o <= {1'b0, quad_region_q[1], quad_row_q[1]};
        end
        Level32: begin
          wr_x_o <= {2'b00, quad_region_q[0]};
          wr_y_o <= {2'b00, quad_region_q[1]};
        end
        default: begin
          wr_x_o <= {quad_region_q[0], quad_blk_q};
          wr_y_o <= {quad_region_q[1], quad_row_q};
        end
      endcase
      wr_modes_o.valid[0] <= (run_next[0].weight != '0);
      wr_modes_o.valid[1] <= (run_next[1].weight != '0);
      wr_modes_o.mode[0]  <= run_next[0].mode;
      wr_modes_o.mode[1]  <= run_next[1].mode;
    end
  end

  // The 8x8 buffer is given back only when the whole job ends, which keeps
  // the job queue at two entries.
  assign scan_done_o     = job_pop;
  assign scan_done_buf_o = job_q.acc_buf;

`ifndef SYNTHESIS
  // ===========================================================================
  // Assertions
  // ===========================================================================

  a_no_third_job :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    job_push |-> !(pend_valid_q && job_valid_q && !job_pop));

  a_second_needs_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    wr_valid_o && wr_modes_o.valid[1] |-> wr_modes_o.valid[0]);

  a_modes_angular :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    wr_valid_o && wr_modes_o.valid[0] |-> (wr_modes_o.mode[0] >= 6'd2) && (wr_modes_o.mode[0] <= 6'd33));
`endif

endmodule
