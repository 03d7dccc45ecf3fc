// =============================================================================
// dy_ram_row_mux.sv : read data select over rows of RAM macros
// =============================================================================

module dy_ram_row_mux #(
    parameter int unsigned Rows     = 2,
    parameter int unsigned RowWidth = 1,
    parameter int unsigned RowBits  = 64,
    parameter int unsigned Width    = 64
) (
    input logic clk_i,

    // Row of a read issued in this cycle
    input logic                read_i,
    input logic [RowWidth-1:0] row_i,

    input  logic [ Rows-1:0][RowBits-1:0] macro_rdata_i,
    output logic [Width-1:0]              rdata_o
);

  logic [RowWidth-1:0] row_q;
  logic [ RowBits-1:0] row_rdata;

  // The select has no reset because the wrapper has no reset port. It is
  // unknown only until the first read, like the read data itself.
  always_ff @(posedge clk_i) begin
    if (read_i) begin
      row_q <= row_i;
    end
  end

  // Only the addressed row is enabled, and an idle macro holds its output, so
  // the selected row still shows the last word read until the next read.
  assign row_rdata = macro_rdata_i[row_q];
  assign rdata_o   = row_rdata[Width-1:0];

  if (RowBits > Width) begin : g_pad
    logic unused_pad;
    assign unused_pad = ^row_rdata[RowBits-1:Width];
  end

endmodule
