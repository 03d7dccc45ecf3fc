// =============================================================================
// dy_fetch.sv : AXI4 prefetch of CTUs and QP map for four tiles
// =============================================================================

module dy_fetch
  import dy_pkg::*;
#(
  parameter dy_cfg_t Cfg       = DyCfg10bit,
  parameter type     axi_req_t = dy_axi_req_t,
  parameter type     axi_rsp_t = dy_axi_rsp_t
) (
  input  logic                         clk_i,
  input  logic                         rst_ni,

  input  dy_job_t                      job_i,
  input  dy_pic_geom_t                 geom_i,
  input  logic                         start_i,

  output axi_req_t                     axi_req_o,
  input  axi_rsp_t                     axi_rsp_i,

  // CTU at the head of each tile's ping-pong store
  output logic [NumTiles-1:0]          ctu_valid_o,
  output dy_ctu_info_t [NumTiles-1:0]  ctu_info_o,
  input  logic [NumTiles-1:0]          ctu_release_i,

  // Region sequence of the RDO store
  output logic [NumTiles-1:0]          orig_region_ready_o,
  input  logic [NumTiles-1:0]          orig_region_release_i,

  // MD store read
  input  logic                         md_req_valid_i,
  output logic                         md_req_ready_o,
  input  dy_md_req_t                   md_req_i,
  output logic                         md_rsp_valid_o,
  output dy_md_rsp_t                   md_rsp_o,

  // RDO store read, one port per RDO lane
  input  logic [1:0]                   rdo_orig_req_valid_i,
  input  dy_rdo_orig_req_t [1:0]       rdo_orig_req_i,
  output dy_rdo_orig_rsp_t [1:0]       rdo_orig_rsp_o,

  output logic                         axi_error_o,
  output dy_addr_t                     axi_error_addr_o
);

endmodule
