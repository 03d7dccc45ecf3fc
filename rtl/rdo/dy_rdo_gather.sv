// =============================================================================
// dy_rdo_gather.sv : collects 4x4 blocks into a four-vector strip
// =============================================================================

module dy_rdo_gather
  import dy_pkg::*;
  import dy_rdo_pkg::*;
#(
    parameter  int unsigned MaxLog2n   = 5,
    parameter  bit          Transpose  = 1'b0,
    localparam int unsigned MaxN       = 1 << MaxLog2n,
    localparam int unsigned MaxBlocks  = MaxN / 4,
    localparam int unsigned IndexWidth = (MaxBlocks > 1) ? $clog2(MaxBlocks) : 1
) (
    input logic clk_i,

    input logic                                 valid_i,
    input logic [IndexWidth-1:0]                index_i,
    input logic [   BlkSize-1:0][CoefWidth-1:0] block_i,

    output logic [StripRows-1:0][MaxN-1:0][CoefWidth-1:0] strip_o
);

  // Block rows become strip vectors, or block columns when transposed
  logic [StripRows-1:0][MaxN-1:0][CoefWidth-1:0] gather_q;

  always_comb begin
    strip_o = gather_q;
    for (int vector = 0; vector < StripRows; vector++) begin
      for (int elem = 0; elem < MaxN; elem++) begin
        if (valid_i && index_i == IndexWidth'(elem / 4)) begin
          strip_o[vector][elem] = Transpose ? block_i[(elem%4)*4+vector] : block_i[vector*4+elem%4];
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      gather_q <= strip_o;
    end
  end

endmodule
