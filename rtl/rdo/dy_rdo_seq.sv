// =============================================================================
// dy_rdo_seq.sv : strip and block issue sequencer of a stage
// =============================================================================

module dy_rdo_seq
  import dy_rdo_pkg::*;
#(
    parameter  int unsigned MaxLog2n   = 5,
    parameter  int unsigned GapScale   = 1,
    localparam int unsigned MaxBlocks  = (1 << MaxLog2n) / 4,
    localparam int unsigned IndexWidth = (MaxBlocks > 1) ? $clog2(MaxBlocks) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic      start_i,
    input  dy_log2n_t log2n_i,
    output logic      ready_o,

    output logic                       busy_o,
    output dy_log2n_t                  log2n_o,
    output logic      [IndexWidth-1:0] strip_o,
    output logic      [IndexWidth-1:0] block_o,
    output logic                       strip_last_o,
    output logic                       last_o
);

  typedef logic [IndexWidth-1:0] index_t;

  logic      busy_q;
  dy_log2n_t log2n_q;
  index_t    strip_q;
  index_t    block_q;
  index_t    block_last;
  logic      issue_last;

  assign block_last = index_t'((1 << (log2n_q - 2)) - 1);
  assign issue_last = busy_q && strip_q == block_last && block_q == block_last;

  // ===========================================================================
  // Gap after a larger TU
  // ===========================================================================

  // A smaller TU right after a larger one would load the transform before it
  // has drained its previous strip, so it waits out the difference in blocks,
  // scaled by GapScale.
  logic [IndexWidth+1:0] gap_needed;
  logic [IndexWidth+1:0] idle_q;
  logic                  gap_ok;

  always_comb begin
    int previous;
    int next;
    previous   = 1 << (log2n_q - 2);
    next       = 1 << (log2n_i - 2);
    gap_needed = (previous > next) ? (IndexWidth + 2)'(int'(GapScale) * (previous - next)) : '0;
    gap_ok     = busy_q ? (gap_needed == '0) : (int'(idle_q) + 1 >= int'(gap_needed));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      idle_q <= '1;
    end else if (busy_q) begin
      idle_q <= '0;
    end else if (idle_q != '1) begin
      idle_q <= idle_q + 1'b1;
    end
  end

  assign ready_o = (!busy_q || issue_last) && gap_ok;

  // ===========================================================================
  // Strip and block counters
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q  <= 1'b0;
      strip_q <= '0;
      block_q <= '0;
    end else if (start_i) begin
      busy_q  <= 1'b1;
      strip_q <= '0;
      block_q <= '0;
    end else if (busy_q) begin
      busy_q  <= !issue_last;
      block_q <= (block_q == block_last) ? '0 : block_q + 1'b1;
      if (block_q == block_last) begin
        strip_q <= strip_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      log2n_q <= log2n_i;
    end
  end

  assign busy_o       = busy_q;
  assign log2n_o      = log2n_q;
  assign strip_o      = strip_q;
  assign block_o      = block_q;
  assign strip_last_o = (block_q == block_last);
  assign last_o       = issue_last;

`ifndef SYNTHESIS
  a_start_when_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> ready_o);
`endif

endmodule
