// =============================================================================
// dy_tb_ctrl_if.sv : reset control and interrupt lines
// =============================================================================

interface dy_tb_ctrl_if (
    input logic clk
);

  logic rst_n = 1'b0;
  logic irq_done;
  logic irq_error;

  clocking cb @(posedge clk);
    default input #1step output #1;
    output rst_n;
    input irq_done, irq_error;
  endclocking

endinterface
