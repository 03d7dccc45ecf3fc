// =============================================================================
// dy_rdo.sv : RDO datapath with small-TU and large-TU lanes
// =============================================================================

module dy_rdo
  import dy_pkg::*;
#(
  parameter dy_cfg_t Cfg = DyCfg10bit
) (
  input  logic                         clk_i,
  input  logic                         rst_ni,

  input  dy_weights_t                  weights_i,

  input  logic                         pred_wr_valid_i,
  input  dy_pred_wr_t                  pred_wr_i,

  input  logic                         req_valid_i,
  output logic                         req_ready_o,
  input  dy_rdo_req_t                  req_i,

  output logic [1:0]                   orig_req_valid_o,
  output dy_rdo_orig_req_t [1:0]       orig_req_o,
  input  dy_rdo_orig_rsp_t [1:0]       orig_rsp_i,

  output logic                         data_valid_o,
  output dy_rdo_data_t                 data_o,

  output logic                         rsp_valid_o,
  output dy_rdo_rsp_t                  rsp_o
);

endmodule
