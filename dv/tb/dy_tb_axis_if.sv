// =============================================================================
// dy_tb_axis_if.sv : AXI4-Stream sink signals and clocking
// =============================================================================

interface dy_tb_axis_if (
    input logic clk,
    input logic rst_n
);

  import dy_pkg::*;

  logic [StreamWidth-1:0] tdata;
  logic                   tlast;
  logic [            1:0] tdest;
  logic                   tuser;
  logic                   tvalid;
  logic                   tready;

  clocking cb @(posedge clk);
    default input #1step output #1;
    input tdata, tlast, tdest, tuser, tvalid;
    output tready;
  endclocking

  // ===========================================================================
  // Protocol checks
  // ===========================================================================

`ifndef SYNTHESIS
  int unsigned failures = 0;

  assert property (@(posedge clk) !rst_n |-> !tvalid)
  else begin
    failures++;
    if (failures <= 10) $display("ERROR: %s", $sformatf("AXIS: TVALID high in reset"));
  end

  // A beat offered must stay until taken
  assert property (@(posedge clk) disable iff (!rst_n) tvalid && !tready |=> tvalid)
  else begin
    failures++;
    if (failures <= 10) $display("ERROR: %s", $sformatf("AXIS: TVALID withdrawn before TREADY"));
  end

  assert property (@(posedge clk) disable iff (!rst_n) tvalid && !tready |=> $stable(
      {tdata, tlast, tdest, tuser}
  ))
  else begin
    failures++;
    if (failures <= 10) $display("ERROR: %s", $sformatf("AXIS: beat changed before TREADY"));
  end

  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(tvalid))
  else begin
    failures++;
    if (failures <= 10) $display("ERROR: %s", $sformatf("AXIS: TVALID unknown"));
  end
`endif

endinterface
