// =============================================================================
// dy_neighbor.sv : neighbor buffers, availability, reference capture
// =============================================================================

module dy_neighbor
  import dy_pkg::*;
#(
    parameter dy_cfg_t Cfg = DyCfg10bit
) (
    input logic clk_i,
    input logic rst_ni,

    input dy_job_t      job_i,
    input dy_pic_geom_t geom_i,
    input logic         start_i,

    input dy_ctu_ctx_t [NumTiles-1:0] ctu_ctx_i,
    input logic        [NumTiles-1:0] ctu_start_i,

    input  logic                        open_valid_i,
    output logic                        open_ready_o,
    input  dy_nbr_open_t                open_i,
    output logic         [NumTiles-1:0] open_done_o,

    input  logic        ref_req_valid_i,
    input  dy_ref_req_t ref_req_i,
    output dy_ref_set_t ref_rsp_o,

    output logic [NumTiles-1:0][NumLevels-1:0][2:0] cand_num_o,

    // Pruner modes of the blocks at a luma open, two cycles later
    output logic          prune_valid_o,
    output dy_prune_rd_t  prune_rd_o,
    input  dy_prune_rsp_t prune_rsp_i,

    input  logic           commit_valid_i,
    output logic           commit_ready_o,
    input  dy_nbr_commit_t commit_i
);

  // ===========================================================================
  // Sizes
  // ===========================================================================

  // verilog_format: off
  localparam int unsigned LumaSpan     = CtuSize;
  localparam int unsigned LumaAbove    = CtuSize + RegionSize;
  localparam int unsigned LumaGroups   = CtuSize / 4;
  localparam int unsigned LumaDiags    = 2 * LumaGroups - 1;
  localparam int unsigned ChromaSpan   = CtuSize / 2;
  localparam int unsigned ChromaAbove  = ChromaSpan + RegionSize / 2;
  localparam int unsigned ChromaGroups = ChromaSpan / 4;
  localparam int unsigned ChromaDiags  = 2 * ChromaGroups - 1;
  localparam int unsigned LoadSamples  = 32;
  // verilog_format: on

  // ===========================================================================
  // Declarations
  // ===========================================================================

  // Front end
  logic                                                              alive_q;
  logic                                                              held_valid_q;
  dy_nbr_open_t                                                      held_q;
  logic           [            1:0]                                  open_region;
  logic                                                              open_needs_switch;
  logic                                                              open_blocked;
  logic                                                              open_fire;
  logic                                                              switch_start;
  logic                                                              commit_fire;
  logic                                                              write_valid_q;
  dy_nbr_commit_t                                                    write_q;

  // CTU frames and above-row load
  logic                                                              line_idle;
  dy_tile_t                                                          switch_tile;
  logic                                                              switch_chroma;
  logic                                                              switch_fire;
  logic                                                              load_valid;
  dy_plane_e                                                         load_plane;
  logic           [            1:0]                                  load_part;
  dy_sample_t     [LoadSamples-1:0]                                  load_data;
  logic           [   NumTiles-1:0]                                  luma_pending;
  logic           [   NumTiles-1:0]                                  chroma_started;
  logic           [   NumTiles-1:0][           1:0]                  chroma_region;
  dy_ctu_coord_t  [   NumTiles-1:0]                                  luma_cx;
  dy_ctu_coord_t  [   NumTiles-1:0]                                  luma_cy;
  dy_ctu_coord_t  [   NumTiles-1:0]                                  chroma_cx;
  dy_ctu_coord_t  [   NumTiles-1:0]                                  chroma_cy;

  // Working buffers seen through the tile instances
  dy_sample_t     [   NumTiles-1:0][  LumaSpan-1:0]                  line_y;
  dy_sample_t     [   NumTiles-1:0][  LumaSpan-1:0]                  col_y;
  dy_sample_t     [   NumTiles-1:0][ LumaAbove-1:0]                  above_y;
  dy_sample_t     [   NumTiles-1:0][ LumaDiags-1:0]                  diag_y;
  dy_sample_t     [   NumTiles-1:0]                                  corner_y;
  dy_mode_t       [   NumTiles-1:0][LumaGroups-1:0]                  mode_line;
  dy_mode_t       [   NumTiles-1:0][LumaGroups-1:0]                  mode_col;
  dy_sample_t     [   NumTiles-1:0][           1:0][ ChromaSpan-1:0] line_c;
  dy_sample_t     [   NumTiles-1:0][           1:0][ ChromaSpan-1:0] col_c;
  dy_sample_t     [   NumTiles-1:0][           1:0][ChromaAbove-1:0] above_c;
  dy_sample_t     [   NumTiles-1:0][           1:0][ChromaDiags-1:0] diag_c;
  dy_sample_t     [   NumTiles-1:0][           1:0]                  corner_c;

  // Gather
  dy_sample_t     [   LumaSpan-1:0]                                  gather_left;
  dy_sample_t     [   LumaSpan-1:0]                                  gather_top;
  dy_sample_t     [            1:0]                                  gather_corner;
  logic           [ LumaGroups-1:0]                                  gather_avail_left;
  logic           [ LumaGroups-1:0]                                  gather_avail_top;
  logic                                                              gather_avail_corner;
  dy_mode_t                                                          gather_mode_a;
  dy_mode_t                                                          gather_mode_b;

  function automatic int unsigned groups_of(dy_level_t level);
    return 1 << level;
  endfunction

  // ===========================================================================
  // Front end
  // ===========================================================================

  // An accepted open waits in held_q, and both ready outputs come from
  // registers, to keep every input port off the outputs. A held open waits
  // while a commit of its tile is offered or being written, so the capture
  // sees the committed block.
  assign open_region = {held_q.y4[2], held_q.x4[2]};
  assign open_needs_switch = held_q.chroma
                           ? (!chroma_started[held_q.tile]
                              || (open_region < chroma_region[held_q.tile]))
                           : luma_pending[held_q.tile];
  assign open_blocked = (commit_valid_i && (commit_i.tile == held_q.tile))
                     || (write_valid_q && (write_q.tile == held_q.tile));

  assign open_ready_o = alive_q && !held_valid_q;
  assign open_fire = held_valid_q && line_idle && !open_needs_switch && !open_blocked;
  assign switch_start = held_valid_q && line_idle && open_needs_switch && !open_blocked;
  assign commit_ready_o = alive_q && line_idle;
  assign commit_fire = commit_valid_i && commit_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alive_q      <= 1'b0;
      held_valid_q <= 1'b0;
    end else begin
      alive_q <= 1'b1;
      if (open_valid_i && open_ready_o) begin
        held_valid_q <= 1'b1;
      end else if (open_fire) begin
        held_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (open_valid_i && open_ready_o) begin
      held_q <= open_i;
    end
  end

  // An accepted commit is written to the working buffers and the line buffer
  // from write_q in the next cycle, so the quadtree's commit select ends at
  // this register. It is loaded in every cycle to keep the handshake off its
  // data pins. A dependent open is captured two cycles after the commit's
  // accept at the earliest, after the write.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_valid_q <= 1'b0;
    end else begin
      write_valid_q <= commit_fire;
    end
  end

  always_ff @(posedge clk_i) begin
    write_q <= commit_i;
  end

  // The pruner read is repeated in every cycle in which a luma open is held,
  // and the answer to the read of the fire cycle is taken two cycles later.
  // Issuing it on the fire alone would put the commit port on the path to the
  // pruner.
  assign prune_valid_o   = held_valid_q && !held_q.chroma;
  assign prune_rd_o.tile = held_q.tile;
  assign prune_rd_o.x4   = held_q.x4;
  assign prune_rd_o.y4   = held_q.y4;

  // ===========================================================================
  // CTU frames and picture line buffer
  // ===========================================================================

  dy_nbr_line u_line (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .geom_i          (geom_i),
      .start_i         (start_i),
      .ctu_ctx_i       (ctu_ctx_i),
      .ctu_start_i     (ctu_start_i),
      .open_i          (held_q),
      .open_fire_i     (open_fire),
      .switch_start_i  (switch_start),
      .commit_fire_i   (write_valid_q),
      .commit_i        (write_q),
      .idle_o          (line_idle),
      .switch_tile_o   (switch_tile),
      .switch_chroma_o (switch_chroma),
      .switch_fire_o   (switch_fire),
      .load_valid_o    (load_valid),
      .load_plane_o    (load_plane),
      .load_part_o     (load_part),
      .load_data_o     (load_data),
      .luma_pending_o  (luma_pending),
      .chroma_started_o(chroma_started),
      .chroma_region_o (chroma_region),
      .luma_cx_o       (luma_cx),
      .luma_cy_o       (luma_cy),
      .chroma_cx_o     (chroma_cx),
      .chroma_cy_o     (chroma_cy)
  );

  // ===========================================================================
  // Working buffers
  // ===========================================================================

  for (genvar t = 0; t < NumTiles; t++) begin : g_tile
    dy_nbr_tile #(
        .LoadSamples(LoadSamples)
    ) u_tile (
        .clk_i          (clk_i),
        .commit_we_i    (write_valid_q && (write_q.tile == dy_tile_t'(t))),
        .commit_i       (write_q),
        .load_we_i      (load_valid && (switch_tile == dy_tile_t'(t))),
        .load_plane_i   (load_plane),
        .load_part_i    (load_part),
        .load_data_i    (load_data),
        .switch_luma_i  (switch_fire && !switch_chroma && (switch_tile == dy_tile_t'(t))),
        .switch_chroma_i(switch_fire && switch_chroma && (switch_tile == dy_tile_t'(t))),
        .line_y_o       (line_y[t]),
        .col_y_o        (col_y[t]),
        .above_y_o      (above_y[t]),
        .diag_y_o       (diag_y[t]),
        .corner_y_o     (corner_y[t]),
        .mode_line_o    (mode_line[t]),
        .mode_col_o     (mode_col[t]),
        .line_c_o       (line_c[t]),
        .col_c_o        (col_c[t]),
        .above_c_o      (above_c[t]),
        .diag_c_o       (diag_c[t]),
        .corner_c_o     (corner_c[t])
    );
  end

  // ===========================================================================
  // Gather at open
  // ===========================================================================

  dy_nbr_gather u_gather (
      .open_i        (held_q),
      .width_i       (job_i.width),
      .height_i      (job_i.height),
      .ctu_x_i       (held_q.chroma ? chroma_cx[held_q.tile] : luma_cx[held_q.tile]),
      .ctu_y_i       (held_q.chroma ? chroma_cy[held_q.tile] : luma_cy[held_q.tile]),
      .tile_first_i  (geom_i.tile[held_q.tile].first_col),
      .tile_end_i    (7'(geom_i.tile[held_q.tile].first_col) + geom_i.tile[held_q.tile].num_cols),
      .line_y_i      (line_y[held_q.tile]),
      .col_y_i       (col_y[held_q.tile]),
      .above_y_i     (above_y[held_q.tile]),
      .diag_y_i      (diag_y[held_q.tile]),
      .corner_y_i    (corner_y[held_q.tile]),
      .mode_line_i   (mode_line[held_q.tile]),
      .mode_col_i    (mode_col[held_q.tile]),
      .line_c_i      (line_c[held_q.tile]),
      .col_c_i       (col_c[held_q.tile]),
      .above_c_i     (above_c[held_q.tile]),
      .diag_c_i      (diag_c[held_q.tile]),
      .corner_c_i    (corner_c[held_q.tile]),
      .left_o        (gather_left),
      .top_o         (gather_top),
      .corner_o      (gather_corner),
      .avail_left_o  (gather_avail_left),
      .avail_top_o   (gather_avail_top),
      .avail_corner_o(gather_avail_corner),
      .mode_a_o      (gather_mode_a),
      .mode_b_o      (gather_mode_b)
  );

  // ===========================================================================
  // Reference sets and candidate lists
  // ===========================================================================

  dy_nbr_refs #(
      .Cfg(Cfg)
  ) u_refs (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .open_fire_i    (open_fire),
      .open_i         (held_q),
      .left_i         (gather_left),
      .top_i          (gather_top),
      .corner_i       (gather_corner),
      .avail_left_i   (gather_avail_left),
      .avail_top_i    (gather_avail_top),
      .avail_corner_i (gather_avail_corner),
      .mode_a_i       (gather_mode_a),
      .mode_b_i       (gather_mode_b),
      .prune_rsp_i    (prune_rsp_i),
      .open_done_o    (open_done_o),
      .cand_num_o     (cand_num_o),
      .ref_req_valid_i(ref_req_valid_i),
      .ref_req_i      (ref_req_i),
      .ref_rsp_o      (ref_rsp_o)
  );

  // ===========================================================================
  // Unused inputs
  // ===========================================================================

  logic unused_inputs;
  assign unused_inputs = ^{job_i.luma_base, job_i.cb_base, job_i.cr_base, job_i.luma_stride,
                           job_i.chroma_stride, job_i.tile_cols, job_i.pic_qp, job_i.qpmap_base,
                           job_i.qpmap_en, job_i.job_tag};

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // verilog_format: off
  logic open_aligned;
  logic commit_aligned;

  assign open_aligned   = ((open_i.x4 | open_i.y4)
                        & dy_pos_t'(groups_of(open_i.level) - 1)) == '0;
  assign commit_aligned = ((commit_i.x4 | commit_i.y4)
                        & dy_pos_t'(groups_of(commit_i.level) - 1)) == '0;

  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  // Handshakes
  a_open_stable   : assert property (open_valid_i && !open_ready_o
                                     |=> open_valid_i && $stable(open_i));
  a_commit_stable : assert property (commit_valid_i && !commit_ready_o
                                     |=> commit_valid_i && $stable(commit_i));

  // One capture per tile at a time
  a_open_one_per_tile : assert property (open_valid_i |-> !open_done_o[open_i.tile]);

  // A held open is never captured beside a commit of its tile
  a_held_after_commit : assert property (open_fire
                                         |-> !(commit_fire && (commit_i.tile == held_q.tile)));
  a_held_after_write  : assert property (open_fire
                                         |-> !(write_valid_q && (write_q.tile == held_q.tile)));

  // Opens and commits stay inside the CTU and aligned to their size
  a_open_luma   : assert property (open_valid_i && !open_i.chroma |-> open_aligned);
  a_open_chroma : assert property (open_valid_i && open_i.chroma
                                   |-> open_aligned && (open_i.level <= Level16)
                                       && (open_i.x4 < 4'(ChromaGroups))
                                       && (open_i.y4 < 4'(ChromaGroups)));
  a_commit_luma   : assert property (commit_valid_i && (commit_i.plane == PlaneY)
                                     |-> commit_aligned);
  a_commit_chroma : assert property (commit_valid_i && (commit_i.plane != PlaneY)
                                     |-> commit_aligned && (commit_i.level <= Level16)
                                         && (commit_i.x4 < 4'(ChromaGroups))
                                         && (commit_i.y4 < 4'(ChromaGroups)));
  // verilog_format: on
`endif

endmodule
