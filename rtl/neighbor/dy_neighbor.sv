// =============================================================================
// dy_neighbor.sv : neighbor buffers, availability, reference capture
// =============================================================================

module dy_neighbor
  import dy_pkg::*;
#(
  parameter dy_cfg_t Cfg = DyCfg10bit
) (
  input  logic                                          clk_i,
  input  logic                                          rst_ni,

  input  dy_job_t                                       job_i,
  input  dy_pic_geom_t                                  geom_i,
  input  logic                                          start_i,

  input  dy_ctu_ctx_t [NumTiles-1:0]                    ctu_ctx_i,
  input  logic [NumTiles-1:0]                           ctu_start_i,

  input  logic                                          open_valid_i,
  output logic                                          open_ready_o,
  input  dy_nbr_open_t                                  open_i,
  output logic [NumTiles-1:0]                           open_done_o,

  input  logic                                          ref_req_valid_i,
  input  dy_ref_req_t                                   ref_req_i,
  output dy_ref_set_t                                   ref_rsp_o,

  output logic [NumTiles-1:0][NumLevels-1:0][2:0]       cand_num_o,

  input  logic                                          commit_valid_i,
  output logic                                          commit_ready_o,
  input  dy_nbr_commit_t                                commit_i
);

endmodule
