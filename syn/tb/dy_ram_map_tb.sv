// =============================================================================
// dy_ram_map_tb.sv : RAM wrapper check over every instantiated shape
// =============================================================================

module dy_ram_map_tb;

  localparam int WatchdogCycles = 40000;

  logic clk = 1'b0;

  always #1 clk = ~clk;

  // Checker instances, one per wrapper shape of the design
  `include "dy_ram_map_list.svh"

  // Result
  initial begin
    int total_errors;
    int all_done;

    for (int cycle = 0; cycle < WatchdogCycles; cycle++) begin
      @(posedge clk);
      all_done = 1;
      for (int index = 0; index < NumChecks; index++) begin
        all_done &= int'(done[index]);
      end
      if (all_done != 0) begin
        break;
      end
    end

    total_errors = 0;
    for (int index = 0; index < NumChecks; index++) begin
      if (!done[index]) begin
        $error("check %0d did not finish within %0d cycles", index, WatchdogCycles);
        total_errors++;
      end
      if (reads[index] == 0) begin
        $error("check %0d performed no read", index);
        total_errors++;
      end
      total_errors += errors[index];
    end

    if (total_errors != 0) begin
      $fatal(1, "dy_ram_map_tb: %0d errors over %0d shapes", total_errors, NumChecks);
    end
    $display("dy_ram_map_tb: PASS, %0d shapes", NumChecks);
    $finish;
  end

endmodule
