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
    input logic clk_i,
    input logic rst_ni,

    // Only the tag, the picture size and QP, and the geometry counts are needed
    /* verilator lint_off UNUSEDSIGNAL */
    input dy_job_t      job_i,
    input dy_pic_geom_t geom_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic         start_i,

    input  logic              out_region_valid_i,
    output logic              out_region_ready_o,
    input  dy_region_info_t   out_region_i,
    output logic              region_free_valid_o,
    output dy_tile_t          region_free_tile_o,
    output logic              region_free_buffer_o,
    output logic              region_rd_valid_o,
    output dy_region_rd_t     region_rd_o,
    input  dy_region_rd_rsp_t region_rd_rsp_i,

    output axis_req_t syn_req_o,
    input  axis_rsp_t syn_rsp_i,
    output axis_req_t rec_req_o,
    input  axis_rsp_t rec_rsp_i,

    output logic job_done_o
);

  // ===========================================================================
  // Sizes
  // ===========================================================================

  // Four tiles with two region buffers each
  // verilog_format: off
  localparam int unsigned MaxRegions    = 2 * NumTiles;
  localparam int unsigned PendingWidth  = $clog2(MaxRegions + 1);
  localparam int unsigned CtuCountWidth = 13;
  // verilog_format: on

  // The syntax of up to three regions waits for the CTU's last region, whose
  // split flags go into the CTU header. 208 beats per region at most.
  localparam int unsigned SpillDepth = 1024;

  typedef logic [PendingWidth-1:0] pending_t;
  typedef logic [CtuCountWidth-1:0] ctu_count_t;

  typedef struct packed {
    dy_tile_t tile;
    logic     buffer;
  } free_t;

  // ===========================================================================
  // Region intake
  // ===========================================================================

  logic                copy_ready;
  logic                rec_ready;
  logic                free_ready;
  logic [NumTiles-1:0] header_room;
  logic [NumTiles-1:0] end_room;
  logic                region_fire;

  assign out_region_ready_o = copy_ready && rec_ready && free_ready &&
                              end_room[out_region_i.tile] &&
                              (header_room[out_region_i.tile] || !out_region_i.last);
  assign region_fire = out_region_valid_i && out_region_ready_o;

  // ===========================================================================
  // Region store read port
  // ===========================================================================

  logic          copy_want;
  logic          copy_grant;
  dy_region_rd_t copy_rd;
  logic          rec_want;
  logic          rec_grant;
  dy_region_rd_t rec_rd;
  logic          copy_first_q;

  // Round robin between the two streams on a conflict
  assign copy_grant = copy_want && (!rec_want || copy_first_q);
  assign rec_grant  = rec_want && !copy_grant;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      copy_first_q <= 1'b0;
    end else if (copy_want && rec_want) begin
      copy_first_q <= !copy_first_q;
    end
  end

  assign region_rd_valid_o = copy_grant || rec_grant;
  assign region_rd_o       = copy_grant ? copy_rd : rec_rd;

  // ===========================================================================
  // Syntax path
  // ===========================================================================

  logic     [   NumTiles-1:0] spill_space;
  logic                       wr_valid;
  dy_tile_t                   wr_tile;
  logic     [StreamWidth-1:0] wr_data;
  logic                       wr_end;
  logic                       wr_last;

  dy_pack_copy u_copy (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .region_valid_i(region_fire),
      .region_ready_o(copy_ready),
      .region_i      (out_region_i),
      .rd_want_o     (copy_want),
      .rd_o          (copy_rd),
      .rd_grant_i    (copy_grant),
      .rd_rsp_i      (region_rd_rsp_i),
      .space_i       (spill_space),
      .wr_valid_o    (wr_valid),
      .wr_tile_o     (wr_tile),
      .wr_data_o     (wr_data),
      .wr_end_o      (wr_end),
      .wr_last_o     (wr_last)
  );

  dy_pack_syn #(
      .axis_req_t(axis_req_t),
      .axis_rsp_t(axis_rsp_t),
      .SpillDepth(SpillDepth)
  ) u_syn (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .job_tag_i    (job_i.job_tag),
      .geom_i       (geom_i),
      .start_i      (start_i),
      .region_fire_i(region_fire),
      .region_i     (out_region_i),
      .header_room_o(header_room),
      .end_room_o   (end_room),
      .wr_valid_i   (wr_valid),
      .wr_tile_i    (wr_tile),
      .wr_data_i    (wr_data),
      .wr_end_i     (wr_end),
      .wr_last_i    (wr_last),
      .space_o      (spill_space),
      .syn_req_o    (syn_req_o),
      .syn_rsp_i    (syn_rsp_i)
  );

  // ===========================================================================
  // Recon path
  // ===========================================================================

  logic rec_done;

  dy_pack_rec #(
      .Cfg       (Cfg),
      .axis_req_t(axis_req_t),
      .axis_rsp_t(axis_rsp_t)
  ) u_rec (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .job_tag_i     (job_i.job_tag),
      .width_i       (job_i.width),
      .height_i      (job_i.height),
      .pic_qp_i      (job_i.pic_qp),
      .start_i       (start_i),
      .region_valid_i(region_fire),
      .region_ready_o(rec_ready),
      .region_i      (out_region_i),
      .rd_want_o     (rec_want),
      .rd_o          (rec_rd),
      .rd_grant_i    (rec_grant),
      .rd_rsp_i      (region_rd_rsp_i),
      .done_o        (rec_done),
      .rec_req_o     (rec_req_o),
      .rec_rsp_i     (rec_rsp_i)
  );

  // ===========================================================================
  // Region buffer release
  // ===========================================================================

  // Both paths finish regions in intake order, so a region is released once
  // each path has finished one more region than has been released
  free_t                               free_in;
  // Occupancy is not needed, ready covers it
  /* verilator lint_off UNUSEDSIGNAL */
  logic     [$clog2(MaxRegions+1)-1:0] free_count;
  /* verilator lint_on UNUSEDSIGNAL */
  free_t                               free_head;
  logic                                free_valid;
  logic                                free_pop;
  logic                                copy_done;
  pending_t                            copy_pending_q;
  pending_t                            rec_pending_q;
  logic                                free_valid_q;
  free_t                               free_q;

  assign free_in.tile   = out_region_i.tile;
  assign free_in.buffer = out_region_i.buffer;
  assign copy_done      = wr_valid && wr_end;

  dy_fifo #(
      .data_t(free_t),
      .Depth (MaxRegions)
  ) u_free_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (region_fire),
      .in_ready_o (free_ready),
      .in_data_i  (free_in),
      .out_valid_o(free_valid),
      .out_ready_i(free_pop),
      .out_data_o (free_head),
      .count_o    (free_count)
  );

  assign free_pop = free_valid && (copy_pending_q != '0) && (rec_pending_q != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      copy_pending_q <= '0;
      rec_pending_q  <= '0;
      free_valid_q   <= 1'b0;
      free_q         <= '0;
    end else begin
      copy_pending_q <= copy_pending_q + pending_t'(copy_done) - pending_t'(free_pop);
      rec_pending_q  <= rec_pending_q + pending_t'(rec_done) - pending_t'(free_pop);
      free_valid_q   <= free_pop;
      if (free_pop) begin
        free_q <= free_head;
      end
    end
  end

  assign region_free_valid_o  = free_valid_q;
  assign region_free_tile_o   = free_q.tile;
  assign region_free_buffer_o = free_q.buffer;

  // ===========================================================================
  // Job completion
  // ===========================================================================

  logic       job_active_q;
  ctu_count_t ctu_total_q;
  ctu_count_t syn_ctus_q;
  ctu_count_t rec_ctus_q;
  logic       syn_ctu_end;
  logic       rec_ctu_end;
  logic       job_done_q;
  logic       all_sent;

  assign syn_ctu_end = syn_req_o.tvalid && syn_rsp_i.tready && syn_req_o.tlast;
  assign rec_ctu_end = rec_req_o.tvalid && rec_rsp_i.tready && rec_req_o.tlast;
  assign all_sent    = (syn_ctus_q == ctu_total_q) && (rec_ctus_q == ctu_total_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_active_q <= 1'b0;
      ctu_total_q  <= '0;
      syn_ctus_q   <= '0;
      rec_ctus_q   <= '0;
      job_done_q   <= 1'b0;
    end else begin
      job_done_q <= 1'b0;
      if (start_i) begin
        job_active_q <= 1'b1;
        ctu_total_q  <= ctu_count_t'(geom_i.pic_ctu_cols * geom_i.pic_ctu_rows);
        syn_ctus_q   <= '0;
        rec_ctus_q   <= '0;
      end else if (job_active_q) begin
        syn_ctus_q <= syn_ctus_q + ctu_count_t'(syn_ctu_end);
        rec_ctus_q <= rec_ctus_q + ctu_count_t'(rec_ctu_end);
        if (all_sent) begin
          job_active_q <= 1'b0;
          job_done_q   <= 1'b1;
        end
      end
    end
  end

  assign job_done_o = job_done_q;

`ifndef SYNTHESIS
  a_pending_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                                      (copy_pending_q <= pending_t'(MaxRegions)) &&
                                      (rec_pending_q <= pending_t'(MaxRegions)));
  a_done_has_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (copy_done || rec_done) |-> free_valid);
  a_one_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(copy_grant && rec_grant));
  a_region_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                                      out_region_valid_i && !out_region_ready_o |=>
                                      out_region_valid_i && $stable(
      out_region_i
  ));
  a_no_beat_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                                      syn_ctu_end || rec_ctu_end |-> job_active_q || start_i);
  a_last_ctu_flag :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                                      region_fire && out_region_i.ctu_last |->
                                      out_region_i.last);
  a_start_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> !job_active_q);
`endif

endmodule
