// =============================================================================
// dy_tb_axis_src_if.sv : AXI4-Stream source for the testbench self-test
// =============================================================================

interface dy_tb_axis_src_if (
    input logic clk
);

  import dy_pkg::*;

  logic [StreamWidth-1:0] tdata;
  logic                   tlast;
  logic [            1:0] tdest;
  logic                   tuser;
  logic                   tvalid = 1'b0;
  logic                   tready;

  clocking cb @(posedge clk);
    default input #1step output #1;
    output tdata, tlast, tdest, tuser, tvalid;
    input tready;
  endclocking

endinterface
