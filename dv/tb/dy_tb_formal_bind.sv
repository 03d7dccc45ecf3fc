// =============================================================================
// dy_tb_formal_bind.sv : proof assumptions and properties in simulation
// =============================================================================

module dy_tb_formal_bind
  import dy_pkg::*;
#(
    localparam int unsigned Grid      = CtuSize / 4,
    localparam int unsigned NumBlocks = Grid * Grid
) (
    input logic clk_i,
    input logic rst_ni,

    input dy_job_t                    job_i,
    input dy_ctu_ctx_t [NumTiles-1:0] ctu_ctx_i,
    input logic        [NumTiles-1:0] ctu_start_i,

    input logic                          open_fire_i,
    input dy_nbr_open_t                  open_i,
    input logic           [NumTiles-1:0] open_done_i,
    input logic                          commit_fire_i,
    input dy_nbr_commit_t                commit_i,
    input logic                          pass_fire_i,
    input dy_pass_t                      pass_i
);

  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  // ===========================================================================
  // Neighbor manager
  // ===========================================================================

  // An accepted open is held in the neighbor manager and captured from there
  logic                capture_fire;
  dy_nbr_open_t        capture_open;
  logic [NumTiles-1:0] done_due_q;
  logic [NumTiles-1:0] luma_done_q;
  logic                held_q;

  assign capture_fire = u_neighbor.open_fire;
  assign capture_open = u_neighbor.held_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_due_q  <= '0;
      luma_done_q <= '0;
      held_q      <= 1'b0;
    end else begin
      done_due_q  <= '0;
      luma_done_q <= '0;
      if (capture_fire) begin
        done_due_q[capture_open.tile]  <= 1'b1;
        luma_done_q[capture_open.tile] <= !capture_open.chroma;
        held_q                         <= 1'b0;
      end
      if (open_fire_i) begin
        held_q <= 1'b1;
      end
    end
  end

  // One open is held at a time, it is captured one cycle or more after its
  // accept, and the capture answers exactly one cycle later
  a_nbr_capture_held :
  assert property (capture_fire |-> held_q);
  a_nbr_accept_free :
  assert property (open_fire_i |-> !held_q);
  a_nbr_done_next :
  assert property (open_done_i == done_due_q);

  // A capture never shares its cycle with a commit of its own tile
  a_nbr_open_commit :
  assert property (!(capture_fire && commit_fire_i && (capture_open.tile == commit_i.tile)));

  // ===========================================================================
  // Committed luma blocks per tile
  // ===========================================================================

  function automatic logic [7:0] zscan(dy_pos_t x4, dy_pos_t y4);
    return {y4[3], x4[3], y4[2], x4[2], y4[1], x4[1], y4[0], x4[0]};
  endfunction

  function automatic logic [NumBlocks-1:0] covered(dy_level_t level, dy_pos_t x4, dy_pos_t y4);
    logic [NumBlocks-1:0] blocks;
    for (int b = 0; b < NumBlocks; b++) begin
      blocks[b] = ((4'(b % Grid) >> level) == (x4 >> level))
               && ((4'(b / Grid) >> level) == (y4 >> level));
    end
    return blocks;
  endfunction

  // Left column and top row of 2N samples and the corner, inside the CTU and
  // the picture, and ahead of the PU in z-scan order
  function automatic logic [NumBlocks-1:0] reads(dy_pos_t x4, dy_pos_t y4, dy_level_t level,
                                                 dy_pic_dim_t px0, dy_pic_dim_t py0,
                                                 dy_pic_dim_t width, dy_pic_dim_t height);
    logic [NumBlocks-1:0] blocks;
    logic [          5:0] span;
    logic [          5:0] bx;
    logic [          5:0] by;
    logic                 left;
    logic                 top;
    span = 6'd2 << level;
    for (int b = 0; b < NumBlocks; b++) begin
      bx = 6'(b % Grid);
      by = 6'(b / Grid);
      left = (bx + 6'd1 == 6'(x4)) && (by + 6'd1 >= 6'(y4)) && (by < 6'(y4) + span);
      top = (by + 6'd1 == 6'(y4)) && (bx + 6'd1 >= 6'(x4)) && (bx < 6'(x4) + span);
      blocks[b] = (left || top) && (zscan(4'(bx), 4'(by)) < zscan(x4, y4)) &&
          ((px0 + dy_pic_dim_t'({bx, 2'b00})) < width) &&
          ((py0 + dy_pic_dim_t'({by, 2'b00})) < height);
    end
    return blocks;
  endfunction

  logic [NumTiles-1:0][NumBlocks-1:0] committed_q;
  logic [NumTiles-1:0][NumLevels-1:0][3:0] slot_x4_q;
  logic [NumTiles-1:0][NumLevels-1:0][3:0] slot_y4_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      committed_q <= '0;
      slot_x4_q   <= '0;
      slot_y4_q   <= '0;
    end else begin
      for (int t = 0; t < NumTiles; t++) begin
        if (ctu_start_i[t]) begin
          committed_q[t] <= '0;
        end
      end
      if (commit_fire_i && (commit_i.plane == PlaneY)) begin
        committed_q[commit_i.tile] <= committed_q[commit_i.tile] |
            covered(commit_i.level, commit_i.x4, commit_i.y4);
      end
      if (open_fire_i && !open_i.chroma) begin
        for (int l = 0; l < NumLevels; l++) begin
          if (l <= int'(open_i.level)) begin
            slot_x4_q[open_i.tile][l] <= open_i.x4;
            slot_y4_q[open_i.tile][l] <= open_i.y4;
          end
        end
      end
    end
  end

  // ===========================================================================
  // Properties of the commit proof
  // ===========================================================================

  dy_pic_dim_t                 open_px0;
  dy_pic_dim_t                 open_py0;
  dy_pic_dim_t                 pass_px0;
  dy_pic_dim_t                 pass_py0;
  logic        [NumBlocks-1:0] open_reads;
  logic        [NumBlocks-1:0] pass_reads;
  logic                        luma_open;
  logic                        luma_pass;

  assign open_px0 = dy_pic_dim_t'({ctu_ctx_i[open_i.tile].ctu_x, 6'b0});
  assign open_py0 = dy_pic_dim_t'({ctu_ctx_i[open_i.tile].ctu_y, 6'b0});
  assign pass_px0 = dy_pic_dim_t'({ctu_ctx_i[pass_i.tile].ctu_x, 6'b0});
  assign pass_py0 = dy_pic_dim_t'({ctu_ctx_i[pass_i.tile].ctu_y, 6'b0});
  assign open_reads = reads(
      open_i.x4, open_i.y4, open_i.level, open_px0, open_py0, job_i.width, job_i.height
  );
  assign pass_reads = reads(
      pass_i.x4, pass_i.y4, pass_i.level, pass_px0, pass_py0, job_i.width, job_i.height
  );
  assign luma_open = open_fire_i && !open_i.chroma;
  assign luma_pass = pass_fire_i && (pass_i.kind != PassChroma);

  a_open_reads_committed :
  assert property (luma_open |-> (open_reads & ~committed_q[open_i.tile]) == '0);

  a_pass_reads_committed :
  assert property (luma_pass |-> (pass_reads & ~committed_q[pass_i.tile]) == '0);

  a_pass_own_slot :
  assert property (luma_pass |-> (pass_i.x4 == slot_x4_q[pass_i.tile][pass_i.level])
                                 && (pass_i.y4 == slot_y4_q[pass_i.tile][pass_i.level]));

  // Every in-picture block ahead of a luma open in z-scan order is committed,
  // which is the walk invariant that closes the proof
  function automatic logic [NumBlocks-1:0] ahead(dy_pos_t x4, dy_pos_t y4, dy_pic_dim_t px0,
                                                 dy_pic_dim_t py0, dy_pic_dim_t width,
                                                 dy_pic_dim_t height);
    logic [NumBlocks-1:0] blocks;
    for (int b = 0; b < NumBlocks; b++) begin
      blocks[b] = (zscan(4'(b % Grid), 4'(b / Grid)) < zscan(x4, y4)) &&
          ((px0 + dy_pic_dim_t'(4 * (b % Grid))) < width) &&
          ((py0 + dy_pic_dim_t'(4 * (b / Grid))) < height);
    end
    return blocks;
  endfunction

  logic [NumBlocks-1:0] open_ahead;

  assign open_ahead = ahead(open_i.x4, open_i.y4, open_px0, open_py0, job_i.width, job_i.height);

  a_open_prefix_committed :
  assert property (luma_open |-> (open_ahead & ~committed_q[open_i.tile]) == '0);

  // A luma slot is written in the cycle after its open_done, and a pass
  // starts only once the slot of its own capture is written
  logic      [NumTiles-1:0][NumRefSlots-1:0] slot_we;
  dy_level_t [NumTiles-1:0]                  capture_level_q;
  logic      [NumTiles-1:0]                  write_due_q;
  logic      [NumTiles-1:0][  NumLevels-1:0] written_q;

  assign slot_we = u_neighbor.u_refs.slot_we;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      capture_level_q <= '0;
      write_due_q     <= '0;
      written_q       <= '0;
    end else begin
      write_due_q <= '0;
      for (int t = 0; t < NumTiles; t++) begin
        write_due_q[t] <= luma_done_q[t];
        for (int l = 0; l < NumLevels; l++) begin
          if (slot_we[t][l]) begin
            written_q[t][l] <= 1'b1;
          end
        end
      end
      if (luma_open) begin
        capture_level_q[open_i.tile] <= open_i.level;
        for (int l = 0; l < NumLevels; l++) begin
          if (l <= int'(open_i.level)) begin
            written_q[open_i.tile][l] <= 1'b0;
          end
        end
      end
    end
  end

  for (genvar t = 0; t < NumTiles; t++) begin : g_write
    logic [NumLevels-1:0] due_mask;

    assign due_mask = NumLevels'((5'd2 << capture_level_q[t]) - 5'd1);

    a_nbr_write_next :
    assert property (slot_we[t][NumLevels-1:0] == (write_due_q[t] ? due_mask : '0));
  end

  a_pass_after_write :
  assert property (luma_pass |-> written_q[pass_i.tile][pass_i.level]);

  // ===========================================================================
  // Walk and engine assumptions, per tile
  // ===========================================================================

  for (genvar t = 0; t < NumTiles; t++) begin : g_tile
    logic       walk_open_fire;
    logic       walk_commit_fire;
    logic       walk_busy;
    logic       nbr_open_fire;
    logic       nbr_commit_fire;
    logic       walk_held_q;
    logic       walk_done_due_q;
    logic       walk_capture;
    logic [2:0] next_region_q;
    logic [3:0] present;

    assign walk_open_fire   = u_quadtree.g_tile[t].u_tile.u_walk.open_valid_o
                           && u_quadtree.g_tile[t].u_tile.u_walk.open_ready_i;
    assign walk_commit_fire = u_quadtree.g_tile[t].u_tile.u_walk.commit_valid_o
                           && u_quadtree.g_tile[t].u_tile.u_walk.commit_ready_i;
    assign walk_busy = u_quadtree.g_tile[t].u_tile.u_walk.state_q != '0;
    assign nbr_open_fire = open_fire_i && (open_i.tile == dy_tile_t'(t)) && !open_i.chroma;
    assign walk_capture = capture_fire && (capture_open.tile == dy_tile_t'(t)) && !capture_open.chroma;
    assign nbr_commit_fire  = commit_fire_i && (commit_i.tile == dy_tile_t'(t))
                           && (commit_i.plane == PlaneY);

    always_comb begin
      for (int r = 0; r < 4; r++) begin
        present[r] = ((u_quadtree.g_tile[t].u_tile.u_walk.ctu_px_i + dy_pic_dim_t'(32 * (r % 2)))
                      < u_quadtree.g_tile[t].u_tile.u_walk.width_i)
                  && ((u_quadtree.g_tile[t].u_tile.u_walk.ctu_py_i + dy_pic_dim_t'(32 * (r / 2)))
                      < u_quadtree.g_tile[t].u_tile.u_walk.height_i);
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        walk_held_q     <= 1'b0;
        walk_done_due_q <= 1'b0;
        next_region_q   <= '0;
      end else begin
        walk_done_due_q <= walk_capture;
        if (walk_open_fire) begin
          walk_held_q <= 1'b1;
        end else if (walk_capture) begin
          walk_held_q <= 1'b0;
        end
        if (ctu_start_i[t]) begin
          next_region_q <= '0;
        end else if (u_quadtree.g_tile[t].u_tile.u_walk.region_start_i) begin
          next_region_q <= 3'(u_quadtree.g_tile[t].u_tile.u_walk.region_i) + 3'd1;
        end
      end
    end

    // The walk reaches the neighbor manager in the same cycle, both ways
    a_walk_open_direct :
    assert property (walk_open_fire == nbr_open_fire);
    a_walk_open_fields :
    assert property (walk_open_fire |-> (open_i.level == u_quadtree.g_tile[t].u_tile.u_walk.open_o.level)
                                        && (open_i.x4 == u_quadtree.g_tile[t].u_tile.u_walk.open_o.x4)
                                        && (open_i.y4 == u_quadtree.g_tile[t].u_tile.u_walk.open_o.y4));
    a_walk_capture_held :
    assert property (walk_capture |-> walk_held_q);
    a_walk_done_next :
    assert property (u_quadtree.g_tile[t].u_tile.u_walk.open_done_i == walk_done_due_q);
    a_walk_commit_direct :
    assert property (walk_commit_fire == nbr_commit_fire);
    a_walk_commit_fields :
    assert property (walk_commit_fire |-> (commit_i.level == u_quadtree.g_tile[t].u_tile.u_walk.commit_o.level)
                                          && (commit_i.x4 == u_quadtree.g_tile[t].u_tile.u_walk.commit_o.x4)
                                          && (commit_i.y4 == u_quadtree.g_tile[t].u_tile.u_walk.commit_o.y4));

    // The walk's own passes are the scheduler's requesters 0 to 3 of the tile
    a_walk_requesters :
    assert property ((u_quadtree.u_sched.req_valid_i[t][NumLevels-1:0]
                      == u_quadtree.g_tile[t].u_tile.u_walk.pass_valid_o)
                     && (u_quadtree.u_sched.grant_o[t][NumLevels-1:0]
                         == u_quadtree.g_tile[t].u_tile.u_walk.pass_grant_i));

    // Regions in z-order from the first, each present, and settings that
    // hold while the walk is busy
    a_walk_region_order :
    assert property (u_quadtree.g_tile[t].u_tile.u_walk.region_start_i
                     |-> (3'(u_quadtree.g_tile[t].u_tile.u_walk.region_i) >= next_region_q)
                         && present[u_quadtree.g_tile[t].u_tile.u_walk.region_i]);
    a_walk_region_skip :
    assert property (u_quadtree.g_tile[t].u_tile.u_walk.region_start_i
                     |-> ((present & ((4'b1 << u_quadtree.g_tile[t].u_tile.u_walk.region_i) - 4'b1)
                           & ~((4'b1 << next_region_q) - 4'b1)) == '0));
    a_walk_settings :
    assert property (walk_busy |-> $stable(
        u_quadtree.g_tile[t].u_tile.u_walk.width_i
    ) && $stable(
        u_quadtree.g_tile[t].u_tile.u_walk.height_i
    ) && $stable(
        u_quadtree.g_tile[t].u_tile.u_walk.ctu_px_i
    ) && $stable(
        u_quadtree.g_tile[t].u_tile.u_walk.ctu_py_i
    ) && $stable(
        u_quadtree.g_tile[t].u_tile.u_walk.thresh_i
    ) && $stable(
        u_quadtree.g_tile[t].u_tile.u_walk.split_cost_i
    ) && $stable(
        u_quadtree.g_tile[t].u_tile.u_walk.part_cost_i
    ));
    a_walk_dims :
    assert property (walk_busy |-> (u_quadtree.g_tile[t].u_tile.u_walk.width_i[2:0] == '0)
                                   && (u_quadtree.g_tile[t].u_tile.u_walk.height_i[2:0] == '0));

    // The walk never offers an open and a commit together
    a_walk_open_commit :
    assert property (!(u_quadtree.g_tile[t].u_tile.u_walk.open_valid_o
                       && u_quadtree.g_tile[t].u_tile.u_walk.commit_valid_o));

    // Engine contract of the abstract PU in the proof
    for (genvar l = 0; l < NumLevels; l++) begin : g_pu
      logic     start;
      logic     abort;
      logic     done;
      logic     active_q;
      logic     done_q;
      dy_pos_t  x4_q;
      dy_pos_t  y4_q;
      dy_pos_t  pass_x4;
      dy_pos_t  pass_y4;
      dy_pass_t pass;

      assign start = u_quadtree.g_tile[t].u_tile.u_walk.g_pu[l].u_pu.start_i;
      assign abort = u_quadtree.g_tile[t].u_tile.u_walk.g_pu[l].u_pu.abort_i;
      assign done = u_quadtree.g_tile[t].u_tile.u_walk.g_pu[l].u_pu.done_o;
      assign pass = u_quadtree.g_tile[t].u_tile.u_walk.g_pu[l].u_pu.pass_o;
      assign pass_x4 = start ? u_quadtree.g_tile[t].u_tile.u_walk.g_pu[l].u_pu.x4_i : x4_q;
      assign pass_y4 = start ? u_quadtree.g_tile[t].u_tile.u_walk.g_pu[l].u_pu.y4_i : y4_q;

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          active_q <= 1'b0;
          done_q   <= 1'b0;
          x4_q     <= '0;
          y4_q     <= '0;
        end else begin
          done_q <= done;
          if (done || abort) begin
            active_q <= 1'b0;
          end
          if (start) begin
            active_q <= 1'b1;
            x4_q     <= u_quadtree.g_tile[t].u_tile.u_walk.g_pu[l].u_pu.x4_i;
            y4_q     <= u_quadtree.g_tile[t].u_tile.u_walk.g_pu[l].u_pu.y4_i;
          end
        end
      end

      a_pu_pass_active :
      assert property (u_quadtree.g_tile[t].u_tile.u_walk.g_pu[l].u_pu.pass_valid_o
                       |-> start || active_q);
      a_pu_pass_fields :
      assert property (u_quadtree.g_tile[t].u_tile.u_walk.g_pu[l].u_pu.pass_valid_o
                       |-> (pass.tile == dy_tile_t'(t)) && (pass.level == dy_level_t'(l))
                           && (pass.plane == PlaneY) && (pass.kind != PassChroma)
                           && (pass.x4 == pass_x4) && (pass.y4 == pass_y4));
      a_pu_done_active :
      assert property (done |-> (active_q || done_q) && !abort);
      a_pu_idle_inactive :
      assert property (u_quadtree.g_tile[t].u_tile.u_walk.g_pu[l].u_pu.idle_o |-> !active_q);
    end
  end

endmodule

bind dy_imd_top dy_tb_formal_bind u_formal_bind (
    .clk_i        (clk_i),
    .rst_ni       (rst_n),
    .job_i        (job),
    .ctu_ctx_i    (ctu_ctx),
    .ctu_start_i  (ctu_start),
    .open_fire_i  (open_valid && open_ready),
    .open_i       (open),
    .open_done_i  (open_done),
    .commit_fire_i(commit_valid && commit_ready),
    .commit_i     (commit),
    .pass_fire_i  (pass_valid && pass_ready),
    .pass_i       (pass)
);
