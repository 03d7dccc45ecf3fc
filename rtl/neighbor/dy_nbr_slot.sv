// =============================================================================
// dy_nbr_slot.sv : captured reference line of one span
// =============================================================================

module dy_nbr_slot
  import dy_pkg::*;
#(
    parameter int unsigned Span = 64  // 2N
) (
    input logic clk_i,

    input logic                  we_i,
    input dy_sample_t [Span-1:0] left_i,
    input dy_sample_t            corner_i,
    input dy_sample_t [Span-1:0] top_i,

    output dy_ref_line_t line_o
);

  dy_sample_t [Span-1:0] left_q;
  dy_sample_t            corner_q;
  dy_sample_t [Span-1:0] top_q;

  // Sample storage, valid once captured
  always_ff @(posedge clk_i) begin
    if (we_i) begin
      left_q   <= left_i;
      corner_q <= corner_i;
      top_q    <= top_i;
    end
  end

  // Entries past 2N read as zero
  always_comb begin
    line_o        = '0;
    line_o.corner = corner_q;
    for (int i = 0; i < Span; i++) begin
      line_o.left[i] = left_q[i];
      line_o.top[i]  = top_q[i];
    end
  end

endmodule
