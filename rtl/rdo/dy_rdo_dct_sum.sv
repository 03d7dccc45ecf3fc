// =============================================================================
// dy_rdo_dct_sum.sv : signed adder tree with fixed term signs
// =============================================================================

module dy_rdo_dct_sum #(
    parameter  int unsigned             InWidth  = 23,
    parameter  int unsigned             Terms    = 2,
    parameter  logic        [Terms-1:0] Negate   = '0,
    parameter  int unsigned             Stages   = 1,
    localparam int unsigned             Levels   = (Terms > 1) ? $clog2(Terms) : 0,
    localparam int unsigned             OutWidth = InWidth + Levels
) (
    // A two-term tree with no stages adds combinationally and leaves the clock
    /* verilator lint_off UNUSEDSIGNAL */
    input logic clk_i,
    /* verilator lint_on UNUSEDSIGNAL */

    input  logic [   Terms-1:0][InWidth-1:0] term_i,
    output logic [OutWidth-1:0]              sum_o
);

  // Every level is registered unless Stages is one short, in which case the
  // root adds combinationally. Extra stages delay the terms.
  localparam bit CombRoot = (Stages + 1 == Levels);
  localparam int unsigned Delay = CombRoot ? 0 : Stages - Levels;
  localparam int unsigned NodeWidth = OutWidth + 1;

  // A node keeps the sign of its left child, so the root holds the sum itself
  // only when the first term is positive
  function automatic logic [Levels:0][Terms-1:0] node_signs();
    logic [Levels:0][Terms-1:0] signs;
    signs    = '0;
    signs[0] = Negate;
    for (int level = 0; level < Levels; level++) begin
      for (int index = 0; 2 * index < Terms; index++) begin
        signs[level+1][index] = signs[level][2*index];
      end
    end
    return signs;
  endfunction

  localparam logic [Levels:0][Terms-1:0] Signs = node_signs();

  // ===========================================================================
  // Term delay
  // ===========================================================================

  logic [Delay:0][Terms-1:0][NodeWidth-1:0] delayed;

  for (genvar term = 0; term < Terms; term++) begin : gen_extend
    assign delayed[0][term] = NodeWidth'($signed(term_i[term]));
  end

  for (genvar stage = 0; stage < Delay; stage++) begin : gen_delay
    logic [Terms-1:0][NodeWidth-1:0] delay_q;

    always_ff @(posedge clk_i) begin
      delay_q <= delayed[stage];
    end

    assign delayed[stage+1] = delay_q;
  end

  // ===========================================================================
  // Adder levels
  // ===========================================================================

  logic [Levels:0][Terms-1:0][NodeWidth-1:0] node;

  assign node[0] = delayed[Delay];

  for (genvar level = 0; level < Levels; level++) begin : gen_level
    localparam int unsigned Width = InWidth + level + 1;
    localparam int unsigned Count = (Terms + (1 << level) - 1) >> level;

    for (genvar index = 0; index < (Count + 1) / 2; index++) begin : gen_node
      logic signed [Width-1:0] result;

      if (2 * index + 1 == Count) begin : gen_pass
        assign result = Width'($signed(node[level][2*index]));
      end else if (Signs[level][2*index] != Signs[level][2*index+1]) begin : gen_sub
        assign result = Width'($signed(
            node[level][2*index]
        )) - Width'($signed(
            node[level][2*index+1]
        ));
      end else begin : gen_add
        assign result = Width'($signed(
            node[level][2*index]
        )) + Width'($signed(
            node[level][2*index+1]
        ));
      end

      if (CombRoot && level + 1 == Levels) begin : gen_comb
        assign node[level+1][index] = NodeWidth'(result);
      end else begin : gen_reg
        logic [NodeWidth-1:0] result_q;

        always_ff @(posedge clk_i) begin
          result_q <= NodeWidth'(result);
        end

        assign node[level+1][index] = result_q;
      end
    end

    for (genvar unused = (Count + 1) / 2; unused < Terms; unused++) begin : gen_pad
      assign node[level+1][unused] = '0;
    end
  end

  assign sum_o = OutWidth'(node[Levels][0]);

  if (Signs[0][0]) begin : gen_sign_check
    $error("dy_rdo_dct_sum: the first term must be positive");
  end
  if (!CombRoot && Stages < Levels) begin : gen_stage_check
    $error("dy_rdo_dct_sum: %0d stages cannot hold %0d levels", Stages, Levels);
  end

endmodule
