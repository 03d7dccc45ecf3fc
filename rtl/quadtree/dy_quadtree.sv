// =============================================================================
// dy_quadtree.sv : quadtree controller, held sets and region store
// =============================================================================

module dy_quadtree
  import dy_pkg::*;
#(
  parameter dy_cfg_t Cfg = DyCfg10bit
) (
  input  logic                                     clk_i,
  input  logic                                     rst_ni,

  input  dy_job_t                                  job_i,
  input  dy_pic_geom_t                             geom_i,
  input  dy_weights_t                              weights_i,
  input  dy_thresh_set_t                           thresh_i,
  input  dy_lambda_entry_t [NumQpEntries-1:0]      lambda_i,
  input  logic                                     start_i,

  // Original stores
  input  logic [NumTiles-1:0]                      ctu_valid_i,
  input  dy_ctu_info_t [NumTiles-1:0]              ctu_info_i,
  output logic [NumTiles-1:0]                      ctu_release_o,
  input  logic [NumTiles-1:0]                      orig_region_ready_i,
  output logic [NumTiles-1:0]                      orig_region_release_o,

  // Neighbor manager
  output dy_ctu_ctx_t [NumTiles-1:0]               ctu_ctx_o,
  output logic [NumTiles-1:0]                      ctu_start_o,
  output logic                                     open_valid_o,
  input  logic                                     open_ready_i,
  output dy_nbr_open_t                             open_o,
  input  logic [NumTiles-1:0]                      open_done_i,
  input  logic [NumTiles-1:0][NumLevels-1:0][2:0]  cand_num_i,
  output logic                                     commit_valid_o,
  input  logic                                     commit_ready_i,
  output dy_nbr_commit_t                           commit_o,

  // Predictor, through the scheduler
  output logic                                     pass_valid_o,
  input  logic                                     pass_ready_i,
  output dy_pass_t                                 pass_o,
  input  logic                                     pass_done_valid_i,
  input  dy_pass_t                                 pass_done_i,
  input  logic                                     rmd_valid_i,
  input  dy_rmd_rsp_t                              rmd_i,

  // RDO datapath
  output logic                                     rdo_req_valid_o,
  input  logic                                     rdo_req_ready_i,
  output dy_rdo_req_t                              rdo_req_o,
  input  logic                                     rdo_data_valid_i,
  input  dy_rdo_data_t                             rdo_data_i,
  input  logic                                     rdo_rsp_valid_i,
  input  dy_rdo_rsp_t                              rdo_rsp_i,

  // Packer
  output logic                                     out_region_valid_o,
  input  logic                                     out_region_ready_i,
  output dy_region_info_t                          out_region_o,
  input  logic                                     region_free_valid_i,
  input  dy_tile_t                                 region_free_tile_i,
  input  logic                                     region_free_buffer_i,
  input  logic                                     region_rd_valid_i,
  input  dy_region_rd_t                            region_rd_i,
  output dy_region_rd_rsp_t                        region_rd_rsp_o
);

endmodule
