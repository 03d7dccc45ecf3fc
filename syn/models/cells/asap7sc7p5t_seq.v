// =============================================================================
// asap7sc7p5t_seq.v : ASAP7 sequential cells with non-blocking updates
// =============================================================================

// The table primitives of the platform's sequential models run as blocking
// updates in one process per clock under Verilator 5.052, so a flop whose D
// is another flop's output can capture that flop's new value at the same
// edge. These models give the same functions with non-blocking updates and
// replace the platform's file in Verilator builds only. The Icarus checks
// keep the platform's models, which carry the X semantics.

module DFFHQNx1_ASAP7_75t_R (
    output logic QN,
    input  logic D,
    input  logic CLK
);

  always_ff @(posedge CLK) QN <= ~D;

endmodule

module DFFHQNx2_ASAP7_75t_R (
    output logic QN,
    input  logic D,
    input  logic CLK
);

  always_ff @(posedge CLK) QN <= ~D;

endmodule

module DFFHQNx3_ASAP7_75t_R (
    output logic QN,
    input  logic D,
    input  logic CLK
);

  always_ff @(posedge CLK) QN <= ~D;

endmodule

module DFFHQx4_ASAP7_75t_R (
    output logic Q,
    input  logic D,
    input  logic CLK
);

  always_ff @(posedge CLK) Q <= D;

endmodule

module DFFLQNx1_ASAP7_75t_R (
    output logic QN,
    input  logic D,
    input  logic CLK
);

  always_ff @(negedge CLK) QN <= ~D;

endmodule

module DFFLQNx2_ASAP7_75t_R (
    output logic QN,
    input  logic D,
    input  logic CLK
);

  always_ff @(negedge CLK) QN <= ~D;

endmodule

module DFFLQNx3_ASAP7_75t_R (
    output logic QN,
    input  logic D,
    input  logic CLK
);

  always_ff @(negedge CLK) QN <= ~D;

endmodule

module DFFLQx4_ASAP7_75t_R (
    output logic Q,
    input  logic D,
    input  logic CLK
);

  always_ff @(negedge CLK) Q <= D;

endmodule

// SETN wins when both are low. Releasing one of the two while the other
// stays low is not modelled, because the netlists tie SETN high.
module DFFASRHQNx1_ASAP7_75t_R (
    output logic QN,
    input  logic D,
    input  logic RESETN,
    input  logic SETN,
    input  logic CLK
);

  always_ff @(posedge CLK or negedge RESETN or negedge SETN) begin
    if (!SETN) begin
      QN <= 1'b0;
    end else if (!RESETN) begin
      QN <= 1'b1;
    end else begin
      QN <= ~D;
    end
  end

endmodule

module DHLx1_ASAP7_75t_R (
    output logic Q,
    input  logic D,
    input  logic CLK
);

  always_latch if (CLK) Q <= D;

endmodule

module DHLx2_ASAP7_75t_R (
    output logic Q,
    input  logic D,
    input  logic CLK
);

  always_latch if (CLK) Q <= D;

endmodule

module DHLx3_ASAP7_75t_R (
    output logic Q,
    input  logic D,
    input  logic CLK
);

  always_latch if (CLK) Q <= D;

endmodule

module DLLx1_ASAP7_75t_R (
    output logic Q,
    input  logic D,
    input  logic CLK
);

  always_latch if (!CLK) Q <= D;

endmodule

module DLLx2_ASAP7_75t_R (
    output logic Q,
    input  logic D,
    input  logic CLK
);

  always_latch if (!CLK) Q <= D;

endmodule

module DLLx3_ASAP7_75t_R (
    output logic Q,
    input  logic D,
    input  logic CLK
);

  always_latch if (!CLK) Q <= D;

endmodule

module ICGx1_ASAP7_75t_R (
    output logic GCLK,
    input  logic ENA,
    input  logic SE,
    input  logic CLK
);

  logic enable_q;

  always_latch if (!CLK) enable_q <= ENA | SE;

  assign GCLK = CLK & enable_q;

endmodule

module ICGx2_ASAP7_75t_R (
    output logic GCLK,
    input  logic ENA,
    input  logic SE,
    input  logic CLK
);

  logic enable_q;

  always_latch if (!CLK) enable_q <= ENA | SE;

  assign GCLK = CLK & enable_q;

endmodule

module ICGx2p67DC_ASAP7_75t_R (
    output logic GCLK,
    input  logic ENA,
    input  logic SE,
    input  logic CLK
);

  logic enable_q;

  always_latch if (!CLK) enable_q <= ENA | SE;

  assign GCLK = CLK & enable_q;

endmodule

module ICGx3_ASAP7_75t_R (
    output logic GCLK,
    input  logic ENA,
    input  logic SE,
    input  logic CLK
);

  logic enable_q;

  always_latch if (!CLK) enable_q <= ENA | SE;

  assign GCLK = CLK & enable_q;

endmodule

module ICGx4DC_ASAP7_75t_R (
    output logic GCLK,
    input  logic ENA,
    input  logic SE,
    input  logic CLK
);

  logic enable_q;

  always_latch if (!CLK) enable_q <= ENA | SE;

  assign GCLK = CLK & enable_q;

endmodule

module ICGx4_ASAP7_75t_R (
    output logic GCLK,
    input  logic ENA,
    input  logic SE,
    input  logic CLK
);

  logic enable_q;

  always_latch if (!CLK) enable_q <= ENA | SE;

  assign GCLK = CLK & enable_q;

endmodule

module ICGx5_ASAP7_75t_R (
    output logic GCLK,
    input  logic ENA,
    input  logic SE,
    input  logic CLK
);

  logic enable_q;

  always_latch if (!CLK) enable_q <= ENA | SE;

  assign GCLK = CLK & enable_q;

endmodule

module ICGx5p33DC_ASAP7_75t_R (
    output logic GCLK,
    input  logic ENA,
    input  logic SE,
    input  logic CLK
);

  logic enable_q;

  always_latch if (!CLK) enable_q <= ENA | SE;

  assign GCLK = CLK & enable_q;

endmodule

module ICGx6p67DC_ASAP7_75t_R (
    output logic GCLK,
    input  logic ENA,
    input  logic SE,
    input  logic CLK
);

  logic enable_q;

  always_latch if (!CLK) enable_q <= ENA | SE;

  assign GCLK = CLK & enable_q;

endmodule

module ICGx8DC_ASAP7_75t_R (
    output logic GCLK,
    input  logic ENA,
    input  logic SE,
    input  logic CLK
);

  logic enable_q;

  always_latch if (!CLK) enable_q <= ENA | SE;

  assign GCLK = CLK & enable_q;

endmodule

module SDFHx1_ASAP7_75t_R (
    output logic QN,
    input  logic D,
    input  logic SE,
    input  logic SI,
    input  logic CLK
);

  always_ff @(posedge CLK) QN <= ~(SE ? SI : D);

endmodule

module SDFHx2_ASAP7_75t_R (
    output logic QN,
    input  logic D,
    input  logic SE,
    input  logic SI,
    input  logic CLK
);

  always_ff @(posedge CLK) QN <= ~(SE ? SI : D);

endmodule

module SDFHx3_ASAP7_75t_R (
    output logic QN,
    input  logic D,
    input  logic SE,
    input  logic SI,
    input  logic CLK
);

  always_ff @(posedge CLK) QN <= ~(SE ? SI : D);

endmodule

module SDFHx4_ASAP7_75t_R (
    output logic QN,
    input  logic D,
    input  logic SE,
    input  logic SI,
    input  logic CLK
);

  always_ff @(posedge CLK) QN <= ~(SE ? SI : D);

endmodule

module SDFLx1_ASAP7_75t_R (
    output logic QN,
    input  logic D,
    input  logic SE,
    input  logic SI,
    input  logic CLK
);

  always_ff @(negedge CLK) QN <= ~(SE ? SI : D);

endmodule

module SDFLx2_ASAP7_75t_R (
    output logic QN,
    input  logic D,
    input  logic SE,
    input  logic SI,
    input  logic CLK
);

  always_ff @(negedge CLK) QN <= ~(SE ? SI : D);

endmodule

module SDFLx3_ASAP7_75t_R (
    output logic QN,
    input  logic D,
    input  logic SE,
    input  logic SI,
    input  logic CLK
);

  always_ff @(negedge CLK) QN <= ~(SE ? SI : D);

endmodule

module SDFLx4_ASAP7_75t_R (
    output logic QN,
    input  logic D,
    input  logic SE,
    input  logic SI,
    input  logic CLK
);

  always_ff @(negedge CLK) QN <= ~(SE ? SI : D);

endmodule
