// =============================================================================
// dy_cell_shift_tb.sv : cell shift registers against RTL in Verilator
// =============================================================================

`timescale 1ns / 1ps

module dy_cell_shift_tb;

  localparam int Stages = 6;
  localparam int Cycles = 200;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic d = 1'b0;

  // ===========================================================================
  // Cell chains
  // ===========================================================================

  // Each stage's D is the previous stage's output on a plain wire, and the
  // instances are declared out of order, so a simulator that updates a flop
  // before the next one samples it shows the value moving several stages
  wire [Stages-1:0] plain_q;
  wire [Stages-1:0] reset_qn;

  DFFHQx4_ASAP7_75t_R u_plain3 (
      .Q  (plain_q[3]),
      .D  (plain_q[2]),
      .CLK(clk)
  );
  DFFHQx4_ASAP7_75t_R u_plain0 (
      .Q  (plain_q[0]),
      .D  (d),
      .CLK(clk)
  );
  DFFHQx4_ASAP7_75t_R u_plain1 (
      .Q  (plain_q[1]),
      .D  (plain_q[0]),
      .CLK(clk)
  );
  DFFHQx4_ASAP7_75t_R u_plain2 (
      .Q  (plain_q[2]),
      .D  (plain_q[1]),
      .CLK(clk)
  );
  DFFHQx4_ASAP7_75t_R u_plain5 (
      .Q  (plain_q[5]),
      .D  (plain_q[4]),
      .CLK(clk)
  );
  DFFHQx4_ASAP7_75t_R u_plain4 (
      .Q  (plain_q[4]),
      .D  (plain_q[3]),
      .CLK(clk)
  );

  // Reset flops hold the inverted value, so each stage inverts its input
  for (genvar i = Stages - 1; i >= 0; i--) begin : g_reset
    DFFASRHQNx1_ASAP7_75t_R u_flop (
        .QN    (reset_qn[i]),
        .D     ((i == 0) ? d : ~reset_qn[(i == 0) ? 0 : i-1]),
        .RESETN(rst_n),
        .SETN  (1'b1),
        .CLK   (clk)
    );
  end

  // ===========================================================================
  // Reference and comparison
  // ===========================================================================

  logic [Stages-1:0] shift_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shift_q <= '0;
    end else begin
      shift_q <= {shift_q[Stages-2:0], d};
    end
  end

  int unsigned failures = 0;

  initial begin
    #12 rst_n = 1'b1;
    for (int cycle = 0; cycle < Cycles; cycle++) begin
      #5 clk = 1'b1;
      #1;
      if (cycle > Stages && (plain_q !== shift_q || ~reset_qn !== shift_q)) begin
        if (failures < 10) begin
          $display("cell shift: cycle %0d, reference %b, plain flops %b, reset flops %b", cycle,
                   shift_q, plain_q, ~reset_qn);
        end
        failures++;
      end
      #4 clk = 1'b0;
      d = 1'($urandom);
    end
    if (failures == 0) $display("cell shift: PASS, %0d cycles", Cycles);
    else $display("cell shift: FAIL, %0d of %0d cycles differ", failures, Cycles);
    $finish;
  end

endmodule
