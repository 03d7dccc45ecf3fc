// =============================================================================
// dy_imd_10b.sv : 10-bit variant of the intra engine
// =============================================================================

module dy_imd_10b
  import dy_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  dy_apb_req_t apb_req_i,
    output dy_apb_rsp_t apb_rsp_o,

    output dy_axi_req_t axi_req_o,
    input  dy_axi_rsp_t axi_rsp_i,

    output dy_axis_req_t syn_req_o,
    input  dy_axis_rsp_t syn_rsp_i,

    output dy_axis_req_t rec_req_o,
    input  dy_axis_rsp_t rec_rsp_i,

    output logic irq_done_o,
    output logic irq_error_o
);

  dy_imd_top #(
      .Cfg       (DyCfg10bit),
      .apb_req_t (dy_apb_req_t),
      .apb_rsp_t (dy_apb_rsp_t),
      .axi_req_t (dy_axi_req_t),
      .axi_rsp_t (dy_axi_rsp_t),
      .axis_req_t(dy_axis_req_t),
      .axis_rsp_t(dy_axis_rsp_t)
  ) u_top (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .apb_req_i  (apb_req_i),
      .apb_rsp_o  (apb_rsp_o),
      .axi_req_o  (axi_req_o),
      .axi_rsp_i  (axi_rsp_i),
      .syn_req_o  (syn_req_o),
      .syn_rsp_i  (syn_rsp_i),
      .rec_req_o  (rec_req_o),
      .rec_rsp_i  (rec_rsp_i),
      .irq_done_o (irq_done_o),
      .irq_error_o(irq_error_o)
  );

endmodule
