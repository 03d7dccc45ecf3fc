// =============================================================================
// dy_ram_1r1w.sv : one-read one-write RAM wrapper
// =============================================================================

module dy_ram_1r1w #(
    parameter  int unsigned Depth     = 64,
    parameter  int unsigned Width     = 64,
    localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1
) (
    input logic clk_i,

    input logic                 we_i,
    input logic [AddrWidth-1:0] waddr_i,
    input logic [    Width-1:0] wdata_i,

    input  logic                 re_i,
    input  logic [AddrWidth-1:0] raddr_i,
    output logic [    Width-1:0] rdata_o
);

  // ===========================================================================
  // Implementation choice
  // ===========================================================================

`ifdef SYNTHESIS
  import dy_ram_pkg::*;

  localparam bit UseMacro = (Depth * Width > FlopBits);
  localparam dy_ram_tiling_t Tiling = ram_tiling(Depth, Width, 1'b1);
  localparam int unsigned MacroWidth = Tiling.macro_width;
  localparam int unsigned MacroAddrWidth = Tiling.macro_addr_width;
  localparam int unsigned RowWidth = Tiling.row_width;
  localparam int unsigned FullAddrWidth = RowWidth + MacroAddrWidth;
`else
  localparam bit UseMacro = 1'b0;
`endif

  if (UseMacro) begin : g_macro
`ifdef SYNTHESIS

    // =========================================================================
    // ASAP7 register-file macros
    // =========================================================================

    logic [         FullAddrWidth-1:0]                             waddr_full;
    logic [         FullAddrWidth-1:0]                             raddr_full;
    logic [              RowWidth-1:0]                             wrow;
    logic [              RowWidth-1:0]                             rrow;
    logic [Tiling.cols*MacroWidth-1:0]                             wdata_pad;
    logic [           Tiling.rows-1:0][Tiling.cols*MacroWidth-1:0] rdata_macro;

    // Address split
    always_comb begin
      waddr_full                = '0;
      waddr_full[AddrWidth-1:0] = waddr_i;
      raddr_full                = '0;
      raddr_full[AddrWidth-1:0] = raddr_i;
      wdata_pad                 = '0;
      wdata_pad[Width-1:0]      = wdata_i;
    end

    assign wrow = waddr_full[FullAddrWidth-1:MacroAddrWidth];
    assign rrow = raddr_full[FullAddrWidth-1:MacroAddrWidth];

    // Macro array
    for (genvar row = 0; row < Tiling.rows; row++) begin : g_row
      logic row_we;
      logic row_re;

      assign row_we = we_i && (wrow == RowWidth'(row));
      assign row_re = re_i && (rrow == RowWidth'(row));

      for (genvar col = 0; col < Tiling.cols; col++) begin : g_col
        if (Tiling.shape == ShapeRf128x64) begin : g_rf128x64
          fakeregfile_128x64 u_macro (
              .wclk     (clk_i),
              .wen_in   (row_we),
              .waddr_in (waddr_full[MacroAddrWidth-1:0]),
              .wdata_in (wdata_pad[col*MacroWidth+:MacroWidth]),
              .wmask_in ({MacroWidth{1'b1}}),
              .rclk     (clk_i),
              .ren_in   (row_re),
              .raddr_in (raddr_full[MacroAddrWidth-1:0]),
              .rdata_out(rdata_macro[row][col*MacroWidth+:MacroWidth])
          );
        end else if (Tiling.shape == ShapeRf64x64) begin : g_rf64x64
          fakeregfile_64x64 u_macro (
              .wclk     (clk_i),
              .wen_in   (row_we),
              .waddr_in (waddr_full[MacroAddrWidth-1:0]),
              .wdata_in (wdata_pad[col*MacroWidth+:MacroWidth]),
              .wmask_in ({MacroWidth{1'b1}}),
              .rclk     (clk_i),
              .ren_in   (row_re),
              .raddr_in (raddr_full[MacroAddrWidth-1:0]),
              .rdata_out(rdata_macro[row][col*MacroWidth+:MacroWidth])
          );
        end else if (Tiling.shape == ShapeRf32x46) begin : g_rf32x46
          fakeregfile_32x46 u_macro (
              .wclk     (clk_i),
              .wen_in   (row_we),
              .waddr_in (waddr_full[MacroAddrWidth-1:0]),
              .wdata_in (wdata_pad[col*MacroWidth+:MacroWidth]),
              .wmask_in ({MacroWidth{1'b1}}),
              .rclk     (clk_i),
              .ren_in   (row_re),
              .raddr_in (raddr_full[MacroAddrWidth-1:0]),
              .rdata_out(rdata_macro[row][col*MacroWidth+:MacroWidth])
          );
        end
      end
    end

    dy_ram_row_mux #(
        .Rows    (Tiling.rows),
        .RowWidth(RowWidth),
        .RowBits (Tiling.cols * MacroWidth),
        .Width   (Width)
    ) u_row_mux (
        .clk_i        (clk_i),
        .read_i       (re_i),
        .row_i        (rrow),
        .macro_rdata_i(rdata_macro),
        .rdata_o      (rdata_o)
    );

`endif
  end else begin : g_flop

    // =========================================================================
    // Behavioural array
    // =========================================================================

    // Read data one cycle after re_i. A read of the address written in the
    // same cycle returns the old word, as the macro does.
    logic [Width-1:0] mem_q[Depth];

    always_ff @(posedge clk_i) begin
      if (we_i) begin
        mem_q[waddr_i] <= wdata_i;
      end
    end

    always_ff @(posedge clk_i) begin
      if (re_i) begin
        rdata_o <= mem_q[raddr_i];
      end
    end

  end

`ifndef SYNTHESIS
  a_waddr_range :
  assert property (@(posedge clk_i) we_i |-> (32'(waddr_i) < Depth));
  a_raddr_range :
  assert property (@(posedge clk_i) re_i |-> (32'(raddr_i) < Depth));
`endif

endmodule
