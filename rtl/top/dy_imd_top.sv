// =============================================================================
// dy_imd_top.sv : intra mode-decision engine top level
// =============================================================================

module dy_imd_top
  import dy_pkg::*;
#(
    parameter dy_cfg_t Cfg        = DyCfg10bit,
    parameter type     apb_req_t  = dy_apb_req_t,
    parameter type     apb_rsp_t  = dy_apb_rsp_t,
    parameter type     axi_req_t  = dy_axi_req_t,
    parameter type     axi_rsp_t  = dy_axi_rsp_t,
    parameter type     axis_req_t = dy_axis_req_t,
    parameter type     axis_rsp_t = dy_axis_rsp_t
) (
    input logic clk_i,
    input logic rst_ni,

    input  apb_req_t apb_req_i,
    output apb_rsp_t apb_rsp_o,

    output axi_req_t axi_req_o,
    input  axi_rsp_t axi_rsp_i,

    output axis_req_t syn_req_o,
    input  axis_rsp_t syn_rsp_i,

    output axis_req_t rec_req_o,
    input  axis_rsp_t rec_rsp_i,

    output logic irq_done_o,
    output logic irq_error_o
);

  // ===========================================================================
  // Reset
  // ===========================================================================

  logic rst_n;

  dy_rst_sync u_rst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  // ===========================================================================
  // Channels
  // ===========================================================================

  typedef logic [CtuCoordWidth:0] row_count_t;
  typedef logic [MdWordSamples*Cfg.BitDepth-1:0] prune_word_t;

  // Job and static parameters
  dy_job_t                                                  job;
  dy_pic_geom_t                                             geom;
  dy_weights_t                                              weights;
  dy_thresh_set_t                                           thresh;
  dy_lambda_entry_t  [NumQpEntries-1:0]                     lambda;
  logic                                                     start;
  // BUSY reaches software through STATUS only
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                                     busy;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                                     job_done;
  logic                                                     pred_busy;
  logic                                                     axi_error;
  dy_addr_t                                                 axi_error_addr;

  // Bus ports before reset gating
  apb_rsp_t                                                 apb_rsp;
  axi_req_t                                                 axi_req;
  axis_req_t                                                syn_req;
  axis_req_t                                                rec_req;

  // Original stores
  logic              [    NumTiles-1:0]                     ctu_valid;
  dy_ctu_info_t      [    NumTiles-1:0]                     ctu_info;
  logic              [    NumTiles-1:0]                     ctu_release;
  logic              [    NumTiles-1:0]                     orig_region_ready;
  logic              [    NumTiles-1:0]                     orig_next_ready;
  logic              [    NumTiles-1:0]                     orig_region_release;
  logic                                                     md_req_valid;
  logic                                                     md_req_ready;
  dy_md_req_t                                               md_req;
  logic                                                     md_rsp_valid;
  dy_md_rsp_t                                               md_rsp;
  logic              [             1:0]                     rdo_orig_req_valid;
  dy_rdo_orig_req_t  [             1:0]                     rdo_orig_req;
  dy_rdo_orig_rsp_t  [             1:0]                     rdo_orig_rsp;

  // Mode pruner
  logic                                                     prune_claim_ready;
  logic                                                     prune_claim_valid;
  dy_tile_t                                                 prune_claim_tile;
  logic              [             3:0]                     prune_claim_width8;
  logic              [             3:0]                     prune_claim_height8;
  logic                                                     prune_wr_valid;
  logic              [             6:0]                     prune_wr_addr;
  logic                                                     prune_filled;
  logic              [    NumTiles-1:0]                     prune_ready;
  logic                                                     prune_rd_valid;
  dy_prune_rd_t                                             prune_rd;
  dy_prune_rsp_t                                            prune_rsp;
  prune_word_t                                              prune_wr_data;

  // Neighbor manager
  dy_ctu_ctx_t       [    NumTiles-1:0]                     ctu_ctx;
  logic              [    NumTiles-1:0]                     ctu_start;
  logic                                                     open_valid;
  logic                                                     open_ready;
  dy_nbr_open_t                                             open;
  logic              [    NumTiles-1:0]                     open_done;
  logic                                                     ref_req_valid;
  dy_ref_req_t                                              ref_req;
  dy_ref_set_t                                              ref_rsp;
  logic              [    NumTiles-1:0][NumLevels-1:0][2:0] cand_num;
  logic                                                     commit_valid;
  logic                                                     commit_ready;
  dy_nbr_commit_t                                           commit;

  // Predictor
  logic                                                     pass_valid;
  logic                                                     pass_ready;
  dy_pass_t                                                 pass;
  logic                                                     pass_done_valid;
  dy_pass_t                                                 pass_done;
  logic                                                     rmd_valid;
  dy_rmd_rsp_t                                              rmd;
  logic                                                     pred_wr_valid;
  dy_pred_wr_t                                              pred_wr;

  // RDO datapath
  logic              [    RdoLanes-1:0]                     rdo_req_valid;
  logic              [    RdoLanes-1:0]                     rdo_req_ready;
  dy_rdo_req_t       [    RdoLanes-1:0]                     rdo_req;
  logic              [    RdoLanes-1:0]                     rdo_data_valid;
  dy_rdo_data_t      [    RdoLanes-1:0]                     rdo_data;
  logic              [    RdoLanes-1:0]                     rdo_rsp_valid;
  dy_rdo_rsp_t       [    RdoLanes-1:0]                     rdo_rsp;

  // Region hand-off
  logic                                                     out_region_valid;
  logic                                                     out_region_ready;
  dy_region_info_t                                          out_region;
  logic                                                     region_free_valid;
  dy_tile_t                                                 region_free_tile;
  logic                                                     region_free_buffer;
  logic                                                     region_rd_valid;
  dy_region_rd_t                                            region_rd;
  dy_region_rd_rsp_t                                        region_rd_rsp;

  // Lead between tiles
  row_count_t        [    NumTiles-1:0]                     rows_done;

  // ===========================================================================
  // Registers
  // ===========================================================================

  dy_regs #(
      .Cfg      (Cfg),
      .apb_req_t(apb_req_t),
      .apb_rsp_t(apb_rsp_t)
  ) u_regs (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .apb_req_i       (apb_req_i),
      .apb_rsp_o       (apb_rsp),
      .job_o           (job),
      .geom_o          (geom),
      .weights_o       (weights),
      .thresh_o        (thresh),
      .lambda_o        (lambda),
      .start_o         (start),
      .busy_o          (busy),
      .job_done_i      (job_done),
      .pred_busy_i     (pred_busy),
      .axi_error_i     (axi_error),
      .axi_error_addr_i(axi_error_addr),
      .irq_done_o      (irq_done_o),
      .irq_error_o     (irq_error_o)
  );

  // ===========================================================================
  // Fetch
  // ===========================================================================

  dy_fetch #(
      .Cfg      (Cfg),
      .axi_req_t(axi_req_t),
      .axi_rsp_t(axi_rsp_t)
  ) u_fetch (
      .clk_i                (clk_i),
      .rst_ni               (rst_n),
      .job_i                (job),
      .geom_i               (geom),
      .start_i              (start),
      .axi_req_o            (axi_req),
      .axi_rsp_i            (axi_rsp_i),
      .ctu_valid_o          (ctu_valid),
      .ctu_info_o           (ctu_info),
      .ctu_release_i        (ctu_release),
      .prune_claim_ready_i  (prune_claim_ready),
      .prune_claim_valid_o  (prune_claim_valid),
      .prune_claim_tile_o   (prune_claim_tile),
      .prune_claim_width8_o (prune_claim_width8),
      .prune_claim_height8_o(prune_claim_height8),
      .prune_wr_valid_o     (prune_wr_valid),
      .prune_wr_addr_o      (prune_wr_addr),
      .prune_wr_data_o      (prune_wr_data),
      .prune_filled_o       (prune_filled),
      .prune_ready_i        (prune_ready),
      .orig_region_ready_o  (orig_region_ready),
      .orig_next_ready_o    (orig_next_ready),
      .orig_region_release_i(orig_region_release),
      .md_req_valid_i       (md_req_valid),
      .md_req_ready_o       (md_req_ready),
      .md_req_i             (md_req),
      .md_rsp_valid_o       (md_rsp_valid),
      .md_rsp_o             (md_rsp),
      .rdo_orig_req_valid_i (rdo_orig_req_valid),
      .rdo_orig_req_i       (rdo_orig_req),
      .rdo_orig_rsp_o       (rdo_orig_rsp),
      .axi_error_o          (axi_error),
      .axi_error_addr_o     (axi_error_addr)
  );

  // ===========================================================================
  // Mode pruner
  // ===========================================================================

  dy_pruner #(
      .Cfg     (Cfg),
      .rd_req_t(dy_prune_rd_t),
      .rd_rsp_t(dy_prune_rsp_t)
  ) u_pruner (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .start_i        (start),
      .claim_ready_o  (prune_claim_ready),
      .claim_valid_i  (prune_claim_valid),
      .claim_tile_i   (prune_claim_tile),
      .claim_width8_i (prune_claim_width8),
      .claim_height8_i(prune_claim_height8),
      .wr_valid_i     (prune_wr_valid),
      .wr_addr_i      (prune_wr_addr),
      .wr_data_i      (prune_wr_data),
      .filled_i       (prune_filled),
      .ctu_ready_o    (prune_ready),
      .ctu_done_i     (ctu_release),
      .rd_valid_i     (prune_rd_valid),
      .rd_i           (prune_rd),
      .rd_rsp_o       (prune_rsp)
  );

  // ===========================================================================
  // Neighbor manager
  // ===========================================================================

  dy_neighbor #(
      .Cfg(Cfg)
  ) u_neighbor (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .job_i          (job),
      .geom_i         (geom),
      .start_i        (start),
      .ctu_ctx_i      (ctu_ctx),
      .ctu_start_i    (ctu_start),
      .open_valid_i   (open_valid),
      .open_ready_o   (open_ready),
      .open_i         (open),
      .open_done_o    (open_done),
      .ref_req_valid_i(ref_req_valid),
      .ref_req_i      (ref_req),
      .ref_rsp_o      (ref_rsp),
      .cand_num_o     (cand_num),
      .prune_valid_o  (prune_rd_valid),
      .prune_rd_o     (prune_rd),
      .prune_rsp_i    (prune_rsp),
      .commit_valid_i (commit_valid),
      .commit_ready_o (commit_ready),
      .commit_i       (commit)
  );

  // ===========================================================================
  // Predictor
  // ===========================================================================

  dy_pred #(
      .Cfg(Cfg)
  ) u_pred (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .ctu_ctx_i        (ctu_ctx),
      .weights_i        (weights),
      .pass_valid_i     (pass_valid),
      .pass_ready_o     (pass_ready),
      .pass_i           (pass),
      .ref_req_valid_o  (ref_req_valid),
      .ref_req_o        (ref_req),
      .ref_rsp_i        (ref_rsp),
      .md_req_valid_o   (md_req_valid),
      .md_req_ready_i   (md_req_ready),
      .md_req_o         (md_req),
      .md_rsp_valid_i   (md_rsp_valid),
      .md_rsp_i         (md_rsp),
      .pred_wr_valid_o  (pred_wr_valid),
      .pred_wr_o        (pred_wr),
      .rmd_valid_o      (rmd_valid),
      .rmd_o            (rmd),
      .pass_done_valid_o(pass_done_valid),
      .pass_done_o      (pass_done),
      .busy_o           (pred_busy)
  );

  // ===========================================================================
  // RDO datapath
  // ===========================================================================

  dy_rdo #(
      .Cfg(Cfg)
  ) u_rdo (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .weights_i       (weights),
      .pred_wr_valid_i (pred_wr_valid),
      .pred_wr_i       (pred_wr),
      .req_valid_i     (rdo_req_valid),
      .req_ready_o     (rdo_req_ready),
      .req_i           (rdo_req),
      .orig_req_valid_o(rdo_orig_req_valid),
      .orig_req_o      (rdo_orig_req),
      .orig_rsp_i      (rdo_orig_rsp),
      .data_valid_o    (rdo_data_valid),
      .data_o          (rdo_data),
      .rsp_valid_o     (rdo_rsp_valid),
      .rsp_o           (rdo_rsp)
  );

  // ===========================================================================
  // Quadtree controller
  // ===========================================================================

  dy_quadtree #(
      .Cfg(Cfg)
  ) u_quadtree (
      .clk_i                (clk_i),
      .rst_ni               (rst_n),
      .job_i                (job),
      .geom_i               (geom),
      .weights_i            (weights),
      .thresh_i             (thresh),
      .lambda_i             (lambda),
      .start_i              (start),
      .rows_done_i          (rows_done),
      .ctu_valid_i          (ctu_valid),
      .ctu_info_i           (ctu_info),
      .ctu_release_o        (ctu_release),
      .orig_region_ready_i  (orig_region_ready),
      .orig_next_ready_i    (orig_next_ready),
      .orig_region_release_o(orig_region_release),
      .ctu_ctx_o            (ctu_ctx),
      .ctu_start_o          (ctu_start),
      .open_valid_o         (open_valid),
      .open_ready_i         (open_ready),
      .open_o               (open),
      .open_done_i          (open_done),
      .cand_num_i           (cand_num),
      .commit_valid_o       (commit_valid),
      .commit_ready_i       (commit_ready),
      .commit_o             (commit),
      .pass_valid_o         (pass_valid),
      .pass_ready_i         (pass_ready),
      .pass_o               (pass),
      .pass_done_valid_i    (pass_done_valid),
      .pass_done_i          (pass_done),
      .rmd_valid_i          (rmd_valid),
      .rmd_i                (rmd),
      .rdo_req_valid_o      (rdo_req_valid),
      .rdo_req_ready_i      (rdo_req_ready),
      .rdo_req_o            (rdo_req),
      .rdo_data_valid_i     (rdo_data_valid),
      .rdo_data_i           (rdo_data),
      .rdo_rsp_valid_i      (rdo_rsp_valid),
      .rdo_rsp_i            (rdo_rsp),
      .out_region_valid_o   (out_region_valid),
      .out_region_ready_i   (out_region_ready),
      .out_region_o         (out_region),
      .region_free_valid_i  (region_free_valid),
      .region_free_tile_i   (region_free_tile),
      .region_free_buffer_i (region_free_buffer),
      .region_rd_valid_i    (region_rd_valid),
      .region_rd_i          (region_rd),
      .region_rd_rsp_o      (region_rd_rsp)
  );

  // ===========================================================================
  // Packer
  // ===========================================================================

  dy_packer #(
      .Cfg       (Cfg),
      .axis_req_t(axis_req_t),
      .axis_rsp_t(axis_rsp_t)
  ) u_packer (
      .clk_i               (clk_i),
      .rst_ni              (rst_n),
      .job_i               (job),
      .geom_i              (geom),
      .start_i             (start),
      .out_region_valid_i  (out_region_valid),
      .out_region_ready_o  (out_region_ready),
      .out_region_i        (out_region),
      .region_free_valid_o (region_free_valid),
      .region_free_tile_o  (region_free_tile),
      .region_free_buffer_o(region_free_buffer),
      .region_rd_valid_o   (region_rd_valid),
      .region_rd_o         (region_rd),
      .region_rd_rsp_i     (region_rd_rsp),
      .syn_req_o           (syn_req),
      .syn_rsp_i           (syn_rsp_i),
      .rec_req_o           (rec_req),
      .rec_rsp_i           (rec_rsp_i),
      .rows_done_o         (rows_done),
      .job_done_o          (job_done)
  );

  // ===========================================================================
  // Port gating in reset
  // ===========================================================================

  // The units already hold these low in reset. The gates make the rule hold
  // at the ports whatever a unit does with its reset.
  always_comb begin
    apb_rsp_o          = apb_rsp;
    apb_rsp_o.pready   = apb_rsp.pready && rst_n;

    axi_req_o          = axi_req;
    axi_req_o.ar_valid = axi_req.ar_valid && rst_n;
    axi_req_o.r_ready  = axi_req.r_ready && rst_n;

    syn_req_o          = syn_req;
    syn_req_o.tvalid   = syn_req.tvalid && rst_n;

    rec_req_o          = rec_req;
    rec_req_o.tvalid   = rec_req.tvalid && rst_n;
  end

`ifndef SYNTHESIS
  a_quiet_in_reset :
  assert property (@(posedge clk_i)
                                      !rst_n |-> !apb_rsp_o.pready && !axi_req_o.ar_valid &&
                                      !axi_req_o.r_ready && !syn_req_o.tvalid &&
                                      !rec_req_o.tvalid);
`endif

endmodule
