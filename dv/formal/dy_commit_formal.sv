// =============================================================================
// dy_commit_formal.sv : proof harness of passes against neighbor commits
// =============================================================================

module dy_commit_formal
  import dy_pkg::*;
#(
    parameter  dy_cfg_t     Cfg    = DyCfg10bit,
    localparam int unsigned NumReq = NumLevels
) (
    input logic clk_i,
    input logic rst_ni,

    // Job settings
    input dy_pic_dim_t    width_i,
    input dy_pic_dim_t    height_i,
    input dy_ctu_ctx_t    ctx_i,
    input dy_weights_t    weights_i,
    input dy_thresh_set_t thresh_i,
    input dy_cost_t       split_cost_i,
    input dy_cost_t       part_cost_i,

    // Watched block
    input dy_pos_t watch_x4_i,
    input dy_pos_t watch_y4_i,

    // Region sequencer and tile gate
    input logic region_go_i,
    input logic luma_gate_i,

    // Neighbor manager
    input logic                      open_ready_i,
    input logic                      capture_wait_i,
    input logic [NumLevels-1:0][2:0] cand_num_i,
    input logic                      commit_ready_i,

    // Predictor and RDO
    input logic                        pass_ready_i,
    input logic                        pass_done_valid_i,
    input dy_pass_t                    pass_done_i,
    input logic                        rmd_valid_i,
    input dy_rmd_rsp_t                 rmd_i,
    input logic        [NumLevels-1:0] rdo_req_ready_i,
    input logic        [ RdoLanes-1:0] rdo_rsp_valid_i,
    input dy_rdo_rsp_t [ RdoLanes-1:0] rdo_rsp_i,

    // Held sets
    input logic      copy_ready_i,
    input logic      retire_i,
    input dy_level_t retire_level_i,
    input logic      retire_bank_i
);

  // ===========================================================================
  // Region sequence of the one CTU at the picture origin
  // ===========================================================================

  logic [2:0] region_q;
  logic       walk_busy_q;
  logic       region_present;
  logic       region_start;
  logic       region_done;

  assign region_present = ({region_q[0], 5'b0} < width_i) && ({region_q[1], 5'b0} < height_i)
                       && !region_q[2];
  assign region_start = region_go_i && !walk_busy_q && region_present;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      region_q    <= '0;
      walk_busy_q <= 1'b0;
    end else begin
      if (region_start) begin
        walk_busy_q <= 1'b1;
      end else if (region_done) begin
        walk_busy_q <= 1'b0;
        region_q    <= region_q + 3'd1;
      end else if (!walk_busy_q && !region_present && !region_q[2]) begin
        region_q <= region_q + 3'd1;
      end
    end
  end

  // ===========================================================================
  // Luma walk of tile 0 and the scheduler
  // ===========================================================================

  logic                                            open_valid;
  dy_nbr_open_t                                    open;
  logic                                            open_fire;
  logic                                            open_held_q;
  logic                                            open_done_q;
  logic                                            commit_valid;
  dy_nbr_commit_t                                  commit;
  logic                                            commit_fire;
  logic           [NumLevels-1:0]                  walk_pass_valid;
  dy_pass_t       [NumLevels-1:0]                  walk_pass;
  logic           [NumLevels-1:0][       1:0]      walk_pass_class;
  logic           [NumLevels-1:0]                  walk_pass_burst;
  logic           [ NumTiles-1:0][NumReq-1:0]      req_valid;
  dy_pass_t       [ NumTiles-1:0][NumReq-1:0]      req_pass;
  logic           [ NumTiles-1:0][NumReq-1:0][1:0] req_class;
  logic           [ NumTiles-1:0][NumReq-1:0]      req_burst;
  logic           [ NumTiles-1:0][NumReq-1:0]      grant;
  logic                                            pass_valid;
  dy_pass_t                                        pass;

  /* verilator lint_off PINCONNECTEMPTY */
  dy_qt_walk #(
      .Cfg (Cfg),
      .Tile(0)
  ) u_walk (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .start_i          (1'b0),
      .region_start_i   (region_start),
      .region_i         (region_q[1:0]),
      .region_done_o    (region_done),
      .ctu_px_i         ('0),
      .ctu_py_i         ('0),
      .width_i          (width_i),
      .height_i         (height_i),
      .ctx_i            (ctx_i),
      .weights_i        (weights_i),
      .thresh_i         (thresh_i),
      .split_cost_i     (split_cost_i),
      .part_cost_i      (part_cost_i),
      .luma_gate_i      (luma_gate_i),
      .open_valid_o     (open_valid),
      .open_ready_i     (open_ready_i),
      .open_o           (open),
      .open_done_i      (open_done_q),
      .cand_num_i       (cand_num_i),
      .commit_valid_o   (commit_valid),
      .commit_ready_i   (commit_ready_i),
      .commit_o         (commit),
      .edge_set_o       (),
      .pass_valid_o     (walk_pass_valid),
      .pass_o           (walk_pass),
      .pass_class_o     (walk_pass_class),
      .pass_burst_o     (walk_pass_burst),
      .pass_grant_i     (grant[0]),
      .pass_done_valid_i(pass_done_valid_i),
      .pass_done_i      (pass_done_i),
      .rmd_valid_i      (rmd_valid_i),
      .rmd_i            (rmd_i),
      .rdo_req_valid_o  (),
      .rdo_req_ready_i  (rdo_req_ready_i),
      .rdo_req_o        (),
      .rdo_rsp_valid_i  (rdo_rsp_valid_i),
      .rdo_rsp_i        (rdo_rsp_i),
      .epoch_o          (),
      .collect_o        (),
      .bank_o           (),
      .copy_valid_o     (),
      .copy_ready_i     (copy_ready_i),
      .copy_set_o       (),
      .copy_level_o     (),
      .copy_x4_o        (),
      .copy_y4_o        (),
      .retire_i         (retire_i),
      .retire_level_i   (retire_level_i),
      .retire_bank_i    (retire_bank_i),
      .split_o          (),
      .unsplit_o        (),
      .level_o          (),
      .node16_o         (),
      .node_blk_o       (),
      .mode_o           (),
      .cbf_o            (),
      .mpm_flag_o       (),
      .mpm_idx_o        (),
      .rem_o            (),
      .pu_mode_o        (),
      .pu_cbf_o         (),
      .pu_flag_o        (),
      .pu_idx_o         (),
      .pu_rem_o         ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign open_fire   = open_valid && open_ready_i;
  assign commit_fire = commit_valid && commit_ready_i;

  // An accepted open is held for one cycle or more, as long as
  // capture_wait_i keeps it there, and its done follows the capture
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_held_q <= 1'b0;
      open_done_q <= 1'b0;
    end else begin
      open_done_q <= open_held_q && !capture_wait_i;
      if (open_fire) begin
        open_held_q <= 1'b1;
      end else if (!capture_wait_i) begin
        open_held_q <= 1'b0;
      end
    end
  end

  // Tiles 1 to 3 stay idle
  always_comb begin
    req_valid = '0;
    req_pass = '0;
    req_class = '0;
    req_burst = '0;
    req_valid[0] = walk_pass_valid;
    req_pass[0] = walk_pass;
    req_class[0] = walk_pass_class;
    req_burst[0] = walk_pass_burst;
  end

`ifdef COMMIT_WALK
  assign grant      = '0;
  assign pass_valid = 1'b0;
  assign pass       = '0;
`else
  dy_sched #(
      .NumReq(NumReq)
  ) u_sched (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .start_i      (1'b0),
      .req_valid_i  (req_valid),
      .req_pass_i   (req_pass),
      .req_class_i  (req_class),
      .req_burst_i  (req_burst),
      .grant_o      (grant),
      .open_fire_i  (open_fire),
      .open_tile_i  (open.tile),
      .open_level_i (open.level),
      .open_chroma_i(open.chroma),
      .open_done_i  ({3'b000, open_done_q}),
      .pass_valid_o (pass_valid),
      .pass_ready_i (pass_ready_i),
      .pass_o       (pass)
  );
`endif

  // ===========================================================================
  // Watched block
  // ===========================================================================

  // One 4x4 luma block of the CTU, chosen freely and held, stands for every
  // block. Its bit is set when a commit covering it is accepted by the
  // neighbor manager, and the working buffers hold it from the next cycle.
  logic committed_q;

  function automatic logic [7:0] zscan(dy_pos_t x4, dy_pos_t y4);
    return {y4[3], x4[3], y4[2], x4[2], y4[1], x4[1], y4[0], x4[0]};
  endfunction

  function automatic logic covers(dy_nbr_commit_t c, dy_pos_t x4, dy_pos_t y4);
    return ((x4 >> c.level) == (c.x4 >> c.level)) && ((y4 >> c.level) == (c.y4 >> c.level));
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      committed_q <= 1'b0;
    end else if (commit_fire && (commit.plane == PlaneY) && covers(
            commit, watch_x4_i, watch_y4_i
        )) begin
      committed_q <= 1'b1;
    end
  end

  // ===========================================================================
  // Neighbor blocks read by a PU
  // ===========================================================================

  // The left column and top row of 2N samples and the corner, where the
  // block lies in the CTU and the picture and precedes the PU in z-scan order
  function automatic logic reads(dy_pos_t x4, dy_pos_t y4, dy_level_t level, dy_pos_t bx4,
                                 dy_pos_t by4, dy_pic_dim_t width, dy_pic_dim_t height);
    logic [5:0] span;
    logic [5:0] bx;
    logic [5:0] by;
    logic       left;
    logic       top;
    span = 6'd2 << level;
    bx   = 6'(bx4);
    by   = 6'(by4);
    left = (bx + 6'd1 == 6'(x4)) && (by + 6'd1 >= 6'(y4)) && (by < 6'(y4) + span);
    top  = (by + 6'd1 == 6'(y4)) && (bx + 6'd1 >= 6'(x4)) && (bx < 6'(x4) + span);
    return (left || top) && (zscan(
        bx4, by4
    ) < zscan(
        x4, y4
    )) && (dy_pic_dim_t'({bx4, 2'b00}) < width) && (dy_pic_dim_t'({by4, 2'b00}) < height);
  endfunction

  logic open_reads;
  logic pass_reads;

  assign open_reads = reads(
      open.x4, open.y4, open.level, watch_x4_i, watch_y4_i, width_i, height_i
  );
  assign pass_reads = reads(
      pass.x4, pass.y4, pass.level, watch_x4_i, watch_y4_i, width_i, height_i
  );

  // Position of the PU whose reference set each luma slot holds
  dy_pos_t [NumLevels-1:0] slot_x4_q;
  dy_pos_t [NumLevels-1:0] slot_y4_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_x4_q <= '0;
      slot_y4_q <= '0;
    end else if (open_fire) begin
      for (int l = 0; l < NumLevels; l++) begin
        if (l <= int'(open.level)) begin
          slot_x4_q[l] <= open.x4;
          slot_y4_q[l] <= open.y4;
        end
      end
    end
  end

  // The neighbor manager writes the slots of a capture in the cycle after
  // its open_done, so a slot is readable from two cycles after open_done
  dy_level_t                 done_level_q;
  dy_level_t                 write_level_q;
  logic                      slot_write_q;
  logic      [NumLevels-1:0] slot_written_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_level_q   <= Level4;
      write_level_q  <= Level4;
      slot_write_q   <= 1'b0;
      slot_written_q <= '0;
    end else begin
      if (open_fire) begin
        done_level_q <= open.level;
      end
      write_level_q <= done_level_q;
      slot_write_q  <= open_done_q;
      for (int l = 0; l < NumLevels; l++) begin
        if (slot_write_q && (l <= int'(write_level_q))) begin
          slot_written_q[l] <= 1'b1;
        end
        if (open_fire && (l <= int'(open.level))) begin
          slot_written_q[l] <= 1'b0;
        end
      end
    end
  end

  // ===========================================================================
  // Environment
  // ===========================================================================

  logic        started_q = 1'b0;
  dy_pic_dim_t width_q;
  dy_pic_dim_t height_q;
  dy_pos_t     watch_x4_q;
  dy_pos_t     watch_y4_q;

  always @(posedge clk_i) begin
    started_q  <= 1'b1;
    width_q    <= width_i;
    height_q   <= height_i;
    watch_x4_q <= watch_x4_i;
    watch_y4_q <= watch_y4_i;
  end

  // Reset in the first cycle, then one picture of at most one CTU whose
  // sides are multiples of 8. Thresholds and flag costs may change in any
  // cycle, which covers every fixed setting.
  always @* begin
    if (!started_q) begin
      assume (!rst_ni);
    end else begin
      assume (rst_ni);
      assume (width_i == width_q);
      assume (height_i == height_q);
      assume (watch_x4_i == watch_x4_q);
      assume (watch_y4_i == watch_y4_q);
    end
    assume (width_i[2:0] == '0);
    assume (height_i[2:0] == '0);
    assume (width_i != '0 && width_i <= dy_pic_dim_t'(CtuSize));
    assume (height_i != '0 && height_i <= dy_pic_dim_t'(CtuSize));
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  logic pass_start;

  assign pass_start = pass_valid && pass_ready_i;

  always @* begin
    if (started_q && rst_ni) begin
      // A capture reads only committed blocks
      p_open_reads : assert (!open_fire || !open_reads || committed_q);
      // The walk never opens while its own commit is offered
      p_open_commit : assert (!(open_valid && commit_valid));
`ifndef COMMIT_WALK
      // A pass starts only once every block its reference set reads is committed
      p_pass_reads : assert (!pass_start || !pass_reads || committed_q);
      // and from the slot captured for its own PU
      p_pass_slot :
      assert (!pass_start || ((pass.x4 == slot_x4_q[pass.level])
                              && (pass.y4 == slot_y4_q[pass.level])));
      // after that slot has been written
      p_pass_written : assert (!pass_start || slot_written_q[pass.level]);
`endif
    end
  end

  // ===========================================================================
  // Walk invariants
  // ===========================================================================

  // The committed prefix in z-scan order is bounded below by the walk's
  // position, and the open node stack nests. Both are stated on the walk's
  // registers so that the induction closes.
  localparam logic [3:0] StIdle = 4'd0;
  localparam logic [3:0] StOpen = 4'd1;
  localparam logic [3:0] StOpenWait = 4'd2;
  localparam logic [3:0] StPuWait = 4'd3;
  localparam logic [3:0] StPuFinish = 4'd4;
  localparam logic [3:0] StAdvance = 4'd5;
  localparam logic [3:0] StResolve = 4'd6;
  localparam logic [3:0] StDrain = 4'd7;
  localparam logic [3:0] StNodeFinish = 4'd8;
  localparam logic [3:0] StUp = 4'd9;

  logic      [          3:0]      walk_state;
  dy_level_t                      walk_act;
  dy_level_t                      walk_open_level;
  logic                           walk_sent;
  logic      [NumLevels-1:0][8:0] node_z;
  logic      [NumLevels-1:0][8:0] node_size;
  logic      [NumLevels-1:0][1:0] node_child;
  logic      [NumLevels-1:0]      node_open;
  logic      [          8:0]      open_z;
  logic      [          8:0]      frontier;
  logic      [NumLevels-1:0]      nested;
  logic      [NumLevels-1:0]      aligned;
  logic                           open_in_parent;
  logic      [NumLevels-1:0]      nested_needed;
  logic      [NumLevels-1:0]      closed_needed;
  logic                           watch_in_picture;
  logic      [          8:0]      watch_z;

  assign walk_state = u_walk.state_q;
  assign walk_act = u_walk.act_q;
  assign walk_open_level = u_walk.open_level_q;
  assign walk_sent = u_walk.commit_sent_q;
  assign open_z = 9'(zscan(u_walk.open_x4_q, u_walk.open_y4_q));
  assign watch_z = 9'(zscan(watch_x4_i, watch_y4_i));
  assign watch_in_picture = (dy_pic_dim_t'({watch_x4_i, 2'b00}) < width_i)
                         && (dy_pic_dim_t'({watch_y4_i, 2'b00}) < height_i);

  always_comb begin
    for (int l = 0; l < NumLevels; l++) begin
      node_z[l]     = 9'(zscan(u_walk.node_x4_q[l], u_walk.node_y4_q[l]));
      node_size[l]  = 9'd1 << (2 * l);
      node_child[l] = u_walk.node_child_q[l];
      node_open[l]  = u_walk.node_open_q[l];
      aligned[l]    = ((u_walk.node_x4_q[l] | u_walk.node_y4_q[l]) & dy_pos_t'((1 << l) - 1)) == '0;
    end
    // The 4x4 index is kept in both of the two lowest child counters
    nested[0] = (node_child[0] == node_child[1]) && (node_z[0] == node_z[1] + 9'(node_child[1]));
    for (int l = 1; l < NumLevels - 1; l++) begin
      nested[l] = node_z[l] == node_z[l+1] + 9'(node_child[l+1]) * node_size[l];
    end
    nested[NumLevels-1] = (u_walk.node_x4_q[NumLevels-1] == dy_pos_t'({region_q[0], 3'b000}))
                       && (u_walk.node_y4_q[NumLevels-1] == dy_pos_t'({region_q[1], 3'b000}));
    for (int l = 0; l < NumLevels; l++) begin
      case (walk_state)
        StIdle:               nested_needed[l] = 1'b0;
        StOpen, StOpenWait:   nested_needed[l] = l > int'(walk_open_level);
        StPuWait, StPuFinish: nested_needed[l] = 1'b1;
        default:              nested_needed[l] = l >= int'(walk_act);
      endcase
      closed_needed[l] = (l >= 1) && (l < int'(walk_act))
                      && (walk_state inside {StAdvance, StResolve, StNodeFinish, StUp});
    end
    if (walk_open_level == Level32) begin
      open_in_parent = (u_walk.open_x4_q == dy_pos_t'({region_q[0], 3'b000}))
                    && (u_walk.open_y4_q == dy_pos_t'({region_q[1], 3'b000}));
    end else if (walk_open_level == Level4) begin
      open_in_parent = (node_child[0] == node_child[1])
                    && (open_z == node_z[1] + 9'(node_child[1]));
    end else begin
      open_in_parent = open_z == node_z[walk_open_level+1]
                              + 9'(node_child[walk_open_level+1]) * node_size[walk_open_level];
    end
  end

  always_comb begin
    case (walk_state)
      StOpen, StOpenWait: frontier = open_z;
      StPuWait: frontier = node_z[0];
      StPuFinish: frontier = node_z[0] + 9'(walk_sent);
      StAdvance:
      frontier = node_z[walk_act] + 9'(node_child[walk_act] + 3'd1) * node_size[walk_act-1];
      StResolve, StUp: frontier = node_z[walk_act] + node_size[walk_act];
      StDrain: frontier = node_z[walk_act];
      StNodeFinish: frontier = node_z[walk_act] + (walk_sent ? node_size[walk_act] : 9'd0);
      default: frontier = {region_q, 6'b0};
    endcase
  end

  always @* begin
    if (started_q && rst_ni) begin
      f_frontier : assert (!watch_in_picture || (watch_z >= frontier) || committed_q);
      f_busy : assert (walk_busy_q == (walk_state != StIdle));
      f_region : assert (!walk_busy_q || ((region_q[2] == 1'b0) && region_present));
      f_state : assert (walk_state <= StUp);
      f_sent : assert (walk_state inside {StPuFinish, StNodeFinish} || !walk_sent);
      f_nested : assert ((nested_needed & ~(nested & aligned)) == '0);
      f_closed : assert ((closed_needed & node_open) == '0);
      if (walk_state inside {StOpen, StOpenWait}) begin
        f_open_parent : assert (open_in_parent);
        f_open_aligned :
        assert (((u_walk.open_x4_q | u_walk.open_y4_q)
                 & dy_pos_t'((5'd1 << walk_open_level) - 5'd1)) == '0);
      end
      if (!(walk_state inside {StIdle, StOpen, StOpenWait, StPuWait, StPuFinish})) begin
        f_act : assert (walk_act != Level4);
      end
    end
  end

`ifndef COMMIT_WALK
  // ===========================================================================
  // Slot and engine invariants
  // ===========================================================================

  // A luma slot of tile 0 is ready only after a capture, every in-picture
  // block ahead of the captured PU was committed by then, and an engine that
  // is still busy works on the PU of its level's slot
  logic    [  NumLevels-1:0] slot_seen_q;
  logic    [  NumLevels-1:0] engine_active;
  dy_pos_t [  NumLevels-1:0] engine_x4;
  dy_pos_t [  NumLevels-1:0] engine_y4;
  logic    [NumRefSlots-1:0] slot_ready;
  logic    [  NumLevels-1:0] walk_unsplit_done;
  logic    [  NumLevels-1:0] walk_forced;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_seen_q <= '0;
    end else if (open_fire) begin
      for (int l = 0; l < NumLevels; l++) begin
        if (l <= int'(open.level)) begin
          slot_seen_q[l] <= 1'b1;
        end
      end
    end
  end

  assign engine_active[0]  = u_walk.g_pu[0].u_pu.active_q;
  assign engine_active[1]  = u_walk.g_pu[1].u_pu.active_q;
  assign engine_active[2]  = u_walk.g_pu[2].u_pu.active_q;
  assign engine_active[3]  = u_walk.g_pu[3].u_pu.active_q;
  assign engine_x4[0]      = u_walk.g_pu[0].u_pu.x4_q;
  assign engine_x4[1]      = u_walk.g_pu[1].u_pu.x4_q;
  assign engine_x4[2]      = u_walk.g_pu[2].u_pu.x4_q;
  assign engine_x4[3]      = u_walk.g_pu[3].u_pu.x4_q;
  assign engine_y4[0]      = u_walk.g_pu[0].u_pu.y4_q;
  assign engine_y4[1]      = u_walk.g_pu[1].u_pu.y4_q;
  assign engine_y4[2]      = u_walk.g_pu[2].u_pu.y4_q;
  assign engine_y4[3]      = u_walk.g_pu[3].u_pu.y4_q;
  assign slot_ready        = u_sched.slot_ready_q[0];
  assign walk_unsplit_done = u_walk.unsplit_done_q;
  assign walk_forced       = u_walk.node_forced_q;

  always @* begin
    if (started_q && rst_ni) begin
      h_wait : assert ((walk_state == StOpenWait) == (open_held_q || open_done_q));
      h_held : assert (!(open_held_q && open_done_q));
      h_held_write : assert (!(open_held_q || open_done_q) || !slot_write_q);
      h_held_ready :
      assert (!(open_held_q || open_done_q)
              || ((slot_ready & NumRefSlots'((5'd2 << walk_open_level) - 5'd1)) == '0));
      h_mask :
      assert (!(open_held_q || open_done_q)
                      || (u_sched.open_mask_q[0]
                          == NumRefSlots'((5'd2 << walk_open_level) - 5'd1)));
      h_lock : assert ((u_sched.lock_q & (u_sched.lock_q - 1'b1)) == '0);
      h_chroma : assert (slot_ready[SlotCr:SlotCb] == '0);
      h_offer_written : assert (!pass_valid || slot_written_q[pass.level]);
      h_done_level :
      assert (!(open_held_q || open_done_q) || (done_level_q == walk_open_level));
      h_offer :
      assert (!pass_valid
                       || ((pass.tile == '0) && (pass.plane == PlaneY)
                           && (pass.kind != PassChroma)
                           && (pass.x4 == slot_x4_q[pass.level])
                           && (pass.y4 == slot_y4_q[pass.level])));
      for (int l = 0; l < NumLevels; l++) begin
        if ((open_held_q || open_done_q) && (l <= int'(walk_open_level))) begin
          assert (!slot_written_q[l] && slot_seen_q[l]);
        end
        assert (!slot_ready[l] || slot_seen_q[l]);
        assert (!slot_ready[l] || slot_written_q[l] || (slot_write_q && (l <= int'(write_level_q))));
        assert (!slot_seen_q[l] || !watch_in_picture || committed_q || (watch_z >= 9'(zscan(
            slot_x4_q[l], slot_y4_q[l]
        ))));
        assert (!slot_ready[l] || !engine_active[l]
                || ((engine_x4[l] == slot_x4_q[l]) && (engine_y4[l] == slot_y4_q[l])));
        if ((walk_state == StOpenWait) && (l <= int'(walk_open_level))) begin
          assert ((slot_x4_q[l] == u_walk.open_x4_q) && (slot_y4_q[l] == u_walk.open_y4_q));
        end
        if ((walk_state inside {StOpen, StOpenWait}) && (l <= int'(walk_open_level))) begin
          assert (!engine_active[l]);
        end
        if ((walk_state inside {StAdvance, StResolve, StNodeFinish, StUp}) && (l < int'(walk_act))) begin
          assert (!engine_active[l]);
        end
        if ((walk_state inside {StDrain, StNodeFinish, StUp}) && (l == int'(walk_act))) begin
          assert (!engine_active[l]);
        end
        if ((l >= 1) && (walk_unsplit_done[l] || walk_forced[l])) begin
          assert (!engine_active[l]);
        end
      end
      if (walk_state == StPuFinish) begin
        assert (!engine_active[0]);
      end
      if (walk_state == StIdle) begin
        assert (engine_active == '0);
      end
    end
  end
`endif

  // ===========================================================================
  // Covers
  // ===========================================================================

  always @* begin
    if (started_q && rst_ni) begin
      cover (pass_start && (pass.level == Level4) && (pass.x4 == 4'd1) && (pass.y4 == 4'd1));
      cover (pass_start && (pass.level == Level8) && (pass.x4 == 4'd2));
      cover (open_fire && (region_q == 3'd1));
      cover (open_fire && open_reads && (open.level == Level4) && (watch_y4_i == open.y4));
      cover (pass_start && pass_reads && (pass.level == Level16));
    end
  end

endmodule
