// =============================================================================
// dy_ram_1r1w.sv : one-read one-write RAM wrapper
// =============================================================================

module dy_ram_1r1w #(
  parameter int unsigned Depth     = 64,
  parameter int unsigned Width     = 64,
  localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1
) (
  input  logic                 clk_i,

  input  logic                 we_i,
  input  logic [AddrWidth-1:0] waddr_i,
  input  logic [Width-1:0]     wdata_i,

  input  logic                 re_i,
  input  logic [AddrWidth-1:0] raddr_i,
  output logic [Width-1:0]     rdata_o
);

  // Behavioural model, read data one cycle after re_i. A read of the address
  // written in the same cycle returns the old word, as the macro does.
  logic [Width-1:0] mem_q [Depth];

  always_ff @(posedge clk_i) begin
    if (we_i) begin
      mem_q[waddr_i] <= wdata_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (re_i) begin
      rdata_o <= mem_q[raddr_i];
    end
  end

`ifndef SYNTHESIS
  a_waddr_range : assert property (@(posedge clk_i) we_i |-> (32'(waddr_i) < Depth));
  a_raddr_range : assert property (@(posedge clk_i) re_i |-> (32'(raddr_i) < Depth));
`endif

endmodule
