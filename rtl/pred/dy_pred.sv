// =============================================================================
// dy_pred.sv : intra predictor, SATD and shortlist
// =============================================================================

module dy_pred
  import dy_pkg::*;
#(
  parameter dy_cfg_t Cfg = DyCfg10bit
) (
  input  logic                        clk_i,
  input  logic                        rst_ni,

  input  dy_ctu_ctx_t [NumTiles-1:0]  ctu_ctx_i,
  input  dy_weights_t                 weights_i,

  input  logic                        pass_valid_i,
  output logic                        pass_ready_o,
  input  dy_pass_t                    pass_i,

  output logic                        ref_req_valid_o,
  output dy_ref_req_t                 ref_req_o,
  input  dy_ref_set_t                 ref_rsp_i,

  output logic                        md_req_valid_o,
  input  logic                        md_req_ready_i,
  output dy_md_req_t                  md_req_o,
  input  logic                        md_rsp_valid_i,
  input  dy_md_rsp_t                  md_rsp_i,

  output logic                        pred_wr_valid_o,
  output dy_pred_wr_t                 pred_wr_o,

  output logic                        rmd_valid_o,
  output dy_rmd_rsp_t                 rmd_o,

  output logic                        pass_done_valid_o,
  output dy_pass_t                    pass_done_o,

  output logic                        busy_o
);

endmodule
