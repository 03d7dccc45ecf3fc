// =============================================================================
// dy_ram_sp.sv : single-port RAM wrapper
// =============================================================================

module dy_ram_sp #(
    parameter  int unsigned Depth     = 64,
    parameter  int unsigned Width     = 64,
    localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1
) (
    input logic clk_i,

    input  logic                 req_i,
    input  logic                 we_i,
    input  logic [AddrWidth-1:0] addr_i,
    input  logic [    Width-1:0] wdata_i,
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
  // ASAP7 SRAM macros
  // ===========================================================================

  // Shape table, footprints from the LEF in units of 0.01 um2
  localparam int unsigned NumShapes = 7;
  localparam int unsigned Shape256x256 = 0;
  localparam int unsigned Shape64x256 = 1;
  localparam int unsigned Shape256x128 = 2;
  localparam int unsigned Shape256x64 = 3;
  localparam int unsigned Shape128x64 = 4;
  localparam int unsigned Shape256x32 = 5;
  localparam int unsigned Shape2048x39 = 6;

  localparam int unsigned ShapeDepth[NumShapes] = '{256, 64, 256, 256, 128, 256, 2048};
  localparam int unsigned ShapeWidth[NumShapes] = '{256, 256, 128, 64, 64, 32, 39};
  localparam int unsigned ShapeArea[NumShapes] = '{
      279300,
      155610,
      140448,
      70224,
      36115,
      35112,
      338698
  };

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

    logic [  FullAddrWidth-1:0]                      addr_full;
    logic [ MacroAddrWidth-1:0]                      macro_addr;
    logic [       RowWidth-1:0]                      row_sel;
    logic [       RowWidth-1:0]                      rrow_q;
    logic [Cols*MacroWidth-1:0]                      wdata_pad;
    logic [           Rows-1:0][Cols*MacroWidth-1:0] rdata_macro;
    logic [Cols*MacroWidth-1:0]                      rdata_pad;

    // Address split
    always_comb begin
      addr_full                = '0;
      addr_full[AddrWidth-1:0] = addr_i;
      wdata_pad                = '0;
      wdata_pad[Width-1:0]     = wdata_i;
    end

    assign macro_addr = addr_full[MacroAddrWidth-1:0];
    assign row_sel    = addr_full[FullAddrWidth-1:MacroAddrWidth];

    // Macro array
    for (genvar row = 0; row < Rows; row++) begin : g_row
      logic row_ce;

      assign row_ce = req_i && (row_sel == RowWidth'(row));

      for (genvar col = 0; col < Cols; col++) begin : g_col
        if (Shape == Shape256x256) begin : g_256x256
          fakeram7_256x256 u_macro (
              .clk    (clk_i),
              .ce_in  (row_ce),
              .we_in  (we_i),
              .addr_in(macro_addr),
              .wd_in  (wdata_pad[col*MacroWidth+:MacroWidth]),
              .rd_out (rdata_macro[row][col*MacroWidth+:MacroWidth])
          );
        end else if (Shape == Shape64x256) begin : g_64x256
          fakeram7_64x256 u_macro (
              .clk    (clk_i),
              .ce_in  (row_ce),
              .we_in  (we_i),
              .addr_in(macro_addr),
              .wd_in  (wdata_pad[col*MacroWidth+:MacroWidth]),
              .rd_out (rdata_macro[row][col*MacroWidth+:MacroWidth])
          );
        end else if (Shape == Shape256x128) begin : g_256x128
          fakeram_256x128 u_macro (
              .clk    (clk_i),
              .ce_in  (row_ce),
              .we_in  (we_i),
              .addr_in(macro_addr),
              .wd_in  (wdata_pad[col*MacroWidth+:MacroWidth]),
              .rd_out (rdata_macro[row][col*MacroWidth+:MacroWidth])
          );
        end else if (Shape == Shape256x64) begin : g_256x64
          fakeram_256x64 u_macro (
              .clk    (clk_i),
              .ce_in  (row_ce),
              .we_in  (we_i),
              .addr_in(macro_addr),
              .wd_in  (wdata_pad[col*MacroWidth+:MacroWidth]),
              .rd_out (rdata_macro[row][col*MacroWidth+:MacroWidth])
          );
        end else if (Shape == Shape128x64) begin : g_128x64
          fakeram7_128x64 u_macro (
              .clk    (clk_i),
              .ce_in  (row_ce),
              .we_in  (we_i),
              .addr_in(macro_addr),
              .wd_in  (wdata_pad[col*MacroWidth+:MacroWidth]),
              .rd_out (rdata_macro[row][col*MacroWidth+:MacroWidth])
          );
        end else if (Shape == Shape256x32) begin : g_256x32
          fakeram7_256x32 u_macro (
              .clk    (clk_i),
              .ce_in  (row_ce),
              .we_in  (we_i),
              .addr_in(macro_addr),
              .wd_in  (wdata_pad[col*MacroWidth+:MacroWidth]),
              .rd_out (rdata_macro[row][col*MacroWidth+:MacroWidth])
          );
        end else if (Shape == Shape2048x39) begin : g_2048x39
          fakeram7_2048x39 u_macro (
              .clk    (clk_i),
              .ce_in  (row_ce),
              .we_in  (we_i),
              .addr_in(macro_addr),
              .wd_in  (wdata_pad[col*MacroWidth+:MacroWidth]),
              .rd_out (rdata_macro[row][col*MacroWidth+:MacroWidth])
          );
        end
      end
    end

    // Read row select
    // The select has no reset because the wrapper has no reset port. It is
    // unknown only until the first read, like the read data itself.
    always_ff @(posedge clk_i) begin
      if (req_i && !we_i) begin
        rrow_q <= row_sel;
      end
    end

    // Read mux
    // Only the addressed row is enabled, and a macro holds its output through
    // idle and write cycles, so the selected row still shows the last read.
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

    // Read data one cycle after a read request
    logic [Width-1:0] mem_q[Depth];

    always_ff @(posedge clk_i) begin
      if (req_i) begin
        if (we_i) begin
          mem_q[addr_i] <= wdata_i;
        end else begin
          rdata_o <= mem_q[addr_i];
        end
      end
    end

  end

`ifndef SYNTHESIS
  a_addr_range :
  assert property (@(posedge clk_i) req_i |-> (32'(addr_i) < Depth));
`endif

endmodule
