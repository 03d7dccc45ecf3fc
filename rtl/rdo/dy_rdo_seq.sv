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
  typedef logic [IndexWidth+1:0] gap_t;

  logic      busy_q;
  dy_log2n_t log2n_q;
  index_t    strip_q;
  index_t    block_q;
  index_t    block_last;
  logic      issue_last;

  assign block_last = index_t'((1 << (log2n_q - 2)) - 1);
  assign issue_last = busy_q && strip_q == block_last && block_q == block_last;

  // ===========================================================================
  // Strip and block counters
  // ===========================================================================

  logic      busy_d;
  dy_log2n_t log2n_d;
  index_t    strip_d;
  index_t    block_d;

  always_comb begin
    busy_d  = busy_q;
    log2n_d = log2n_q;
    strip_d = strip_q;
    block_d = block_q;
    if (start_i) begin
      busy_d  = 1'b1;
      log2n_d = log2n_i;
      strip_d = '0;
      block_d = '0;
    end else if (busy_q) begin
      busy_d  = !issue_last;
      block_d = (block_q == block_last) ? '0 : block_q + 1'b1;
      if (block_q == block_last) begin
        strip_d = strip_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q  <= 1'b0;
      log2n_q <= '0;
      strip_q <= '0;
      block_q <= '0;
    end else begin
      busy_q  <= busy_d;
      log2n_q <= log2n_d;
      strip_q <= strip_d;
      block_q <= block_d;
    end
  end

  // ===========================================================================
  // Gap after a larger TU
  // ===========================================================================

  // A smaller TU right after a larger one would load the transform before it
  // has drained its previous strip, so it waits out the difference in blocks,
  // scaled by GapScale.
  function automatic gap_t gap_of(input dy_log2n_t previous_log2n, input int next_log2n);
    int previous;
    int next;
    previous = 1 << (previous_log2n - 2);
    next     = 1 << (next_log2n - 2);
    return (previous > next) ? gap_t'(int'(GapScale) * (previous - next)) : '0;
  endfunction

  gap_t idle_q;
  gap_t idle_d;

  always_comb begin
    idle_d = idle_q;
    if (busy_q) begin
      idle_d = '0;
    end else if (idle_q != '1) begin
      idle_d = idle_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      idle_q <= '1;
    end else begin
      idle_q <= idle_d;
    end
  end

  // ===========================================================================
  // Readiness for each TU size
  // ===========================================================================

  // The gap rule is evaluated on the next state for every size and
  // registered, so that log2n_i only selects a flop on its way to ready_o.
  // Every size is ready out of reset, because the idle count starts full.
  index_t              block_last_d;
  logic                issue_last_d;
  logic   [MaxLog2n:2] size_ready_d;
  logic   [MaxLog2n:2] size_ready_q;
  logic                all_ready_q;

  assign block_last_d = index_t'((1 << (log2n_d - 2)) - 1);
  assign issue_last_d = busy_d && strip_d == block_last_d && block_d == block_last_d;

  always_comb begin
    for (int size = 2; size <= int'(MaxLog2n); size++) begin
      gap_t gap_needed;
      logic gap_ok;
      gap_needed         = gap_of(log2n_d, size);
      gap_ok             = busy_d ? (gap_needed == '0) : (int'(idle_d) + 1 >= int'(gap_needed));
      size_ready_d[size] = (!busy_d || issue_last_d) && gap_ok;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      size_ready_q <= '1;
      all_ready_q  <= 1'b1;
    end else begin
      size_ready_q <= size_ready_d;
      all_ready_q  <= &size_ready_d;
    end
  end

  // While every size is ready, ready_o does not depend on log2n_i, so an
  // idle stage reports ready even while its job port is still unknown. A
  // size outside the stage is ready only then.
  logic size_ready;

  always_comb begin
    size_ready = 1'b0;
    for (int size = 2; size <= int'(MaxLog2n); size++) begin
      if (int'(log2n_i) == size) begin
        size_ready = size_ready_q[size];
      end
    end
  end

  assign ready_o      = all_ready_q || size_ready;

  assign busy_o       = busy_q;
  assign log2n_o      = log2n_q;
  assign strip_o      = strip_q;
  assign block_o      = block_q;
  assign strip_last_o = (block_q == block_last);
  assign last_o       = issue_last;

`ifndef SYNTHESIS
  // Gap rule on the present state
  logic ready_now;

  always_comb begin
    gap_t gap_needed;
    gap_needed = gap_of(log2n_q, int'(log2n_i));
    ready_now = (!busy_q || issue_last) &&
                (busy_q ? (gap_needed == '0) : (int'(idle_q) + 1 >= int'(gap_needed)));
  end

  a_ready_registered :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   log2n_i >= 4'd2 && log2n_i <= 4'(MaxLog2n) |-> ready_o == ready_now);
  a_start_when_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> ready_o);
  a_ready_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   start_i |-> log2n_i >= 4'd2 && log2n_i <= 4'(MaxLog2n));
`endif

endmodule
