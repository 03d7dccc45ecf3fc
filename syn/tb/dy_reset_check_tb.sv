// =============================================================================
// dy_reset_check_tb.sv : netlist leaves reset with known controls
// =============================================================================

`timescale 1ns / 1ps

module dy_reset_check_tb;

  localparam int ResetCycles = 8;
  localparam int CheckCycles = 32;

  logic clk_i;
  logic rst_ni;

  // Ports of the unit under test. Inputs start at X, the listed control
  // inputs are held low, and control is the concatenation of the checked
  // outputs.
  `include "dy_reset_check_ports.svh"

  initial begin
    clk_i = 1'b0;
    forever #1 clk_i = ~clk_i;
  end

  // ===========================================================================
  // Reset and check
  // ===========================================================================

  int failures = 0;

  initial begin
    rst_ni = 1'b0;
    repeat (ResetCycles) @(negedge clk_i);
    rst_ni = 1'b1;

    for (int cycle = 0; cycle < CheckCycles; cycle++) begin
      @(negedge clk_i);
      for (int index = 0; index < $bits(control); index++) begin
        if (control[index] !== 1'b0 && control[index] !== 1'b1) begin
          if (failures < 20) begin
            $display("reset check: cycle %0d after reset, %s is %b", cycle, control_name(index),
                     control[index]);
          end
          failures++;
        end
      end
    end

    if (failures == 0) begin
      $display("reset check: PASS, %0d control bits known for %0d cycles after reset",
               $bits(control), CheckCycles);
    end else begin
      $display("reset check: FAIL, %0d unknown control bit samples", failures);
    end
    $finish;
  end

endmodule
