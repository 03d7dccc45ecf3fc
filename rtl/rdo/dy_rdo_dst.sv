// =============================================================================
// dy_rdo_dst.sv : 4-point DST of one vector in shift-and-add
// =============================================================================

module dy_rdo_dst
  import dy_rdo_pkg::*;
#(
    parameter  bit          Inverse  = 1'b0,
    parameter  int unsigned InWidth  = 16,
    parameter  int unsigned Latency  = 4,
    localparam int unsigned OutWidth = InWidth + 9
) (
    input logic clk_i,

    input logic [3:0][InWidth-1:0] x_i,

    output logic [3:0][OutWidth-1:0] y_o
);

  localparam int unsigned ProdWidth = InWidth + 7;

  // Weight of input sample in on output sample out
  function automatic int weight(input int out, input int in);
    return Inverse ? int'(DstMatrix[in][out]) : int'(DstMatrix[out][in]);
  endfunction

  function automatic logic [3:0][6:0] input_consts(input int in);
    logic [3:0][6:0] consts;
    for (int out = 0; out < 4; out++) begin
      consts[out] = 7'((weight(out, in) < 0) ? -weight(out, in) : weight(out, in));
    end
    return consts;
  endfunction

  function automatic logic [3:0] output_signs(input int out);
    logic [3:0] signs;
    for (int in = 0; in < 4; in++) begin
      signs[in] = (weight(out, in) < 0);
    end
    return signs;
  endfunction

  // ===========================================================================
  // Products and sums
  // ===========================================================================

  // The zero weight of the matrix gives a zero product, which synthesis drops
  logic [3:0][3:0][ProdWidth-1:0] product;

  for (genvar in = 0; in < 4; in++) begin : gen_mcm
    dy_rdo_dct_mcm #(
        .InWidth(InWidth),
        .Count  (4),
        .Consts (input_consts(in))
    ) u_mcm (
        .clk_i    (clk_i),
        .x_i      ($signed(x_i[in])),
        .product_o(product[in])
    );
  end

  for (genvar out = 0; out < 4; out++) begin : gen_out
    logic [3:0][ProdWidth-1:0] terms;

    for (genvar in = 0; in < 4; in++) begin : gen_term
      assign terms[in] = product[in][out];
    end

    dy_rdo_dct_sum #(
        .InWidth(ProdWidth),
        .Terms  (4),
        .Negate (output_signs(out)),
        .Stages (Latency - 2)
    ) u_sum (
        .clk_i (clk_i),
        .term_i(terms),
        .sum_o (y_o[out])
    );
  end

endmodule
