// =============================================================================
// dy_rdo_col.sv : column transforms, quantization and rate
// =============================================================================

module dy_rdo_col
  import dy_pkg::*;
  import dy_rdo_pkg::*;
#(
    parameter  dy_cfg_t     Cfg          = DyCfg10bit,
    parameter  int unsigned MaxLog2n     = 5,
    parameter  int unsigned T1Slots      = 2,
    parameter  int unsigned T2Slots      = 2,
    localparam int unsigned MaxN         = 1 << MaxLog2n,
    localparam int unsigned MaxBlocks    = MaxN / 4,
    localparam int unsigned HalfDepth    = MaxBlocks * MaxBlocks,
    localparam int unsigned T1SlotWidth  = $clog2(T1Slots),
    localparam int unsigned T2SlotWidth  = $clog2(T2Slots),
    localparam int unsigned T1AddrWidth  = $clog2(T1Slots * HalfDepth),
    localparam int unsigned BufAddrWidth = $clog2(T2Slots * HalfDepth)
) (
    input logic clk_i,
    input logic rst_ni,

    input dy_weights_t weights_i,

    input  logic                          start_i,
    output logic                          ready_o,
    input  dy_rdo_job_t                   job_i,
    input  logic        [T1SlotWidth-1:0] t1_half_i,
    input  logic        [T2SlotWidth-1:0] t2_half_i,

    output logic                                  t1_re_o,
    output logic [T1AddrWidth-1:0]                t1_raddr_o,
    input  logic [    BlkSize-1:0][CoefWidth-1:0] t1_rdata_i,
    output logic                                  t1_free_o,
    output logic [T1SlotWidth-1:0]                t1_free_half_o,

    output logic                                   coef_we_o,
    output logic [BufAddrWidth-1:0]                coef_waddr_o,
    output logic [     BlkSize-1:0][CoefWidth-1:0] coef_wdata_o,

    output logic                                   t2_we_o,
    output logic [BufAddrWidth-1:0]                t2_waddr_o,
    output logic [     BlkSize-1:0][CoefWidth-1:0] t2_wdata_o,
    output logic                                   t2_done_o,
    output logic [ T2SlotWidth-1:0]                t2_done_half_o,

    output logic                           rate_valid_o,
    output logic         [T2SlotWidth-1:0] rate_half_o,
    output dy_rdo_rate_t                   rate_o
);

  localparam int unsigned IndexWidth = (MaxBlocks > 1) ? $clog2(MaxBlocks) : 1;

  typedef logic [IndexWidth-1:0] index_t;
  typedef logic [BlkSize-1:0][CoefWidth-1:0] block_t;

  typedef struct packed {
    logic                   valid;
    index_t                 strip;
    index_t                 block;
    logic                   strip_last;
    logic                   tu_first;
    logic                   tu_last;
    dy_log2n_t              log2n;
    logic [T1SlotWidth-1:0] t1_half;
    logic [T2SlotWidth-1:0] t2_half;
  } issue_t;

  typedef struct packed {
    index_t                 strip;
    logic                   tu_first;
    logic                   tu_last;
    dy_log2n_t              log2n;
    logic [T2SlotWidth-1:0] half;
  } col_meta_t;

  typedef struct packed {
    index_t                 strip;
    index_t                 block;
    logic                   block_last;
    logic                   tu_first;
    logic                   tu_last;
    dy_log2n_t              log2n;
    logic [T2SlotWidth-1:0] half;
  } quant_meta_t;

  // Transposed engine output back to block raster order
  function automatic block_t untranspose(input block_t data);
    block_t result;
    for (int row = 0; row < 4; row++) begin
      for (int col = 0; col < 4; col++) begin
        result[row*4+col] = data[col*4+row];
      end
    end
    return result;
  endfunction

  // ===========================================================================
  // Job per output half
  // ===========================================================================

  dy_rdo_job_t job_q[T2Slots];

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      job_q[t2_half_i] <= job_i;
    end
  end

  // ===========================================================================
  // First transpose buffer reads, column strips
  // ===========================================================================

  logic                        busy;
  logic      [T1SlotWidth-1:0] t1_half_q;
  logic      [T2SlotWidth-1:0] t2_half_q;
  dy_log2n_t                   tu_log2n;
  index_t                      strip_index;
  index_t                      block_index;
  logic                        strip_last;
  logic                        issue_last;
  issue_t                      issue_q;

  // The inverse transform loads a full strip later than the forward one, so a
  // smaller TU after a larger one waits twice the size difference.
  dy_rdo_seq #(
      .MaxLog2n(MaxLog2n),
      .GapScale(2)
  ) u_seq (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .start_i     (start_i),
      .log2n_i     (job_i.log2n),
      .ready_o     (ready_o),
      .busy_o      (busy),
      .log2n_o     (tu_log2n),
      .strip_o     (strip_index),
      .block_o     (block_index),
      .strip_last_o(strip_last),
      .last_o      (issue_last)
  );

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      t1_half_q <= t1_half_i;
      t2_half_q <= t2_half_i;
    end
  end

  assign t1_re_o = busy;
  assign t1_raddr_o = T1AddrWidth'(int'(t1_half_q) * HalfDepth + int'(block_index) * MaxBlocks +
                                 int'(strip_index));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_q <= '0;
    end else begin
      issue_q <= '{
          valid: busy,
          strip: strip_index,
          block: block_index,
          strip_last: strip_last,
          tu_first: (strip_index == '0 && block_index == '0),
          tu_last: issue_last,
          log2n: tu_log2n,
          t1_half: t1_half_q,
          t2_half: t2_half_q
      };
    end
  end

  assign t1_free_o      = issue_q.valid && issue_q.tu_last;
  assign t1_free_half_o = issue_q.t1_half;

  // ===========================================================================
  // Forward column transform
  // ===========================================================================

  logic      [StripRows-1:0][MaxN-1:0][CoefWidth-1:0] fwd_strip;
  logic                                               fwd_valid;
  index_t                                             fwd_index;
  logic                                               fwd_last;
  block_t                                             fwd_data;
  col_meta_t                                          fwd_meta;

  dy_rdo_gather #(
      .MaxLog2n (MaxLog2n),
      .Transpose(1'b1)
  ) u_fwd_gather (
      .clk_i  (clk_i),
      .valid_i(issue_q.valid),
      .index_i(issue_q.block),
      .block_i(t1_rdata_i),
      .strip_o(fwd_strip)
  );

  dy_rdo_xform #(
      .MaxLog2n (MaxLog2n),
      .Inverse  (1'b0),
      .RasterOut(1'b0),
      .OutWidth (CoefWidth),
      .meta_t   (col_meta_t)
  ) u_fwd (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .load_i(issue_q.valid && issue_q.strip_last),
      .strip_i(fwd_strip),
      .log2n_i(issue_q.log2n),
      .shift_i(dy_shift_t'(issue_q.log2n) + dy_shift_t'(6)),
      .clip_i(1'b1),
      .meta_i(
      '{
          strip: issue_q.strip,
          tu_first: issue_q.tu_first || issue_q.strip == '0,
          tu_last: issue_q.tu_last,
          log2n: issue_q.log2n,
          half: issue_q.t2_half
      }
      ),
      .valid_o(fwd_valid),
      .index_o(fwd_index),
      .last_o(fwd_last),
      .data_o(fwd_data),
      .meta_o(fwd_meta)
  );

  // ===========================================================================
  // Quantization, coefficient store and rate
  // ===========================================================================

  quant_meta_t quant_in;
  logic        level_valid;
  block_t      level;
  logic        dequant_valid;
  block_t      dequant;
  // One meta type serves both quantizer outputs, each reads its own fields
  /* verilator lint_off UNUSEDSIGNAL */
  quant_meta_t level_meta;
  quant_meta_t dequant_meta;
  /* verilator lint_on UNUSEDSIGNAL */

  assign quant_in = '{
          strip: fwd_meta.strip,
          block: fwd_index,
          block_last: fwd_last,
          tu_first: fwd_meta.tu_first && fwd_meta.strip == '0 && fwd_index == '0,
          tu_last: fwd_meta.tu_last && fwd_last,
          log2n: fwd_meta.log2n,
          half: fwd_meta.half
      };

  dy_rdo_quant #(
      .Cfg   (Cfg),
      .meta_t(quant_meta_t)
  ) u_quant (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .valid_i        (fwd_valid),
      .coef_i         (untranspose(fwd_data)),
      .log2n_i        (fwd_meta.log2n),
      .qp_i           (job_q[fwd_meta.half].req.qp_prime),
      .meta_i         (quant_in),
      .level_valid_o  (level_valid),
      .level_o        (level),
      .level_meta_o   (level_meta),
      .dequant_valid_o(dequant_valid),
      .dequant_o      (dequant),
      .dequant_meta_o (dequant_meta)
  );

  assign coef_we_o = level_valid;
  assign coef_waddr_o = BufAddrWidth'(int'(level_meta.half) * HalfDepth +
                                   int'(level_meta.block) * MaxBlocks + int'(level_meta.strip));
  assign coef_wdata_o = level;

  dy_bits_t   [T2Slots-1:0] mode_bits;
  dy_lambda_t [T2Slots-1:0] lambda;

  for (genvar slot = 0; slot < T2Slots; slot++) begin : gen_slot_terms
    assign mode_bits[slot] = job_q[slot].req.mode_bits;
    assign lambda[slot]    = job_q[slot].req.lambda;
  end

  dy_rdo_rate #(
      .Slots(T2Slots)
  ) u_rate (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .weights_i  (weights_i),
      .valid_i    (level_valid),
      .first_i    (level_meta.tu_first),
      .last_i     (level_meta.tu_last),
      .level_i    (level),
      .xs_i       (3'(level_meta.strip)),
      .ys_i       (3'(level_meta.block)),
      .log2n_i    (level_meta.log2n),
      .scan_idx_i (job_q[level_meta.half].scan_idx),
      .half_i     (level_meta.half),
      .mode_bits_i(mode_bits),
      .lambda_i   (lambda),
      .valid_o    (rate_valid_o),
      .half_o     (rate_half_o),
      .rate_o     (rate_o)
  );

  // ===========================================================================
  // Inverse column transform into the second transpose buffer
  // ===========================================================================

  logic      [StripRows-1:0][MaxN-1:0][CoefWidth-1:0] inv_strip;
  logic                                               inv_valid;
  index_t                                             inv_index;
  logic                                               inv_last;
  block_t                                             inv_data;
  /* verilator lint_off UNUSEDSIGNAL */
  col_meta_t                                          inv_meta;
  /* verilator lint_on UNUSEDSIGNAL */

  dy_rdo_gather #(
      .MaxLog2n (MaxLog2n),
      .Transpose(1'b1)
  ) u_inv_gather (
      .clk_i  (clk_i),
      .valid_i(dequant_valid),
      .index_i(dequant_meta.block),
      .block_i(dequant),
      .strip_o(inv_strip)
  );

  dy_rdo_xform #(
      .MaxLog2n (MaxLog2n),
      .Inverse  (1'b1),
      .RasterOut(1'b0),
      .OutWidth (CoefWidth),
      .meta_t   (col_meta_t)
  ) u_inv (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .load_i(dequant_valid && dequant_meta.block_last),
      .strip_i(inv_strip),
      .log2n_i(dequant_meta.log2n),
      .shift_i(dy_shift_t'(7)),
      .clip_i(1'b1),
      .meta_i(
      '{
          strip: dequant_meta.strip,
          tu_first: 1'b0,
          tu_last: dequant_meta.tu_last,
          log2n: dequant_meta.log2n,
          half: dequant_meta.half
      }
      ),
      .valid_o(inv_valid),
      .index_o(inv_index),
      .last_o(inv_last),
      .data_o(inv_data),
      .meta_o(inv_meta)
  );

  assign t2_we_o = inv_valid;
  assign t2_waddr_o     = BufAddrWidth'(int'(inv_meta.half) * HalfDepth +
                                     int'(inv_index) * MaxBlocks + int'(inv_meta.strip));
  assign t2_wdata_o = untranspose(inv_data);
  assign t2_done_o = inv_valid && inv_last && inv_meta.tu_last;
  assign t2_done_half_o = inv_meta.half;

`ifndef SYNTHESIS
  // Rate of each half seen ahead of its last inverse column beat
  logic [T2Slots-1:0] rate_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rate_seen_q <= '0;
    end else begin
      if (rate_valid_o) begin
        rate_seen_q[rate_half_o] <= 1'b1;
      end
      if (t2_done_o) begin
        rate_seen_q[t2_done_half_o] <= 1'b0;
      end
    end
  end

  a_start_when_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> ready_o);

  a_rate_before_done :
  assert property (@(posedge clk_i) disable iff (!rst_ni) t2_done_o |-> rate_seen_q[t2_done_half_o]);
`endif

endmodule
