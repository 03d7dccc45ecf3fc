// =============================================================================
// dy_imd_top.sv : intra mode-decision engine top level
// =============================================================================

module dy_imd_top
  import dy_pkg::*;
#(
  parameter dy_cfg_t Cfg         = DyCfg10bit,
  parameter type     apb_req_t   = dy_apb_req_t,
  parameter type     apb_rsp_t   = dy_apb_rsp_t,
  parameter type     axi_req_t   = dy_axi_req_t,
  parameter type     axi_rsp_t   = dy_axi_rsp_t,
  parameter type     axis_req_t  = dy_axis_req_t,
  parameter type     axis_rsp_t  = dy_axis_rsp_t
) (
  input  logic      clk_i,
  input  logic      rst_ni,

  input  apb_req_t  apb_req_i,
  output apb_rsp_t  apb_rsp_o,

  output axi_req_t  axi_req_o,
  input  axi_rsp_t  axi_rsp_i,

  output axis_req_t syn_req_o,
  input  axis_rsp_t syn_rsp_i,

  output axis_req_t rec_req_o,
  input  axis_rsp_t rec_rsp_i,

  output logic      irq_done_o,
  output logic      irq_error_o
);

endmodule
