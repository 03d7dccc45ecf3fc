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

    // Requesters, one pass each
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
    if (kind == PassChroma) begin
      return (plane == PlaneCr) ? dy_ref_slot_t'(SlotCr) : dy_ref_slot_t'(SlotCb);
    end
    return dy_ref_slot_t'(level);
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

  // A slot whose capture restarts in this cycle is not granted either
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

  logic     [      NumClass-1:0][NumTiles-1:0] class_tile_req;
  logic     [      NumClass-1:0][         1:0] rr_ptr_q;
  logic                                        pick_valid;
  logic     [               1:0]               pick_class;
  dy_tile_t                                    pick_tile;
  logic     [$clog2(NumReq)-1:0]               pick_req;
  logic                                        lock_q;
  dy_tile_t                                    lock_tile_q;
  logic     [$clog2(NumReq)-1:0]               lock_req_q;
  logic                                        load;

  always_comb begin
    class_tile_req = '0;
    for (int t = 0; t < NumTiles; t++) begin
      for (int r = 0; r < NumReq; r++) begin
        if (eligible[t][r]) begin
          class_tile_req[req_class_i[t][r]][t] = 1'b1;
        end
      end
    end
  end

  always_comb begin
    logic     found;
    dy_tile_t tile_idx;
    pick_valid = 1'b0;
    pick_class = '0;
    pick_tile  = '0;
    pick_req   = '0;
    found      = 1'b0;

    // Class pick
    for (int c = NumClass - 1; c >= 0; c--) begin
      if (class_tile_req[c] != '0) begin
        pick_class = 2'(c);
        pick_valid = 1'b1;
      end
    end

    // Tile pick, first requester at or after the pointer
    for (int k = 0; k < NumTiles; k++) begin
      tile_idx = rr_ptr_q[pick_class] + dy_tile_t'(k);
      if (!found && class_tile_req[pick_class][tile_idx]) begin
        found     = 1'b1;
        pick_tile = tile_idx;
      end
    end

    // Requester pick inside the tile, smaller blocks first
    found = 1'b0;
    for (int r = 0; r < NumReq; r++) begin
      if (!found && eligible[pick_tile][r] && (req_class_i[pick_tile][r] == pick_class)) begin
        found    = 1'b1;
        pick_req = $bits(pick_req)'(r);
      end
    end

    // A burst keeps the predictor on one requester until its last pass
    if (lock_q && eligible[lock_tile_q][lock_req_q]) begin
      pick_valid = 1'b1;
      pick_class = req_class_i[lock_tile_q][lock_req_q];
      pick_tile  = lock_tile_q;
      pick_req   = lock_req_q;
    end
  end

  assign load = pick_valid && (!pass_valid_o || pass_ready_i);

  always_comb begin
    grant_o = '0;
    if (load) begin
      grant_o[pick_tile][pick_req] = 1'b1;
    end
  end

  // ===========================================================================
  // Output register, pointers and burst lock
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pass_valid_o <= 1'b0;
      pass_o       <= '0;
      rr_ptr_q     <= '0;
      lock_q       <= 1'b0;
      lock_tile_q  <= '0;
      lock_req_q   <= '0;
    end else if (start_i) begin
      pass_valid_o <= 1'b0;
      rr_ptr_q     <= '0;
      lock_q       <= 1'b0;
    end else begin
      if (pass_ready_i) begin
        pass_valid_o <= 1'b0;
      end
      if (load) begin
        pass_valid_o <= 1'b1;
        pass_o <= req_pass_i[pick_tile][pick_req];
        pass_o.tile <= pick_tile;
        rr_ptr_q[pick_class] <= pick_tile + 2'd1;
        lock_q <= req_burst_i[pick_tile][pick_req] && !req_pass_i[pick_tile][pick_req].last;
        lock_tile_q <= pick_tile;
        lock_req_q <= pick_req;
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

  a_grant_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(grant_o));

  a_grant_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (grant_o != '0) |-> ((grant_o & req_valid_i) == grant_o));

  a_open_done_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    open_fire_i |-> !open_done_i[open_tile_i]);
`endif
`endif

endmodule
