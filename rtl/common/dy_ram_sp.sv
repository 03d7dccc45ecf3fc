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
  import dy_ram_pkg::*;

  localparam bit UseMacro = (Depth * Width > FlopBits);
  localparam dy_ram_tiling_t Tiling = ram_tiling(Depth, Width, 1'b0);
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
    // ASAP7 SRAM macros
    // =========================================================================

    logic [         FullAddrWidth-1:0]                             addr_full;
    logic [        MacroAddrWidth-1:0]                             macro_addr;
    logic [              RowWidth-1:0]                             row_sel;
    logic [Tiling.cols*MacroWidth-1:0]                             wdata_pad;
    logic [           Tiling.rows-1:0][Tiling.cols*MacroWidth-1:0] rdata_macro;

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
    for (genvar row = 0; row < Tiling.rows; row++) begin : g_row
      logic row_ce;

      assign row_ce = req_i && (row_sel == RowWidth'(row));

      for (genvar col = 0; col < Tiling.cols; col++) begin : g_col
        if (Tiling.shape == Shape256x256) begin : g_256x256
          fakeram7_256x256 u_macro (
              .clk    (clk_i),
              .ce_in  (row_ce),
              .we_in  (we_i),
              .addr_in(macro_addr),
              .wd_in  (wdata_pad[col*MacroWidth+:MacroWidth]),
              .rd_out (rdata_macro[row][col*MacroWidth+:MacroWidth])
          );
        end else if (Tiling.shape == Shape64x256) begin : g_64x256
          fakeram7_64x256 u_macro (
              .clk    (clk_i),
              .ce_in  (row_ce),
              .we_in  (we_i),
              .addr_in(macro_addr),
              .wd_in  (wdata_pad[col*MacroWidth+:MacroWidth]),
              .rd_out (rdata_macro[row][col*MacroWidth+:MacroWidth])
          );
        end else if (Tiling.shape == Shape256x128) begin : g_256x128
          fakeram_256x128 u_macro (
              .clk    (clk_i),
              .ce_in  (row_ce),
              .we_in  (we_i),
              .addr_in(macro_addr),
              .wd_in  (wdata_pad[col*MacroWidth+:MacroWidth]),
              .rd_out (rdata_macro[row][col*MacroWidth+:MacroWidth])
          );
        end else if (Tiling.shape == Shape256x64) begin : g_256x64
          fakeram_256x64 u_macro (
              .clk    (clk_i),
              .ce_in  (row_ce),
              .we_in  (we_i),
              .addr_in(macro_addr),
              .wd_in  (wdata_pad[col*MacroWidth+:MacroWidth]),
              .rd_out (rdata_macro[row][col*MacroWidth+:MacroWidth])
          );
        end else if (Tiling.shape == Shape128x64) begin : g_128x64
          fakeram7_128x64 u_macro (
              .clk    (clk_i),
              .ce_in  (row_ce),
              .we_in  (we_i),
              .addr_in(macro_addr),
              .wd_in  (wdata_pad[col*MacroWidth+:MacroWidth]),
              .rd_out (rdata_macro[row][col*MacroWidth+:MacroWidth])
          );
        end else if (Tiling.shape == Shape256x32) begin : g_256x32
          fakeram7_256x32 u_macro (
              .clk    (clk_i),
              .ce_in  (row_ce),
              .we_in  (we_i),
              .addr_in(macro_addr),
              .wd_in  (wdata_pad[col*MacroWidth+:MacroWidth]),
              .rd_out (rdata_macro[row][col*MacroWidth+:MacroWidth])
          );
        end else if (Tiling.shape == Shape2048x39) begin : g_2048x39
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

    // A macro also holds its output through write cycles
    dy_ram_row_mux #(
        .Rows    (Tiling.rows),
        .RowWidth(RowWidth),
        .RowBits (Tiling.cols * MacroWidth),
        .Width   (Width)
    ) u_row_mux (
        .clk_i        (clk_i),
        .read_i       (req_i && !we_i),
        .row_i        (row_sel),
        .macro_rdata_i(rdata_macro),
        .rdata_o      (rdata_o)
    );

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
