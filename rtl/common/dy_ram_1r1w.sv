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
  // Arrays up to this size are left to flops
  localparam int unsigned FlopBits = 4096;

  localparam bit UseMacro = (Depth * Width > FlopBits);

  // ===========================================================================
  // ASAP7 register-file macros
  // ===========================================================================

  // Shape table, footprints from the LEF in units of 0.01 um2
  localparam int unsigned NumShapes = 3;
  localparam int unsigned ShapeRf128x64 = 0;
  localparam int unsigned ShapeRf64x64 = 1;
  localparam int unsigned ShapeRf32x46 = 2;

  localparam int unsigned ShapeDepth[NumShapes] = '{128, 64, 32};
  localparam int unsigned ShapeWidth[NumShapes] = '{64, 64, 46};
  localparam int unsigned ShapeArea[NumShapes] = '{28090, 23408, 10214};

  // Smallest footprint, ties to the shape with fewer macros
  function automatic int unsigned tiled_count(int unsigned macro_depth, int unsigned macro_width);
    int unsigned rows;
    int unsigned cols;
    rows = (Depth + macro_depth - 1) / macro_depth;
    cols = (Width + macro_width - 1) / macro_width;
    return rows * cols;
  endfunction

  function automatic int unsigned smallest_shape();
    int unsigned best;
    int unsigned best_count;
    int unsigned best_area;
    int unsigned count;
    int unsigned area;
    best       = 0;
    best_count = tiled_count(ShapeDepth[0], ShapeWidth[0]);
    best_area  = best_count * ShapeArea[0];
    for (int unsigned shape = 1; shape < NumShapes; shape++) begin
      count = tiled_count(ShapeDepth[shape], ShapeWidth[shape]);
      area  = count * ShapeArea[shape];
      if ((area < best_area) || ((area == best_area) && (count < best_count))) begin
        best       = shape;
        best_count = count;
        best_area  = area;
      end
    end
    return best;
  endfunction

  localparam int unsigned Shape = smallest_shape();
  localparam int unsigned MacroDepth = ShapeDepth[Shape];
  localparam int unsigned MacroWidth = ShapeWidth[Shape];
  localparam int unsigned MacroAddrWidth = $clog2(MacroDepth);
  localparam int unsigned Rows = (Depth + MacroDepth - 1) / MacroDepth;
  localparam int unsigned Cols = (Width + MacroWidth - 1) / MacroWidth;
  localparam int unsigned RowWidth = (Rows > 1) ? $clog2(Rows) : 1;
  localparam int unsigned FullAddrWidth = RowWidth + MacroAddrWidth;
  localparam int unsigned PadWidth = Cols * MacroWidth - Width;
`else
  localparam bit UseMacro = 1'b0;
`endif

  if (UseMacro) begin : g_macro
`ifdef SYNTHESIS

    logic [  FullAddrWidth-1:0]                      waddr_full;
    logic [  FullAddrWidth-1:0]                      raddr_full;
    logic [       RowWidth-1:0]                      wrow;
    logic [       RowWidth-1:0]                      rrow;
    logic [       RowWidth-1:0]                      rrow_q;
    logic [Cols*MacroWidth-1:0]                      wdata_pad;
    logic [           Rows-1:0][Cols*MacroWidth-1:0] rdata_macro;
    logic [Cols*MacroWidth-1:0]                      rdata_pad;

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
    for (genvar row = 0; row < Rows; row++) begin : g_row
      logic row_we;
      logic row_re;

      assign row_we = we_i && (wrow == RowWidth'(row));
      assign row_re = re_i && (rrow == RowWidth'(row));

      for (genvar col = 0; col < Cols; col++) begin : g_col
        if (Shape == ShapeRf128x64) begin : g_rf128x64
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
        end else if (Shape == ShapeRf64x64) begin : g_rf64x64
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
        end else if (Shape == ShapeRf32x46) begin : g_rf32x46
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

    // Read row select
    // The select has no reset because the wrapper has no reset port. It is
    // unknown only until the first read, like the read data itself.
    always_ff @(posedge clk_i) begin
      if (re_i) begin
        rrow_q <= rrow;
      end
    end

    // Read mux
    // Only the addressed row is enabled, and an idle macro holds its output,
    // so the selected row still shows the last word read while re_i is low.
    assign rdata_pad = rdata_macro[rrow_q];
    assign rdata_o   = rdata_pad[Width-1:0];

    if (PadWidth > 0) begin : g_pad
      logic unused_pad;
      assign unused_pad = ^rdata_pad[Cols*MacroWidth-1:Width];
    end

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
