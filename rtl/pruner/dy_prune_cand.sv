// =============================================================================
// dy_prune_cand.sv : per-tile ping-pong store of pruner modes
// =============================================================================

module dy_prune_cand
  import dy_pkg::*;
#(
    parameter type rd_req_t = dy_prune_rd_t,
    parameter type rd_rsp_t = dy_prune_rsp_t
) (
    input logic clk_i,
    input logic rst_ni,

    // Modes of one block of the CTU being pruned
    input logic                  wr_valid_i,
    input dy_tile_t              wr_tile_i,
    input logic                  wr_bank_i,
    input dy_level_t             wr_level_i,
    input logic            [2:0] wr_x_i,
    input logic            [2:0] wr_y_i,
    input dy_prune_modes_t       wr_modes_i,

    // Read of the current bank of each tile, answered two cycles later
    input  logic    [NumTiles-1:0] rd_bank_i,
    input  logic                   rd_valid_i,
    input  rd_req_t                rd_i,
    output rd_rsp_t                rd_rsp_o
);

  // ===========================================================================
  // Widths
  // ===========================================================================

  localparam int unsigned NumBanks = 2;
  localparam int unsigned ModesWidth = $bits(dy_prune_modes_t);
  localparam int unsigned Depth8 = NumTiles * NumBanks * 64;
  localparam int unsigned Depth16 = NumTiles * NumBanks * 16;
  localparam int unsigned Depth32 = NumTiles * NumBanks * 4;

  typedef logic [$clog2(Depth8)-1:0] addr8_t;
  typedef logic [$clog2(Depth16)-1:0] addr16_t;
  typedef logic [$clog2(Depth32)-1:0] addr32_t;

  // ===========================================================================
  // Addresses
  // ===========================================================================

  logic    rd_bank;
  addr8_t  raddr8;
  addr16_t raddr16;
  addr32_t raddr32;
  addr8_t  waddr8;
  addr16_t waddr16;
  addr32_t waddr32;

  assign rd_bank = rd_bank_i[rd_i.tile];
  assign raddr8  = {rd_i.tile, rd_bank, rd_i.y4[3:1], rd_i.x4[3:1]};
  assign raddr16 = {rd_i.tile, rd_bank, rd_i.y4[3:2], rd_i.x4[3:2]};
  assign raddr32 = {rd_i.tile, rd_bank, rd_i.y4[3], rd_i.x4[3]};
  assign waddr8  = {wr_tile_i, wr_bank_i, wr_y_i, wr_x_i};
  assign waddr16 = {wr_tile_i, wr_bank_i, wr_y_i[1:0], wr_x_i[1:0]};
  assign waddr32 = {wr_tile_i, wr_bank_i, wr_y_i[0], wr_x_i[0]};

  // ===========================================================================
  // One array per block size
  // ===========================================================================

  logic [ModesWidth-1:0] rdata8;
  logic [ModesWidth-1:0] rdata16;
  logic [ModesWidth-1:0] rdata32;

  dy_ram_1r1w #(
      .Depth(Depth8),
      .Width(ModesWidth)
  ) u_ram8 (
      .clk_i  (clk_i),
      .we_i   (wr_valid_i && (wr_level_i == Level8)),
      .waddr_i(waddr8),
      .wdata_i(wr_modes_i),
      .re_i   (rd_valid_i),
      .raddr_i(raddr8),
      .rdata_o(rdata8)
  );

  dy_ram_1r1w #(
      .Depth(Depth16),
      .Width(ModesWidth)
  ) u_ram16 (
      .clk_i  (clk_i),
      .we_i   (wr_valid_i && (wr_level_i == Level16)),
      .waddr_i(waddr16),
      .wdata_i(wr_modes_i),
      .re_i   (rd_valid_i),
      .raddr_i(raddr16),
      .rdata_o(rdata16)
  );

  dy_ram_1r1w #(
      .Depth(Depth32),
      .Width(ModesWidth)
  ) u_ram32 (
      .clk_i  (clk_i),
      .we_i   (wr_valid_i && (wr_level_i == Level32)),
      .waddr_i(waddr32),
      .wdata_i(wr_modes_i),
      .re_i   (rd_valid_i),
      .raddr_i(raddr32),
      .rdata_o(rdata32)
  );

  // ===========================================================================
  // Answer
  // ===========================================================================

  logic rd_stage_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_stage_q <= 1'b0;
    end else begin
      rd_stage_q <= rd_valid_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_rsp_o <= '0;
    end else if (rd_stage_q) begin
      rd_rsp_o.blk[0] <= dy_prune_modes_t'(rdata8);
      rd_rsp_o.blk[1] <= dy_prune_modes_t'(rdata16);
      rd_rsp_o.blk[2] <= dy_prune_modes_t'(rdata32);
    end
  end

`ifndef SYNTHESIS
  // ===========================================================================
  // Assertions
  // ===========================================================================

  // The pruner writes only the bank that is not being read
  a_write_other_bank :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    wr_valid_i && rd_valid_i && (rd_i.tile == wr_tile_i) |-> (rd_bank != wr_bank_i));
`endif

endmodule
