// =============================================================================
// dy_pruner.sv : gradient-histogram mode pruner and candidate store
// =============================================================================

module dy_pruner
  import dy_pkg::*;
#(
    parameter  dy_cfg_t     Cfg       = DyCfg10bit,
    parameter  type         rd_req_t  = dy_prune_rd_t,
    parameter  type         rd_rsp_t  = dy_prune_rsp_t,
    localparam int unsigned WordWidth = MdWordSamples * Cfg.BitDepth
) (
    input logic clk_i,
    input logic rst_ni,
    input logic start_i,

    // Store slot claim, one per CTU
    output logic           claim_ready_o,
    input  logic           claim_valid_i,
    input  dy_tile_t       claim_tile_i,
    input  logic     [3:0] claim_width8_i,
    input  logic     [3:0] claim_height8_i,

    // Luma word write into the oldest claimed slot
    input logic                 wr_valid_i,
    input logic [          6:0] wr_addr_i,
    input logic [WordWidth-1:0] wr_data_i,
    input logic                 filled_i,

    // Per-tile CTU hand-over
    output logic [NumTiles-1:0] ctu_ready_o,
    input  logic [NumTiles-1:0] ctu_done_i,

    // Candidate store read
    input  logic    rd_valid_i,
    input  rd_req_t rd_i,
    output rd_rsp_t rd_rsp_o
);

  assign claim_ready_o = 1'b0;
  assign ctu_ready_o   = '0;
  assign rd_rsp_o      = '0;

endmodule
