// =============================================================================
// dy_tb_apb_if.sv : APB4 requester signals and clocking
// =============================================================================

interface dy_tb_apb_if (
    input logic clk,
    input logic rst_n
);

  import dy_pkg::*;

  logic [ApbAddrWidth-1:0] paddr;
  logic                    psel;
  logic                    penable;
  logic                    pwrite;
  logic [ApbDataWidth-1:0] pwdata;
  logic                    pready;
  logic [ApbDataWidth-1:0] prdata;
  logic                    pslverr;

  clocking cb @(posedge clk);
    default input #1step output #1;
    output paddr, psel, penable, pwrite, pwdata;
    input pready, prdata, pslverr;
  endclocking

  // ===========================================================================
  // Protocol checks
  // ===========================================================================

`ifndef SYNTHESIS
  int unsigned failures = 0;

  // PREADY is allowed only in the access phase
  assert property (@(posedge clk) disable iff (!rst_n) pready |-> psel && penable)
  else begin
    failures++;
    if (failures <= 10) $display("ERROR: %s", $sformatf("APB: PREADY outside an access phase"));
  end

  assert property (@(posedge clk) !rst_n |-> !pready)
  else begin
    failures++;
    if (failures <= 10) $display("ERROR: %s", $sformatf("APB: PREADY high in reset"));
  end
`endif

endinterface
