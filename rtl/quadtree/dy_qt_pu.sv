// =============================================================================
// dy_qt_pu.sv : luma PU evaluation, RMD passes to RDO decision
// =============================================================================

module dy_qt_pu
  import dy_pkg::*;
#(
    parameter  dy_cfg_t     Cfg     = DyCfg10bit,
    parameter  int unsigned Tile    = 0,
    parameter  int unsigned Level   = 0,
    localparam int unsigned NumCand = Cfg.NumRdoCand
) (
    input logic clk_i,
    input logic rst_ni,

    input logic              start_i,
    input dy_pos_t           x4_i,
    input dy_pos_t           y4_i,
    input logic              abort_i,
    input logic        [2:0] cand_num_i,
    // Shared structs, each unit reads only its own fields
    /* verilator lint_off UNUSEDSIGNAL */
    input dy_ctu_ctx_t       ctx_i,
    input dy_weights_t       weights_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic              chain_class_i,

    // Predictor passes
    output logic              pass_valid_o,
    output dy_pass_t          pass_o,
    output logic        [1:0] pass_class_o,
    input  logic              pass_grant_i,
    input  logic              pass_done_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  dy_pass_t          pass_done_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic              rmd_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  dy_rmd_rsp_t       rmd_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // RDO
    input  logic        rdo_gate_i,
    output logic        bank_claim_o,
    output logic        rdo_req_valid_o,
    input  logic        rdo_req_ready_i,
    output dy_rdo_req_t rdo_req_o,
    input  logic        rdo_rsp_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  dy_rdo_rsp_t rdo_rsp_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Held set and result
    output dy_epoch_t       epoch_o,
    output logic            collect_o,
    output logic            bank_o,
    output logic            idle_o,
    output logic            done_o,
    output dy_cost_t        cost_o,
    output logic            cand_o,
    output dy_mode_t        mode_o,
    output logic            cbf_o,
    output logic            mpm_flag_o,
    output logic      [1:0] mpm_idx_o,
    output logic      [4:0] rem_o,

    // Every candidate's cost at or above a bound, a hint for the walk
    input  dy_cost_t bound_i,
    output logic     over_o
);

  localparam dy_level_t LevelId = dy_level_t'(Level);
  localparam int unsigned NumStrip = (Level == 3) ? 4 : 1;
  localparam logic [1:0] ClassChain = 2'd0;
  localparam logic [1:0] ClassRdo = 2'd1;
  localparam logic [1:0] ClassBack = 2'd2;

  typedef enum logic [2:0] {
    StIdle,
    StRmd,
    StWaitRmd,
    StPred,
    StWaitPred,
    StGate,
    StRdo,
    StWaitRsp
  } state_e;

  // ===========================================================================
  // State
  // ===========================================================================

  state_e                     state_q;
  logic                       draining_q;
  logic                       abort_pend_q;
  logic                       rdo_hold;
  logic                       abort_now;
  dy_epoch_t                  epoch_q;
  logic                       bank_q;
  dy_pos_t                    x4_q;
  dy_pos_t                    y4_q;
  dy_cand_idx_t               cand_q;
  logic         [        1:0] strip_q;
  logic                       slot_q;
  dy_cand_idx_t [NumCand-1:0] short_idx_q;
  dy_mode_t     [NumCand-1:0] short_mode_q;
  dy_mode_t     [        2:0] mpm_q;
  logic         [NumCand-1:0] pred_done_q;
  logic         [NumCand-1:0] rsp_done_q;
  dy_cost_t     [NumCand-1:0] cost_q;
  logic         [NumCand-1:0] cbf_q;
  logic         [        4:0] pass_out_q;
  logic                       rmd_out_q;
  logic         [        1:0] rdo_out_q;

  logic                       rmd_hit;
  logic                       pred_done_hit;
  logic                       rsp_hit;
  logic                       rsp_any;
  logic                       done_any;
  logic                       rmd_any;
  logic                       rdo_fire;
  logic                       rmd_last;
  logic                       pred_last;
  logic         [        2:0] cand_num;

  assign cand_num = (cand_num_i == '0) ? 3'd1 : cand_num_i;

  // ===========================================================================
  // Result matching
  // ===========================================================================

  assign rmd_any = rmd_valid_i && (rmd_i.tile == dy_tile_t'(Tile)) && (rmd_i.level == LevelId);
  assign rmd_hit = rmd_any && (rmd_i.epoch == epoch_q) && (state_q == StWaitRmd) && !draining_q;

  assign done_any = pass_done_valid_i && (pass_done_i.tile == dy_tile_t'(Tile))
                 && (pass_done_i.kind != PassChroma) && (pass_done_i.level == LevelId);
  assign pred_done_hit = done_any && (pass_done_i.kind == PassRdo) && pass_done_i.last
                      && (pass_done_i.epoch == epoch_q) && !draining_q;

  assign rsp_any  = rdo_rsp_valid_i && (rdo_rsp_i.tile == dy_tile_t'(Tile))
                 && (rdo_rsp_i.plane == PlaneY) && (rdo_rsp_i.level == LevelId);
  assign rsp_hit  = rsp_any && (rdo_rsp_i.epoch == epoch_q) && (state_q inside {StRdo, StWaitRsp})
                 && !draining_q;

  assign rdo_fire = rdo_req_valid_o && rdo_req_ready_i;

  // A request already offered to the RDO stays valid until accepted, so an
  // abort waits for that handshake
  assign rdo_hold = rdo_req_valid_o && !rdo_req_ready_i;
  assign abort_now = (abort_i || abort_pend_q) && (state_q != StIdle) && !rdo_hold;

  // The 8-bit variant has one slot, so both indices fold to zero
  logic done_slot;
  logic rsp_slot;

  assign done_slot = (NumCand > 1) && pass_done_i.cand[0];
  assign rsp_slot  = (NumCand > 1) && rdo_rsp_i.rdo_cand;

  // ===========================================================================
  // Pass generation
  // ===========================================================================

  // 4x4 passes cover two list entries each
  function automatic logic rmd_last_of(dy_cand_idx_t cand, logic [1:0] strip, logic [2:0] num);
    logic last;
    if (Level == 0) begin
      last = 32'(cand) + 2 >= 32'(num);
    end else begin
      last = (32'(cand) + 1 >= 32'(num)) && (32'(strip) == NumStrip - 1);
    end
    return last;
  endfunction

  assign rmd_last  = rmd_last_of(cand_q, strip_q, cand_num);
  assign pred_last = (32'(strip_q) == NumStrip - 1);

  // The grant of a pass comes in the cycle after the scheduler took it, so
  // the pass after the granted one is shown in that cycle already
  dy_cand_idx_t       next_cand;
  logic         [1:0] next_strip;
  logic               next_slot;
  logic               next_more;

  always_comb begin
    next_cand  = cand_q;
    next_strip = strip_q;
    next_slot  = slot_q;
    next_more  = 1'b1;
    if (state_q == StIdle) begin
      next_cand  = '0;
      next_strip = '0;
    end else if (pass_grant_i) begin
      if (state_q == StPred) begin
        if (!pred_last) begin
          next_strip = strip_q + 2'd1;
        end else if (32'(slot_q) == NumCand - 1) begin
          next_more = 1'b0;
        end else begin
          next_strip = '0;
          next_slot  = 1'b1;
        end
      end else if (rmd_last) begin
        next_more = 1'b0;
      end else if (Level == 0) begin
        next_cand = cand_q + 3'd2;
      end else if (32'(strip_q) == NumStrip - 1) begin
        next_strip = '0;
        next_cand  = cand_q + 3'd1;
      end else begin
        next_strip = strip_q + 2'd1;
      end
    end
  end

  always_comb begin
    pass_o       = '0;
    pass_o.tile  = dy_tile_t'(Tile);
    pass_o.level = LevelId;
    pass_o.x4    = x4_q;
    pass_o.y4    = y4_q;
    pass_o.plane = PlaneY;
    pass_o.strip = next_strip;
    pass_o.epoch = epoch_q;
    if (state_q == StPred) begin
      pass_o.kind = PassRdo;
      pass_o.cand = dy_cand_idx_t'(next_slot);
      pass_o.mode = short_mode_q[next_slot];
      pass_o.last = (32'(next_strip) == NumStrip - 1);
    end else begin
      pass_o.kind = PassRmd;
      pass_o.cand = next_cand;
      pass_o.last = rmd_last_of(next_cand, next_strip, cand_num);
    end
  end

  // The first pass is offered in the cycle after the start, which is the
  // capture's done pulse. The scheduler counts the reference slot as
  // captured from that cycle on, so an offer in the start cycle could never
  // be taken, and leaving it out keeps open_done off the scheduler's paths.
  assign pass_valid_o = !draining_q && (state_q inside {StRmd, StPred}) && next_more;
  assign pass_class_o = (state_q == StPred) ? ClassRdo : (chain_class_i ? ClassChain : ClassBack);

  // ===========================================================================
  // RDO requests
  // ===========================================================================

  function automatic dy_bits_t mode_bits(dy_mode_t mode, dy_mode_t [2:0] mpm, dy_weight_t w_mpm0,
                                         dy_weight_t w_mpm12, dy_weight_t w_rem);
    dy_bits_t bits;
    if (mode == mpm[0]) begin
      bits = dy_bits_t'(w_mpm0);
    end else if ((mode == mpm[1]) || (mode == mpm[2])) begin
      bits = dy_bits_t'(w_mpm12);
    end else begin
      bits = dy_bits_t'(w_rem);
    end
    return bits;
  endfunction

  always_comb begin
    rdo_req_o = '0;
    rdo_req_o.tile = dy_tile_t'(Tile);
    rdo_req_o.plane = PlaneY;
    rdo_req_o.level = LevelId;
    rdo_req_o.x4 = x4_q;
    rdo_req_o.y4 = y4_q;
    rdo_req_o.pred_slot = (Level < 2) ? short_idx_q[slot_q] : dy_cand_idx_t'(slot_q);
    rdo_req_o.rdo_cand = slot_q;
    rdo_req_o.mode = short_mode_q[slot_q];
    rdo_req_o.qp_prime = ctx_i.qp_prime_y;
    rdo_req_o.lambda = ctx_i.lambda;
    rdo_req_o.mode_bits =
        mode_bits(short_mode_q[slot_q], mpm_q, weights_i.mpm0, weights_i.mpm12, weights_i.rem);
    rdo_req_o.epoch = epoch_q;
  end

  // Requests leave from registers only. A 4x4 or 8x8 shortlist that finds its
  // gate open claims the bank in its own cycle and requests in the next, so
  // no path runs from the shortlist input to the RDO request output.
  assign rdo_req_valid_o = !draining_q && (state_q == StRdo);
  assign bank_claim_o    = !draining_q && rdo_gate_i
                        && ((state_q == StGate) || ((Level < 2) && rmd_hit));

  // ===========================================================================
  // Sequencer
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= StIdle;
      draining_q   <= 1'b0;
      abort_pend_q <= 1'b0;
      epoch_q      <= '0;
      bank_q       <= 1'b0;
      x4_q         <= '0;
      y4_q         <= '0;
      cand_q       <= '0;
      strip_q      <= '0;
      slot_q       <= 1'b0;
      pred_done_q  <= '0;
      rsp_done_q   <= '0;
    end else if (abort_now) begin
      // Results still in flight carry the old epoch and are dropped
      state_q      <= StIdle;
      draining_q   <= 1'b1;
      abort_pend_q <= 1'b0;
      epoch_q      <= epoch_q + 1'b1;
    end else begin
      if (abort_i && (state_q != StIdle)) begin
        abort_pend_q <= 1'b1;
      end

      if (draining_q && (pass_out_q == '0) && !pass_grant_i && !rmd_out_q && (rdo_out_q == '0)) begin
        draining_q <= 1'b0;
      end

      case (state_q)
        StIdle: begin
          if (start_i) begin
            state_q     <= StRmd;
            x4_q        <= x4_i;
            y4_q        <= y4_i;
            cand_q      <= '0;
            strip_q     <= '0;
            slot_q      <= 1'b0;
            pred_done_q <= '0;
            rsp_done_q  <= '0;
            bank_q      <= (Level == 3) ? 1'b0 : !bank_q;
          end
        end

        StRmd: begin
          if (pass_grant_i) begin
            if (rmd_last) begin
              state_q <= StWaitRmd;
            end else if (Level == 0) begin
              cand_q <= cand_q + 3'd2;
            end else if (32'(strip_q) == NumStrip - 1) begin
              strip_q <= '0;
              cand_q  <= cand_q + 3'd1;
            end else begin
              strip_q <= strip_q + 2'd1;
            end
          end
        end

        StWaitRmd: begin
          if (rmd_hit) begin
            slot_q  <= 1'b0;
            strip_q <= '0;
            if (Level >= 2) begin
              state_q <= StPred;
            end else if (!rdo_gate_i) begin
              state_q <= StGate;
            end else begin
              state_q <= StRdo;
            end
          end
        end

        StPred: begin
          if (pass_grant_i) begin
            if (!pred_last) begin
              strip_q <= strip_q + 2'd1;
            end else if (32'(slot_q) == NumCand - 1) begin
              state_q <= StWaitPred;
            end else begin
              strip_q <= '0;
              slot_q  <= 1'b1;
            end
          end
        end

        StWaitPred: begin
          if (pred_done_q == '1) begin
            state_q <= StGate;
            slot_q  <= 1'b0;
          end
        end

        StGate: begin
          if (rdo_gate_i) begin
            state_q <= StRdo;
            slot_q  <= 1'b0;
          end
        end

        StRdo: begin
          if (rdo_fire) begin
            if (32'(slot_q) == NumCand - 1) begin
              state_q <= StWaitRsp;
            end else begin
              slot_q <= 1'b1;
            end
          end
        end

        StWaitRsp: begin
          if ((rsp_done_q == '1) && !abort_pend_q) begin
            state_q <= StIdle;
          end
        end

        default: state_q <= StIdle;
      endcase

      if (pred_done_hit) begin
        pred_done_q[done_slot] <= 1'b1;
      end
      if (rsp_hit) begin
        rsp_done_q[rsp_slot] <= 1'b1;
      end
    end
  end

  // ===========================================================================
  // Shortlist and results
  // ===========================================================================

  // These registers take their data even in the cycle of an abort, which
  // keeps abort_i off the pick's path. The walk reads an engine's result only
  // after its done pulse, and a start clears the done flags, so an aborted
  // job's values are overwritten before anything reads them.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      short_idx_q  <= '0;
      short_mode_q <= '0;
      mpm_q        <= '0;
      cost_q       <= '0;
      cbf_q        <= '0;
    end else begin
      if (rmd_hit) begin
        short_idx_q  <= rmd_i.short_idx[NumCand-1:0];
        short_mode_q <= rmd_i.short_mode[NumCand-1:0];
        mpm_q        <= rmd_i.mpm;
      end
      if (rsp_hit) begin
        cost_q[rsp_slot] <= rdo_rsp_i.cost;
        cbf_q[rsp_slot]  <= rdo_rsp_i.cbf;
      end
    end
  end

  // ===========================================================================
  // Outstanding jobs, counted whatever their epoch
  // ===========================================================================

  // A grant names the pass shown in the cycle before, which an abort in
  // between may have taken from the sequencer
  logic shown_rmd_last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shown_rmd_last_q <= 1'b0;
      pass_out_q       <= '0;
      rmd_out_q        <= 1'b0;
      rdo_out_q        <= '0;
    end else begin
      shown_rmd_last_q <= pass_valid_o && (pass_o.kind == PassRmd) && pass_o.last;
      pass_out_q       <= pass_out_q + 5'(pass_grant_i) - 5'(done_any);
      if (pass_grant_i && shown_rmd_last_q) begin
        rmd_out_q <= 1'b1;
      end else if (rmd_any) begin
        rmd_out_q <= 1'b0;
      end
      rdo_out_q <= rdo_out_q + 2'(rdo_fire) - 2'(rsp_any);
    end
  end

  // ===========================================================================
  // Decision and MPM coding
  // ===========================================================================

  function automatic logic pick_of(dy_cost_t [NumCand-1:0] cost,
                                   dy_cand_idx_t [NumCand-1:0] short_idx);
    logic later;
    later = 1'b0;
    if (NumCand > 1) begin
      if (cost[NumCand-1] < cost[0]) begin
        later = 1'b1;
      end else if ((cost[NumCand-1] == cost[0]) && (short_idx[NumCand-1] < short_idx[0])) begin
        later = 1'b1;
      end
    end
    return later;
  endfunction

  // The pick and its cost are registered from the values that cost_q and
  // short_idx_q take at the same edge. This keeps the 48-bit compare off the
  // path from the walk to the commit port, and the pick's fanout off the
  // walk's cost compares.
  dy_cost_t     [NumCand-1:0] cost_next;
  dy_cand_idx_t [NumCand-1:0] short_idx_next;
  logic                       pick_next;
  logic                       pick_q;
  dy_cost_t                   cost_pick_q;

  always_comb begin
    cost_next      = cost_q;
    short_idx_next = short_idx_q;
    if (rmd_hit) begin
      short_idx_next = rmd_i.short_idx[NumCand-1:0];
    end
    if (rsp_hit) begin
      cost_next[rsp_slot] = rdo_rsp_i.cost;
    end
  end

  assign pick_next = pick_of(cost_next, short_idx_next);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pick_q      <= 1'b0;
      cost_pick_q <= '0;
    end else begin
      pick_q      <= pick_next;
      cost_pick_q <= cost_next[pick_next];
    end
  end

  dy_mode_t       mode_sel;
  logic     [1:0] below;

  always_comb begin
    mode_sel   = short_mode_q[pick_q];

    mpm_flag_o = 1'b0;
    mpm_idx_o  = '0;
    below      = '0;
    for (int k = 2; k >= 0; k--) begin
      if (mode_sel == mpm_q[k]) begin
        mpm_flag_o = 1'b1;
        mpm_idx_o  = 2'(k);
      end
      if (mpm_q[k] < mode_sel) begin
        below = below + 2'd1;
      end
    end
    rem_o = mpm_flag_o ? '0 : 5'(mode_sel - dy_mode_t'(below));
  end

  always_comb begin
    over_o = 1'b1;
    for (int k = 0; k < NumCand; k++) begin
      if (cost_q[k] < bound_i) over_o = 1'b0;
    end
  end

  assign cand_o = pick_q;
  assign mode_o = mode_sel;
  assign cost_o = cost_pick_q;
  assign cbf_o  = cbf_q[pick_q];
  // Done already in the cycle of the last response, because the held set's
  // edges were written by earlier data beats and the result registers are
  // read from the next cycle on
  logic [NumCand-1:0] rsp_now;

  always_comb begin
    rsp_now = rsp_done_q;
    if (rsp_hit) begin
      rsp_now[rsp_slot] = 1'b1;
    end
  end

  assign done_o = (state_q == StWaitRsp) && (rsp_now == '1) && !abort_i && !abort_pend_q;
  assign idle_o = (state_q == StIdle) && !draining_q && !abort_pend_q;
  assign epoch_o = epoch_q;
  assign bank_o = bank_q;
  assign collect_o = !draining_q && (state_q inside {StRdo, StWaitRsp});

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_start_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> idle_o);

  a_grant_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pass_grant_i |-> $past(pass_valid_o));

  a_pick_exact :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pick_q == pick_of(cost_q, short_idx_q));

  a_cost_exact :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cost_pick_q == cost_q[pick_q]);

  a_rdo_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rdo_req_valid_o && !rdo_req_ready_i |=> rdo_req_valid_o && $stable(
      rdo_req_o
  ));

  a_pass_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    done_any |-> (pass_out_q != '0) || pass_grant_i);

  a_rsp_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_any |-> (rdo_out_q != '0));

  a_rmd_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rmd_any |-> rmd_out_q);
`endif

endmodule
