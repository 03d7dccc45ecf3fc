// =============================================================================
// dy_packer.sv : syntax and recon stream packer
// =============================================================================

module dy_packer
  import dy_pkg::*;
#(
  parameter dy_cfg_t Cfg        = DyCfg10bit,
  parameter type     axis_req_t = dy_axis_req_t,
  parameter type     axis_rsp_t = dy_axis_rsp_t
) (
  input  logic               clk_i,
  input  logic               rst_ni,

  input  dy_job_t            job_i,
  input  dy_pic_geom_t       geom_i,
  input  logic               start_i,

  input  logic               out_region_valid_i,
  output logic               out_region_ready_o,
  input  dy_region_info_t    out_region_i,
  output logic               region_free_valid_o,
  output dy_tile_t           region_free_tile_o,
  output logic               region_free_buffer_o,
  output logic               region_rd_valid_o,
  output dy_region_rd_t      region_rd_o,
  input  dy_region_rd_rsp_t  region_rd_rsp_i,

  output axis_req_t          syn_req_o,
  input  axis_rsp_t          syn_rsp_i,
  output axis_req_t          rec_req_o,
  input  axis_rsp_t          rec_rsp_i,

  output logic               job_done_o
);

endmodule
