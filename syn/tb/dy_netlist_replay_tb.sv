// =============================================================================
// dy_netlist_replay_tb.sv : netlist replayed against recorded RTL outputs
// =============================================================================

`timescale 1ns / 1ps

module dy_netlist_replay_tb;

  localparam int ClockHalfPeriod = 5;

  logic clk_i;
  logic rst_ni;

  // Netlist ports, the input and expected output vectors of one trace line,
  // and compare_outputs, from syn/netlist_wrap.py
  `include "dy_netlist_replay_ports.svh"

  initial begin
    clk_i = 1'b0;
    forever #(ClockHalfPeriod) clk_i = ~clk_i;
  end

  // ===========================================================================
  // Replay
  // ===========================================================================

  // Each trace line holds the inputs and RTL outputs sampled at one falling
  // edge. The inputs are applied at the same edge of the replay, and the
  // outputs are compared 1 ns later, before the next rising edge.
  int unsigned cycle = 0;
  int unsigned shown = 0;
  int unsigned limit = 0;
  int          trace_file;
  int          fields;
  string       trace_name;
  string       line;

  initial begin
    in_vector = '0;
    if (!$value$plusargs("trace=%s", trace_name)) $fatal(1, "replay: no +trace=FILE given");
    void'($value$plusargs("cycles=%d", limit));
    trace_file = $fopen(trace_name, "r");
    if (trace_file == 0) $fatal(1, "replay: cannot open %s", trace_name);

    while (!$feof(trace_file) && (limit == 0 || cycle < limit)) begin
      @(negedge clk_i);
      if ($fgets(line, trace_file) == 0) break;

      // A run stopped at its time limit leaves a last line without its end
      if (line.len() == 0 || line[line.len()-1] != "\n") begin
        $display("replay: last trace line is incomplete and is skipped");
        break;
      end
      fields = $sscanf(line, "%h %h", in_vector, expected);
      if (fields != 2) $fatal(1, "replay: cannot parse trace line %0d", cycle);
      #1;
      if (rst_ni === 1'b1) compare_outputs(cycle, shown);
      cycle++;
    end

    report();
    $finish;
  end

  task automatic report();
    int unsigned differs = 0;
    for (int index = 0; index < NumOutputs; index++) begin
      if (port_differs[index] != 0 || port_unknown[index] != 0) begin
        $display("replay: %s differs in %0d cycles and is unknown in %0d from cycle %0d",
                 port_name(index), port_differs[index], port_unknown[index], port_first[index]);
      end
      differs += port_differs[index];
    end
    if (cycle == 0) begin
      $display("replay: FAIL, no trace line read");
    end else if (differs == 0) begin
      $display("replay: PASS, %0d cycles, no known output bit differs", cycle);
    end else begin
      $display("replay: FAIL, %0d port-cycles differ in %0d cycles", differs, cycle);
    end
  endtask

endmodule
