// =============================================================================
// dy_sched.sv : predictor pass scheduler over four tiles
// =============================================================================

module dy_sched
  import dy_pkg::*;
#(
    parameter  int unsigned NumReq   = 5,
    localparam int unsigned NumClass = 4
) (
    input logic clk_i,
    input logic rst_ni,

    input logic start_i,

    // Requesters, one pass each. A grant comes in the cycle after its pass was
    // taken, and in that cycle the requester already shows its next pass.
    input  logic     [NumTiles-1:0][NumReq-1:0]      req_valid_i,
    input  dy_pass_t [NumTiles-1:0][NumReq-1:0]      req_pass_i,
    input  logic     [NumTiles-1:0][NumReq-1:0][1:0] req_class_i,
    input  logic     [NumTiles-1:0][NumReq-1:0]      req_burst_i,
    output logic     [NumTiles-1:0][NumReq-1:0]      grant_o,

    // Neighbor opens, to track which reference slots are captured
    input logic                     open_fire_i,
    input dy_tile_t                 open_tile_i,
    input dy_level_t                open_level_i,
    input logic                     open_chroma_i,
    input logic      [NumTiles-1:0] open_done_i,

    // Predictor
    output logic     pass_valid_o,
    input  logic     pass_ready_i,
    output dy_pass_t pass_o
);

  // ===========================================================================
  // Reference slot state
  // ===========================================================================

  logic [NumTiles-1:0][NumRefSlots-1:0] slot_ready_q;
  logic [NumTiles-1:0][NumRefSlots-1:0] open_mask_q;

  function automatic logic [NumRefSlots-1:0] open_slots(logic chroma, dy_level_t level);
    logic [NumRefSlots-1:0] slots;
    slots = '0;
    if (chroma) begin
      slots[SlotCb] = 1'b1;
      slots[SlotCr] = 1'b1;
    end else begin
      for (int l = 0; l < NumLevels; l++) begin
        slots[l] = (l <= int'(level));
      end
    end
    return slots;
  endfunction

  function automatic dy_ref_slot_t pass_slot(dy_pass_kind_e kind, dy_plane_e plane,
                                             dy_level_t level);
    dy_ref_slot_t slot;
    if (kind == PassChroma) begin
      slot = (plane == PlaneCr) ? dy_ref_slot_t'(SlotCr) : dy_ref_slot_t'(SlotCb);
    end else begin
      slot = dy_ref_slot_t'(level);
    end
    return slot;
  endfunction

  // A capture in progress makes its slots unusable until its done pulse
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_ready_q <= '0;
      open_mask_q  <= '0;
    end else if (start_i) begin
      slot_ready_q <= '0;
      open_mask_q  <= '0;
    end else begin
      for (int t = 0; t < NumTiles; t++) begin
        if (open_done_i[t]) begin
          slot_ready_q[t] <= slot_ready_q[t] | open_mask_q[t];
        end
        if (open_fire_i && (open_tile_i == dy_tile_t'(t))) begin
          slot_ready_q[t] <= slot_ready_q[t] & ~open_slots(open_chroma_i, open_level_i);
          open_mask_q[t]  <= open_slots(open_chroma_i, open_level_i);
        end
      end
    end
  end

  // ===========================================================================
  // Eligible requests
  // ===========================================================================

  logic [NumTiles-1:0][     NumReq-1:0] eligible;
  logic [NumTiles-1:0][NumRefSlots-1:0] slot_usable;

  // The neighbor manager pulses open_done one cycle before it writes the
  // slots, so a slot becomes usable only from the registered ready bit. A
  // slot whose capture restarts in this cycle is not usable either.
  always_comb begin
    for (int t = 0; t < NumTiles; t++) begin
      slot_usable[t] = slot_ready_q[t];
      if (open_fire_i && (open_tile_i == dy_tile_t'(t))) begin
        slot_usable[t] = slot_ready_q[t] & ~open_slots(open_chroma_i, open_level_i);
      end
      for (int r = 0; r < NumReq; r++) begin
        eligible[t][r] = req_valid_i[t][r] && slot_usable[t][
            pass_slot(req_pass_i[t][r].kind, req_pass_i[t][r].plane, req_pass_i[t][r].level)];
      end
    end
  end

  // ===========================================================================
  // Class priority and round-robin over tiles
  // ===========================================================================

  // Every class, tile and requester test is formed side by side and the
  // winner is one-hot, because a chain of index picks does not fit the cycle.
  // The 4x4 passes of the chain class are picked ahead of the rest of it, so
  // the tightest loop of every tile never waits behind an 8x8 burst.
  localparam int unsigned NumPick = NumClass + 1;

  logic [ NumPick-1:0][NumTiles-1:0][NumReq-1:0] class_req;
  logic [ NumPick-1:0][NumTiles-1:0]             class_tile_req;
  logic [ NumPick-1:0]                           class_any;
  logic [ NumPick-1:0]                           class_sel;
  logic [ NumPick-1:0][NumTiles-1:0]             tile_first;
  logic [ NumPick-1:0][NumTiles-1:0][NumReq-1:0] req_first;
  logic [ NumPick-1:0][         1:0]             rr_ptr_q;
  logic [NumTiles-1:0][  NumReq-1:0][       2:0] pick_class;
  logic [NumTiles-1:0][  NumReq-1:0]             win;
  logic [NumTiles-1:0][  NumReq-1:0]             lock_q;
  logic                                          lock_hit;
  logic                                          pick_valid;
  logic                                          load;

  always_comb begin
    for (int t = 0; t < NumTiles; t++) begin
      for (int r = 0; r < NumReq; r++) begin
        pick_class[t][r] = 3'(req_class_i[t][r]) + 3'd1;
        if ((req_class_i[t][r] == '0) && (req_pass_i[t][r].level == Level4)) begin
          pick_class[t][r] = '0;
        end
      end
    end
  end

  always_comb begin
    class_tile_req = '0;
    for (int c = 0; c < NumPick; c++) begin
      for (int t = 0; t < NumTiles; t++) begin
        for (int r = 0; r < NumReq; r++) begin
          class_req[c][t][r] = eligible[t][r] && (pick_class[t][r] == 3'(c));
        end
        class_tile_req[c][t] = class_req[c][t] != '0;
      end
      class_any[c] = class_tile_req[c] != '0;
    end
  end

  // Lower class numbers win
  always_comb begin
    for (int c = 0; c < NumPick; c++) begin
      class_sel[c] = class_any[c];
      for (int h = 0; h < c; h++) begin
        if (class_any[h]) class_sel[c] = 1'b0;
      end
    end
  end

  // First requesting tile at or after the class pointer
  always_comb begin
    for (int c = 0; c < NumPick; c++) begin
      for (int t = 0; t < NumTiles; t++) begin
        tile_first[c][t] = class_tile_req[c][t];
        for (int k = 0; k < NumTiles; k++) begin
          // Tiles from the pointer up to t, exclusive, in circular order
          if ((2'(k - int'(rr_ptr_q[c])) < 2'(t - int'(rr_ptr_q[c]))) && class_tile_req[c][k]) begin
            tile_first[c][t] = 1'b0;
          end
        end
      end
    end
  end

  // Smaller blocks first inside the tile
  always_comb begin
    for (int c = 0; c < NumPick; c++) begin
      for (int t = 0; t < NumTiles; t++) begin
        for (int r = 0; r < NumReq; r++) begin
          req_first[c][t][r] = class_req[c][t][r];
          for (int q = 0; q < r; q++) begin
            if (class_req[c][t][q]) req_first[c][t][r] = 1'b0;
          end
        end
      end
    end
  end

  // A burst keeps the predictor on one requester until its last pass, and
  // gives way only to 4x4 passes
  assign lock_hit = ((lock_q & eligible) != '0) && !class_any[0];

  always_comb begin
    win = '0;
    for (int t = 0; t < NumTiles; t++) begin
      for (int r = 0; r < NumReq; r++) begin
        for (int c = 0; c < NumPick; c++) begin
          if (class_sel[c] && tile_first[c][t] && req_first[c][t][r]) win[t][r] = 1'b1;
        end
      end
    end
    if (lock_hit) begin
      win = lock_q;
    end
  end

  assign pick_valid = (class_any != '0);
  assign load       = pick_valid && (!pass_valid_o || pass_ready_i);

  // ===========================================================================
  // Output register, grants, pointers and burst lock
  // ===========================================================================

  dy_pass_t       win_pass;
  logic           win_burst;
  logic     [2:0] win_class;
  dy_tile_t       win_tile;

  always_comb begin
    win_pass  = '0;
    win_burst = 1'b0;
    win_class = '0;
    win_tile  = '0;
    for (int t = 0; t < NumTiles; t++) begin
      for (int r = 0; r < NumReq; r++) begin
        if (win[t][r]) begin
          win_pass  = win_pass | req_pass_i[t][r];
          win_burst = win_burst | req_burst_i[t][r];
          win_class = win_class | pick_class[t][r];
          win_tile  = win_tile | dy_tile_t'(t);
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pass_valid_o <= 1'b0;
      pass_o       <= '0;
      grant_o      <= '0;
      rr_ptr_q     <= '0;
      lock_q       <= '0;
    end else if (start_i) begin
      pass_valid_o <= 1'b0;
      grant_o      <= '0;
      rr_ptr_q     <= '0;
      lock_q       <= '0;
    end else begin
      grant_o <= '0;
      if (pass_ready_i) begin
        pass_valid_o <= 1'b0;
      end
      if (load) begin
        pass_valid_o        <= 1'b1;
        pass_o              <= win_pass;
        pass_o.tile         <= win_tile;
        grant_o             <= win;
        rr_ptr_q[win_class] <= win_tile + 2'd1;
        if (win_burst && !win_pass.last) begin
          lock_q <= win;
        end else if (win_class != '0) begin
          lock_q <= '0;
        end
      end
    end
  end

  // ===========================================================================
  // Reference readiness of a started pass
  // ===========================================================================

  logic         pass_start;
  logic         pass_refs_ready;
  logic         pass_slot_reopened;
  dy_ref_slot_t pass_ref_slot;

  assign pass_ref_slot = pass_slot(pass_o.kind, pass_o.plane, pass_o.level);
  assign pass_start = pass_valid_o && pass_ready_i;
  assign pass_refs_ready = slot_ready_q[pass_o.tile][pass_ref_slot];
  assign pass_slot_reopened = pass_valid_o && open_fire_i && (open_tile_i == pass_o.tile)
                           && open_slots(
      open_chroma_i, open_level_i
  ) [pass_ref_slot];

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // A tile reopens a reference slot only after its chain has committed every
  // PU that the new capture depends on, so a pass that starts from a captured
  // slot never starts before its neighbors are committed. The quadtree never
  // reopens the slot of a pass that waits in the output register, which the
  // formal build takes as an assumption.
`ifdef FORMAL
  always @(posedge clk_i) begin
    if (rst_ni) begin
      assume (!pass_slot_reopened);
      assert (!pass_start || pass_refs_ready);
      assert (!pass_valid_o || pass_refs_ready);
      assert ((win & (win - 1'b1)) == '0);
      assert ((win & eligible) == win);
      assert (pick_valid == (win != '0));
    end
  end
`else
`ifndef SYNTHESIS
  a_pass_after_capture :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pass_start |-> pass_refs_ready);

  a_offer_after_capture :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pass_valid_o |-> pass_refs_ready);

  a_no_reopen_under_pass :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !pass_slot_reopened);

  a_pass_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni || start_i)
    pass_valid_o && !pass_ready_i |=> pass_valid_o && $stable(
      pass_o
  ));

  a_win_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(win));

  a_win_eligible :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ((win & eligible) == win) && (pick_valid == (win != '0)));

  a_grant_taken :
  assert property (@(posedge clk_i) disable iff (!rst_ni || start_i) (grant_o != '0) |-> $past(
      load
  ));

  a_open_done_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    open_fire_i |-> !open_done_i[open_tile_i]);
`endif
`endif

endmodule
