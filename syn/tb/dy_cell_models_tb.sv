// =============================================================================
// dy_cell_models_tb.sv : ASAP7 sequential models against the platform's
// =============================================================================

`timescale 1ns / 1ps

module dy_cell_models_tb;

  localparam int Cycles = 4000;

  logic clk;
  logic d;
  logic se;
  logic si;
  logic ena;
  logic resetn;
  logic setn;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // ===========================================================================
  // Cells
  // ===========================================================================

  // Each cell of the platform (u_pdk) beside its model of syn/models/cells,
  // renamed with the prefix nba_ for this build (u_nba)
  `define DY_CELL2(cell, out)                                              \
    wire pdk_``cell, nba_``cell;                                           \
    cell u_pdk_``cell (.out(pdk_``cell), .D(d), .CLK(clk));                \
    nba_``cell u_nba_``cell (.out(nba_``cell), .D(d), .CLK(clk));

  `define DY_SCAN(cell)                                                    \
    wire pdk_``cell, nba_``cell;                                           \
    cell u_pdk_``cell (.QN(pdk_``cell), .D(d), .SE(se), .SI(si), .CLK(clk)); \
    nba_``cell u_nba_``cell (.QN(nba_``cell), .D(d), .SE(se), .SI(si), .CLK(clk));

  `define DY_GATE(cell)                                                    \
    wire pdk_``cell, nba_``cell;                                           \
    cell u_pdk_``cell (.GCLK(pdk_``cell), .ENA(ena), .SE(se), .CLK(clk));  \
    nba_``cell u_nba_``cell (.GCLK(nba_``cell), .ENA(ena), .SE(se), .CLK(clk));

  `DY_CELL2(DFFHQNx1_ASAP7_75t_R, QN)
  `DY_CELL2(DFFHQNx2_ASAP7_75t_R, QN)
  `DY_CELL2(DFFHQNx3_ASAP7_75t_R, QN)
  `DY_CELL2(DFFHQx4_ASAP7_75t_R, Q)
  `DY_CELL2(DFFLQNx1_ASAP7_75t_R, QN)
  `DY_CELL2(DFFLQNx2_ASAP7_75t_R, QN)
  `DY_CELL2(DFFLQNx3_ASAP7_75t_R, QN)
  `DY_CELL2(DFFLQx4_ASAP7_75t_R, Q)
  `DY_CELL2(DHLx1_ASAP7_75t_R, Q)
  `DY_CELL2(DHLx2_ASAP7_75t_R, Q)
  `DY_CELL2(DHLx3_ASAP7_75t_R, Q)
  `DY_CELL2(DLLx1_ASAP7_75t_R, Q)
  `DY_CELL2(DLLx2_ASAP7_75t_R, Q)
  `DY_CELL2(DLLx3_ASAP7_75t_R, Q)
  `DY_SCAN(SDFHx1_ASAP7_75t_R)
  `DY_SCAN(SDFHx2_ASAP7_75t_R)
  `DY_SCAN(SDFHx3_ASAP7_75t_R)
  `DY_SCAN(SDFHx4_ASAP7_75t_R)
  `DY_SCAN(SDFLx1_ASAP7_75t_R)
  `DY_SCAN(SDFLx2_ASAP7_75t_R)
  `DY_SCAN(SDFLx3_ASAP7_75t_R)
  `DY_SCAN(SDFLx4_ASAP7_75t_R)
  `DY_GATE(ICGx1_ASAP7_75t_R)
  `DY_GATE(ICGx2_ASAP7_75t_R)
  `DY_GATE(ICGx2p67DC_ASAP7_75t_R)
  `DY_GATE(ICGx3_ASAP7_75t_R)
  `DY_GATE(ICGx4DC_ASAP7_75t_R)
  `DY_GATE(ICGx4_ASAP7_75t_R)
  `DY_GATE(ICGx5_ASAP7_75t_R)
  `DY_GATE(ICGx5p33DC_ASAP7_75t_R)
  `DY_GATE(ICGx6p67DC_ASAP7_75t_R)
  `DY_GATE(ICGx8DC_ASAP7_75t_R)

  wire pdk_asr;
  wire nba_asr;

  DFFASRHQNx1_ASAP7_75t_R u_pdk_asr (
      .QN    (pdk_asr),
      .D     (d),
      .RESETN(resetn),
      .SETN  (setn),
      .CLK   (clk)
  );

  nba_DFFASRHQNx1_ASAP7_75t_R u_nba_asr (
      .QN    (nba_asr),
      .D     (d),
      .RESETN(resetn),
      .SETN  (setn),
      .CLK   (clk)
  );

  wire [32:0] pdk_out = {
    pdk_DFFHQNx1_ASAP7_75t_R, pdk_DFFHQNx2_ASAP7_75t_R, pdk_DFFHQNx3_ASAP7_75t_R,
    pdk_DFFHQx4_ASAP7_75t_R, pdk_DFFLQNx1_ASAP7_75t_R, pdk_DFFLQNx2_ASAP7_75t_R,
    pdk_DFFLQNx3_ASAP7_75t_R, pdk_DFFLQx4_ASAP7_75t_R, pdk_DHLx1_ASAP7_75t_R,
    pdk_DHLx2_ASAP7_75t_R, pdk_DHLx3_ASAP7_75t_R, pdk_DLLx1_ASAP7_75t_R, pdk_DLLx2_ASAP7_75t_R,
    pdk_DLLx3_ASAP7_75t_R, pdk_SDFHx1_ASAP7_75t_R, pdk_SDFHx2_ASAP7_75t_R,
    pdk_SDFHx3_ASAP7_75t_R, pdk_SDFHx4_ASAP7_75t_R, pdk_SDFLx1_ASAP7_75t_R,
    pdk_SDFLx2_ASAP7_75t_R, pdk_SDFLx3_ASAP7_75t_R, pdk_SDFLx4_ASAP7_75t_R,
    pdk_ICGx1_ASAP7_75t_R, pdk_ICGx2_ASAP7_75t_R, pdk_ICGx2p67DC_ASAP7_75t_R,
    pdk_ICGx3_ASAP7_75t_R, pdk_ICGx4DC_ASAP7_75t_R, pdk_ICGx4_ASAP7_75t_R,
    pdk_ICGx5_ASAP7_75t_R, pdk_ICGx5p33DC_ASAP7_75t_R, pdk_ICGx6p67DC_ASAP7_75t_R,
    pdk_ICGx8DC_ASAP7_75t_R, pdk_asr
  };

  wire [32:0] nba_out = {
    nba_DFFHQNx1_ASAP7_75t_R, nba_DFFHQNx2_ASAP7_75t_R, nba_DFFHQNx3_ASAP7_75t_R,
    nba_DFFHQx4_ASAP7_75t_R, nba_DFFLQNx1_ASAP7_75t_R, nba_DFFLQNx2_ASAP7_75t_R,
    nba_DFFLQNx3_ASAP7_75t_R, nba_DFFLQx4_ASAP7_75t_R, nba_DHLx1_ASAP7_75t_R,
    nba_DHLx2_ASAP7_75t_R, nba_DHLx3_ASAP7_75t_R, nba_DLLx1_ASAP7_75t_R, nba_DLLx2_ASAP7_75t_R,
    nba_DLLx3_ASAP7_75t_R, nba_SDFHx1_ASAP7_75t_R, nba_SDFHx2_ASAP7_75t_R,
    nba_SDFHx3_ASAP7_75t_R, nba_SDFHx4_ASAP7_75t_R, nba_SDFLx1_ASAP7_75t_R,
    nba_SDFLx2_ASAP7_75t_R, nba_SDFLx3_ASAP7_75t_R, nba_SDFLx4_ASAP7_75t_R,
    nba_ICGx1_ASAP7_75t_R, nba_ICGx2_ASAP7_75t_R, nba_ICGx2p67DC_ASAP7_75t_R,
    nba_ICGx3_ASAP7_75t_R, nba_ICGx4DC_ASAP7_75t_R, nba_ICGx4_ASAP7_75t_R,
    nba_ICGx5_ASAP7_75t_R, nba_ICGx5p33DC_ASAP7_75t_R, nba_ICGx6p67DC_ASAP7_75t_R,
    nba_ICGx8DC_ASAP7_75t_R, nba_asr
  };

  // ===========================================================================
  // Stimulus and comparison
  // ===========================================================================

  // Inputs change 2 ns after each clock edge, so latches see changes in
  // both phases. RESETN and SETN are never low together, which the models
  // leave out.
  initial begin
    {d, se, si, ena} = '0;
    resetn = 1'b0;
    setn   = 1'b1;
    #17 resetn = 1'b1;
    forever begin
      @(clk);
      #2;
      {d, se, si, ena} = 4'($urandom);
      resetn = ($urandom_range(15) != 0);
      setn   = !resetn || ($urandom_range(15) != 0);
    end
  end

  int unsigned samples = 0;
  int unsigned failures = 0;

  initial begin
    #30;
    repeat (Cycles * 10) begin
      #1;
      samples++;
      if (pdk_out !== nba_out) begin
        for (int bit_index = 0; bit_index < 33; bit_index++) begin
          if (pdk_out[bit_index] !== nba_out[bit_index] && failures < 20) begin
            $display("cell models: %0t, output bit %0d, platform %b, model %b", $time, bit_index,
                     pdk_out[bit_index], nba_out[bit_index]);
          end
        end
        failures++;
      end
    end
    if (failures == 0) $display("cell models: PASS, 33 cells equal in %0d samples", samples);
    else $display("cell models: FAIL, %0d of %0d samples differ", failures, samples);
    $finish;
  end

endmodule
