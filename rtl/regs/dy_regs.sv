// =============================================================================
// dy_regs.sv : APB register block and job control
// =============================================================================

module dy_regs
  import dy_pkg::*;
#(
  parameter dy_cfg_t Cfg       = DyCfg10bit,
  parameter type     apb_req_t = dy_apb_req_t,
  parameter type     apb_rsp_t = dy_apb_rsp_t
) (
  input  logic                                 clk_i,
  input  logic                                 rst_ni,

  input  apb_req_t                             apb_req_i,
  output apb_rsp_t                             apb_rsp_o,

  output dy_job_t                              job_o,
  output dy_pic_geom_t                         geom_o,
  output dy_weights_t                          weights_o,
  output dy_thresh_set_t                       thresh_o,
  output dy_lambda_entry_t [NumQpEntries-1:0]  lambda_o,

  output logic                                 start_o,
  output logic                                 busy_o,
  input  logic                                 job_done_i,

  input  logic                                 pred_busy_i,
  input  logic                                 axi_error_i,
  input  dy_addr_t                             axi_error_addr_i,

  output logic                                 irq_done_o,
  output logic                                 irq_error_o
);

endmodule
