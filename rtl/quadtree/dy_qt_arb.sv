// =============================================================================
// dy_qt_arb.sv : round-robin merge of per-tile valid/ready channels
// =============================================================================

module dy_qt_arb #(
    parameter  type         data_t   = logic,
    parameter  int unsigned NumIn    = 4,
    localparam int unsigned IdxWidth = $clog2(NumIn)
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic  [NumIn-1:0] in_valid_i,
    output logic  [NumIn-1:0] in_ready_o,
    input  data_t [NumIn-1:0] in_data_i,

    output logic  out_valid_o,
    input  logic  out_ready_i,
    output data_t out_data_o
);

  logic [IdxWidth-1:0] ptr_q;
  logic [IdxWidth-1:0] sel;
  logic [IdxWidth-1:0] sel_q;
  logic                hold_q;

  // A waiting transfer keeps its input until it is accepted
  always_comb begin
    logic                found;
    logic [IdxWidth-1:0] idx;
    found = 1'b0;
    sel   = ptr_q;
    for (int k = 0; k < NumIn; k++) begin
      idx = ptr_q + IdxWidth'(k);
      if (!found && in_valid_i[idx]) begin
        found = 1'b1;
        sel   = idx;
      end
    end
    if (hold_q) begin
      sel = sel_q;
    end
  end

  assign out_valid_o = in_valid_i[sel];
  assign out_data_o  = in_data_i[sel];

  always_comb begin
    in_ready_o      = '0;
    in_ready_o[sel] = out_ready_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ptr_q  <= '0;
      sel_q  <= '0;
      hold_q <= 1'b0;
    end else begin
      hold_q <= out_valid_o && !out_ready_i;
      sel_q  <= sel;
      if (out_valid_o && out_ready_i) begin
        ptr_q <= sel + IdxWidth'(1);
      end
    end
  end

`ifndef SYNTHESIS
  a_out_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_valid_o && !out_ready_i |=> out_valid_o && $stable(
      out_data_o
  ));
`endif

endmodule
