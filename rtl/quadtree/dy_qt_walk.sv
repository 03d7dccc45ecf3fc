// =============================================================================
// dy_qt_walk.sv : luma quadtree walk of one region
// =============================================================================

module dy_qt_walk
  import dy_pkg::*;
#(
    parameter dy_cfg_t     Cfg  = DyCfg10bit,
    parameter int unsigned Tile = 0
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic                 start_i,
    input  logic                 region_start_i,
    input  logic           [1:0] region_i,
    output logic                 region_done_o,
    input  dy_pic_dim_t          ctu_px_i,
    input  dy_pic_dim_t          ctu_py_i,
    input  dy_pic_dim_t          width_i,
    input  dy_pic_dim_t          height_i,
    // Shared structs, each unit reads only its own fields
    /* verilator lint_off UNUSEDSIGNAL */
    input  dy_ctu_ctx_t          ctx_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  dy_weights_t          weights_i,
    input  dy_thresh_set_t       thresh_i,
    input  dy_cost_t             split_cost_i,
    input  dy_cost_t             part_cost_i,
    input  logic                 luma_gate_i,

    // Neighbor manager, through the tile link
    output logic                                open_valid_o,
    input  logic                                open_ready_i,
    output dy_nbr_open_t                        open_o,
    input  logic                                open_done_i,
    input  logic           [NumLevels-1:0][2:0] cand_num_i,
    output logic                                commit_valid_o,
    input  logic                                commit_ready_i,
    output dy_nbr_commit_t                      commit_o,
    output logic           [          4:0]      edge_set_o,

    // Scheduler
    output logic        [NumLevels-1:0]      pass_valid_o,
    output dy_pass_t    [NumLevels-1:0]      pass_o,
    output logic        [NumLevels-1:0][1:0] pass_class_o,
    output logic        [NumLevels-1:0]      pass_burst_o,
    input  logic        [NumLevels-1:0]      pass_grant_i,
    input  logic                             pass_done_valid_i,
    input  dy_pass_t                         pass_done_i,
    input  logic                             rmd_valid_i,
    input  dy_rmd_rsp_t                      rmd_i,

    // RDO datapath, through the tile link
    output logic        [NumLevels-1:0] rdo_req_valid_o,
    input  logic        [NumLevels-1:0] rdo_req_ready_i,
    output dy_rdo_req_t [NumLevels-1:0] rdo_req_o,
    input  logic        [ RdoLanes-1:0] rdo_rsp_valid_i,
    input  dy_rdo_rsp_t [ RdoLanes-1:0] rdo_rsp_i,

    // Held sets
    output dy_epoch_t [NumLevels-1:0] epoch_o,
    output logic      [NumLevels-1:0] collect_o,
    output logic      [NumLevels-1:0] bank_o,
    output logic                      copy_valid_o,
    input  logic                      copy_ready_i,
    output logic      [          4:0] copy_set_o,
    output dy_level_t                 copy_level_o,
    output logic      [          2:0] copy_x4_o,
    output logic      [          2:0] copy_y4_o,
    input  logic                      retire_i,
    input  dy_level_t                 retire_level_i,
    input  logic                      retire_bank_i,

    // Node outcomes for the region records
    output logic                 split_o,
    output logic                 unsplit_o,
    output dy_level_t            level_o,
    output logic      [1:0]      node16_o,
    output logic      [3:0]      node_blk_o,
    output dy_mode_t             mode_o,
    output logic                 cbf_o,
    output logic                 mpm_flag_o,
    output logic      [1:0]      mpm_idx_o,
    output logic      [4:0]      rem_o,
    output dy_mode_t  [3:0]      pu_mode_o,
    output logic      [3:0]      pu_cbf_o,
    output logic      [3:0]      pu_flag_o,
    output logic      [3:0][1:0] pu_idx_o,
    output logic      [3:0][4:0] pu_rem_o
);

  typedef enum logic [3:0] {
    StIdle,
    StOpen,
    StOpenWait,
    StPuWait,
    StPuFinish,
    StAdvance,
    StResolve,
    StDrain,
    StNodeFinish,
    StUp
  } state_e;

  // ===========================================================================
  // Geometry
  // ===========================================================================

  function automatic logic node_absent(dy_pic_dim_t px0, dy_pic_dim_t py0, dy_pos_t x4, dy_pos_t y4,
                                       dy_pic_dim_t width, dy_pic_dim_t height);
    return ((px0 + dy_pic_dim_t'({x4, 2'b00})) >= width)
        || ((py0 + dy_pic_dim_t'({y4, 2'b00})) >= height);
  endfunction

  function automatic logic node_forced(dy_pic_dim_t px0, dy_pic_dim_t py0, dy_pos_t x4, dy_pos_t y4,
                                       dy_level_t level, dy_pic_dim_t width, dy_pic_dim_t height);
    dy_pic_dim_t size;
    size = dy_pic_dim_t'(4) << level;
    return ((px0 + dy_pic_dim_t'({x4, 2'b00}) + size) > width)
        || ((py0 + dy_pic_dim_t'({y4, 2'b00}) + size) > height);
  endfunction

  function automatic logic [3:0] blk_index(logic [1:0] x8, logic [1:0] y8);
    return {y8[1], x8[1], y8[0], x8[0]};
  endfunction

  // Node sums are added in two halves, the upper one for both carries,
  // because a 48-bit ripple does not fit behind the level select
  localparam int unsigned HalfWidth = CostWidth / 2;

  function automatic dy_cost_t cost_add(dy_cost_t a, dy_cost_t b);
    logic [  HalfWidth:0] low;
    logic [HalfWidth-1:0] high;
    logic [HalfWidth-1:0] high_carry;
    low        = {1'b0, a[HalfWidth-1:0]} + {1'b0, b[HalfWidth-1:0]};
    high       = a[CostWidth-1:HalfWidth] + b[CostWidth-1:HalfWidth];
    high_carry = a[CostWidth-1:HalfWidth] + b[CostWidth-1:HalfWidth] + HalfWidth'(1);
    return {low[HalfWidth] ? high_carry : high, low[HalfWidth-1:0]};
  endfunction

  // ===========================================================================
  // Node state
  // ===========================================================================

  state_e                         state_q;
  dy_level_t                      open_level_q;
  dy_pos_t                        open_x4_q;
  dy_pos_t                        open_y4_q;
  dy_level_t                      act_q;
  dy_cost_t                       node_cost_q;

  dy_pos_t   [NumLevels-1:0]      node_x4_q;
  dy_pos_t   [NumLevels-1:0]      node_y4_q;
  logic      [NumLevels-1:0]      node_open_q;
  logic      [NumLevels-1:0]      node_forced_q;
  logic      [NumLevels-1:0]      open_forced_q;
  logic      [NumLevels-1:0]      open_forced;
  logic      [NumLevels-1:0][1:0] node_child_q;
  dy_cost_t  [NumLevels-1:0]      node_sum_q;
  dy_cost_t  [NumLevels-1:0]      node_flag_sum_q;
  logic      [NumLevels-1:0]      unsplit_done_q;

  // NxN PUs of the open 8x8
  dy_mode_t  [          3:0]      pu_mode_q;
  logic      [          3:0]      pu_cbf_q;
  logic      [          3:0]      pu_flag_q;
  logic      [          3:0][1:0] pu_idx_q;
  logic      [          3:0][4:0] pu_rem_q;

  // Held set state per level and bank
  logic      [NumLevels-1:0][1:0] claim_q;
  logic      [NumLevels-1:0][1:0] copying_q;

  // Commit and copy of one finish step
  dy_level_t                      fin_level_q;
  logic                           commit_sent_q;
  logic                           copy_sent_q;
  logic                           commit_fire;
  logic                           copy_fire;
  logic                           finish_done;

  // ===========================================================================
  // PU engines
  // ===========================================================================

  logic      [NumLevels-1:0]      eng_start;
  logic      [NumLevels-1:0]      eng_abort;
  logic      [NumLevels-1:0]      eng_gate;
  logic      [NumLevels-1:0]      eng_claim;
  logic      [NumLevels-1:0]      eng_idle;
  logic      [NumLevels-1:0]      eng_done;
  dy_cost_t  [NumLevels-1:0]      eng_cost;
  logic      [NumLevels-1:0]      eng_cand;
  dy_mode_t  [NumLevels-1:0]      eng_mode;
  logic      [NumLevels-1:0]      eng_cbf;
  logic      [NumLevels-1:0]      eng_flag;
  logic      [NumLevels-1:0][1:0] eng_idx;
  logic      [NumLevels-1:0][4:0] eng_rem;
  // Only the 4x4 engine's hint is read
  /* verilator lint_off UNUSEDSIGNAL */
  logic      [NumLevels-1:0]      eng_over;
  /* verilator lint_on UNUSEDSIGNAL */
  dy_cost_t  [NumLevels-1:0]      gap_q;
  logic      [NumLevels-1:0]      eng_chain;

  always_comb begin
    eng_chain[0] = 1'b1;
    eng_chain[1] = 1'b1;
    eng_chain[2] = (thresh_i.th16 != '0) || (node_open_q[2] && (node_child_q[2] == 2'd3));
    eng_chain[3] = (thresh_i.th32 != '0);
    for (int l = 0; l < NumLevels; l++) begin
      eng_gate[l] = luma_gate_i && !claim_q[l][bank_o[l]] && !copying_q[l][bank_o[l]];
    end
    pass_burst_o = 4'b0010;
  end

  for (genvar l = 0; l < NumLevels; l++) begin : g_pu
    dy_qt_pu #(
        .Cfg  (Cfg),
        .Tile (Tile),
        .Level(l)
    ) u_pu (
        .clk_i            (clk_i),
        .rst_ni           (rst_ni),
        .start_i          (eng_start[l]),
        .x4_i             (open_x4_q),
        .y4_i             (open_y4_q),
        .abort_i          (eng_abort[l]),
        .cand_num_i       (cand_num_i[l]),
        .ctx_i            (ctx_i),
        .weights_i        (weights_i),
        .chain_class_i    (eng_chain[l]),
        .pass_valid_o     (pass_valid_o[l]),
        .pass_o           (pass_o[l]),
        .pass_class_o     (pass_class_o[l]),
        .pass_grant_i     (pass_grant_i[l]),
        .pass_done_valid_i(pass_done_valid_i),
        .pass_done_i      (pass_done_i),
        .rmd_valid_i      (rmd_valid_i),
        .rmd_i            (rmd_i),
        .rdo_gate_i       (eng_gate[l]),
        .bank_claim_o     (eng_claim[l]),
        .rdo_req_valid_o  (rdo_req_valid_o[l]),
        .rdo_req_ready_i  (rdo_req_ready_i[l]),
        .rdo_req_o        (rdo_req_o[l]),
        .rdo_rsp_valid_i  (rdo_rsp_valid_i[l>=Level16]),
        .rdo_rsp_i        (rdo_rsp_i[l>=Level16]),
        .epoch_o          (epoch_o[l]),
        .collect_o        (collect_o[l]),
        .bank_o           (bank_o[l]),
        .idle_o           (eng_idle[l]),
        .done_o           (eng_done[l]),
        .cost_o           (eng_cost[l]),
        .cand_o           (eng_cand[l]),
        .mode_o           (eng_mode[l]),
        .cbf_o            (eng_cbf[l]),
        .mpm_flag_o       (eng_flag[l]),
        .mpm_idx_o        (eng_idx[l]),
        .rem_o            (eng_rem[l]),
        .bound_i          (gap_q[1]),
        .over_o           (eng_over[l])
    );
  end

  // ===========================================================================
  // Early resolution
  // ===========================================================================

  logic       [NumLevels-1:0] early;
  dy_thresh_t [NumLevels-1:0] thresh;
  dy_cost_t   [NumLevels-1:0] flag_cost;
  logic                       early_any;
  dy_level_t                  early_level;

  assign thresh    = {thresh_i.th32, thresh_i.th16, thresh_i.th8, dy_thresh_t'(0)};
  assign flag_cost = {split_cost_i, split_cost_i, part_cost_i, dy_cost_t'(0)};

  // The split cost of a node is kept with its flag rate already added, so
  // every stop and split test is a single compare

  always_comb begin
    early       = '0;
    early_any   = 1'b0;
    early_level = Level8;
    for (int l = 1; l < NumLevels; l++) begin
      early[l] = node_open_q[l] && !node_forced_q[l] && unsplit_done_q[l]
              && (((thresh[l] != '0) && (eng_cost[l] < dy_cost_t'(thresh[l])))
               || (node_flag_sum_q[l] >= eng_cost[l]));
      if (early[l]) begin
        early_any   = 1'b1;
        early_level = dy_level_t'(l);
      end
    end
  end

  // ===========================================================================
  // Node resolution
  // ===========================================================================

  logic res_escalate;
  logic res_forced;
  logic res_ready;
  logic res_split;
  logic res_unsplit;
  logic split_wins;

  // Ties and a fired threshold keep the unsplit candidate
  assign split_wins   = (node_flag_sum_q[act_q] < eng_cost[act_q])
                     && !((thresh[act_q] != '0) && (eng_cost[act_q] < dy_cost_t'(thresh[act_q])));
  assign res_escalate = (state_q == StResolve) && early_any && (early_level > act_q);
  assign res_forced = (state_q == StResolve) && !res_escalate && node_forced_q[act_q];
  assign res_ready    = (state_q == StResolve) && !res_escalate && !node_forced_q[act_q]
                     && unsplit_done_q[act_q];
  assign res_split = res_ready && split_wins;
  assign res_unsplit = res_ready && !split_wins;

  // ===========================================================================
  // Walk sequencer
  // ===========================================================================

  logic    [          1:0] next_child;
  dy_pos_t                 child_x4;
  dy_pos_t                 child_y4;
  dy_pos_t                 half;
  logic    [NumLevels-1:0] drain_mask;
  logic                    drained;

  logic    [          1:0] pu_next;

  assign next_child = node_child_q[act_q] + 2'd1;
  assign pu_next    = node_child_q[0] + 2'd1;

  // ===========================================================================
  // Next sibling and stop hints
  // ===========================================================================

  // A resolved child opens its next sibling at once unless a stop rule may
  // fire with the child's cost added. gap_q is the room left under the
  // unsplit J, one cycle old. A stale value only costs a cycle or a cancelled
  // capture, never a different decision.
  dy_level_t                 up_level;
  logic      [          1:0] up_next;
  dy_pos_t                   up_x4;
  dy_pos_t                   up_y4;
  logic                      up_open;
  logic      [NumLevels-1:0] gap_live_q;
  logic                      pu_stop_hint;
  logic                      up_stop_hint;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gap_q      <= '0;
      gap_live_q <= '0;
    end else begin
      for (int l = 1; l < NumLevels; l++) begin
        gap_q[l]      <= eng_cost[l] - node_flag_sum_q[l];
        gap_live_q[l] <= unsplit_done_q[l] && (eng_cost[l] > node_flag_sum_q[l]);
      end
    end
  end

  assign up_level = act_q + 2'd1;
  assign pu_stop_hint = early_any || (unsplit_done_q[1] && (!gap_live_q[1] || eng_over[0]));
  assign up_stop_hint = early_any || (unsplit_done_q[up_level]
                     && (!gap_live_q[up_level] || (node_cost_q >= gap_q[up_level])));

  assign up_next = node_child_q[up_level] + 2'd1;
  assign up_x4 = node_x4_q[up_level] + (up_next[0] ? (dy_pos_t'(1) << act_q) : '0);
  assign up_y4 = node_y4_q[up_level] + (up_next[1] ? (dy_pos_t'(1) << act_q) : '0);
  assign up_open = (act_q != Level32) && (node_child_q[up_level] != 2'd3) && !up_stop_hint
                && !node_absent(
      ctu_px_i, ctu_py_i, up_x4, up_y4, width_i, height_i
  );
  assign half = dy_pos_t'(1) << (act_q - 2'd1);
  assign child_x4 = node_x4_q[act_q] + (next_child[0] ? half : '0);
  assign child_y4 = node_y4_q[act_q] + (next_child[1] ? half : '0);
  assign drain_mask = (4'b1 << act_q) - 4'b1;
  assign drained = (state_q == StDrain) && ((eng_idle & drain_mask) == drain_mask);

  // Forced levels of the open node, registered from StOpen on. The open
  // position and the CTU stay put from StOpen to the capture's done pulse,
  // so the flags are valid in StOpenWait and keep the picture size off the
  // path from open_done to the scheduler.
  always_comb begin
    for (int l = 0; l < NumLevels; l++) begin
      open_forced[l] =
          node_forced(ctu_px_i, ctu_py_i, open_x4_q, open_y4_q, dy_level_t'(l), width_i, height_i);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_forced_q <= '0;
    end else begin
      open_forced_q <= open_forced;
    end
  end

  always_comb begin
    eng_start = '0;
    eng_abort = '0;
    if ((state_q == StOpenWait) && open_done_i) begin
      for (int l = 1; l < NumLevels; l++) begin
        eng_start[l] = (l <= int'(open_level_q)) && !open_forced_q[l];
      end
      eng_start[0] = 1'b1;
    end
    if ((state_q inside {StPuWait, StAdvance, StResolve}) && early_any) begin
      for (int l = 0; l < NumLevels; l++) begin
        eng_abort[l] = (l < int'(early_level));
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q         <= StIdle;
      open_level_q    <= Level32;
      open_x4_q       <= '0;
      open_y4_q       <= '0;
      act_q           <= Level4;
      node_cost_q     <= '0;
      node_x4_q       <= '0;
      node_y4_q       <= '0;
      node_open_q     <= '0;
      node_forced_q   <= '0;
      node_child_q    <= '0;
      node_sum_q      <= '0;
      node_flag_sum_q <= '0;
      unsplit_done_q  <= '0;
      pu_mode_q       <= '0;
      pu_cbf_q        <= '0;
      pu_flag_q       <= '0;
      pu_idx_q        <= '0;
      pu_rem_q        <= '0;
    end else if (start_i) begin
      state_q <= StIdle;
    end else begin
      for (int l = 1; l < NumLevels; l++) begin
        if (eng_done[l]) begin
          unsplit_done_q[l] <= 1'b1;
        end
      end

      case (state_q)
        StIdle: begin
          if (region_start_i) begin
            state_q      <= StOpen;
            open_level_q <= Level32;
            open_x4_q    <= dy_pos_t'({region_i[0], 3'b000});
            open_y4_q    <= dy_pos_t'({region_i[1], 3'b000});
          end
        end

        StOpen: begin
          if (open_ready_i) begin
            state_q <= StOpenWait;
          end
        end

        // The capture covers the opened node and its first descendants
        StOpenWait: begin
          if (open_done_i) begin
            state_q <= StPuWait;
            for (int l = 1; l < NumLevels; l++) begin
              if (l <= int'(open_level_q)) begin
                node_x4_q[l] <= open_x4_q;
                node_y4_q[l] <= open_y4_q;
                node_open_q[l] <= 1'b1;
                node_forced_q[l] <= open_forced_q[l];
                node_child_q[l] <= '0;
                node_sum_q[l] <= '0;
                node_flag_sum_q[l] <= flag_cost[l];
                unsplit_done_q[l] <= 1'b0;
              end
            end
            if (open_level_q != Level4) begin
              node_child_q[0] <= '0;
            end
            node_x4_q[0] <= open_x4_q;
            node_y4_q[0] <= open_y4_q;
          end
        end

        StPuWait: begin
          if (early_any) begin
            state_q <= StDrain;
            act_q   <= early_level;
          end else if (eng_done[0]) begin
            state_q <= StPuFinish;
            act_q   <= Level4;
          end
        end

        // Commit and copy of a PU go out together
        StPuFinish: begin
          if (copy_fire) begin
            pu_mode_q[node_child_q[0]] <= eng_mode[0];
            pu_cbf_q[node_child_q[0]]  <= eng_cbf[0];
            pu_flag_q[node_child_q[0]] <= eng_flag[0];
            pu_idx_q[node_child_q[0]]  <= eng_idx[0];
            pu_rem_q[node_child_q[0]]  <= eng_rem[0];
            node_sum_q[1]              <= cost_add(node_sum_q[1], eng_cost[0]);
            node_flag_sum_q[1]         <= cost_add(node_flag_sum_q[1], eng_cost[0]);
          end
          // The next 4x4 opens without a pass through StAdvance. A stop rule
          // that fires meanwhile is taken in StPuWait and cancels that PU.
          if (finish_done) begin
            act_q <= Level8;
            if (node_child_q[0] == 2'd3) begin
              state_q <= StResolve;
            end else if (pu_stop_hint) begin
              state_q <= StAdvance;
            end else begin
              node_child_q[0] <= pu_next;
              node_child_q[1] <= pu_next;
              open_level_q    <= Level4;
              open_x4_q       <= node_x4_q[1] + dy_pos_t'(pu_next[0]);
              open_y4_q       <= node_y4_q[1] + dy_pos_t'(pu_next[1]);
              state_q         <= StOpen;
            end
          end
        end

        // Next child of the node at act_q, or its resolution
        StAdvance: begin
          if (early_any) begin
            state_q <= StDrain;
            act_q   <= early_level;
          end else if (node_child_q[act_q] == 2'd3) begin
            state_q <= StResolve;
          end else if (act_q == Level8) begin
            node_child_q[0] <= next_child;
            node_child_q[1] <= next_child;
            open_level_q    <= Level4;
            open_x4_q       <= node_x4_q[1] + dy_pos_t'(next_child[0]);
            open_y4_q       <= node_y4_q[1] + dy_pos_t'(next_child[1]);
            state_q         <= StOpen;
          end else begin
            node_child_q[act_q] <= next_child;
            if (!node_absent(ctu_px_i, ctu_py_i, child_x4, child_y4, width_i, height_i)) begin
              open_level_q <= act_q - 2'd1;
              open_x4_q    <= child_x4;
              open_y4_q    <= child_y4;
              state_q      <= StOpen;
            end
          end
        end

        StResolve: begin
          if (res_escalate) begin
            state_q <= StDrain;
            act_q   <= early_level;
          end else if (res_forced) begin
            node_cost_q <= node_sum_q[act_q];
            state_q     <= StUp;
          end else if (res_split) begin
            node_cost_q <= node_flag_sum_q[act_q];
            state_q     <= StUp;
          end else if (res_unsplit) begin
            state_q <= StNodeFinish;
          end
        end

        StDrain: begin
          if (drained) begin
            state_q <= StNodeFinish;
            for (int l = 0; l < NumLevels; l++) begin
              if (l < int'(act_q)) begin
                node_open_q[l] <= 1'b0;
              end
            end
          end
        end

        StNodeFinish: begin
          if (copy_fire) begin
            node_cost_q <= eng_cost[act_q];
          end
          if (finish_done) begin
            state_q <= StUp;
          end
        end

        // A present next sibling opens at once, as after a 4x4 PU
        StUp: begin
          node_open_q[act_q] <= 1'b0;
          if (act_q == Level32) begin
            state_q <= StIdle;
          end else begin
            node_sum_q[act_q+1]      <= cost_add(node_sum_q[act_q+1], node_cost_q);
            node_flag_sum_q[act_q+1] <= cost_add(node_flag_sum_q[act_q+1], node_cost_q);
            act_q                    <= act_q + 2'd1;
            state_q                  <= StAdvance;
            if (up_open) begin
              node_child_q[act_q+1] <= up_next;
              open_level_q          <= act_q;
              open_x4_q             <= up_x4;
              open_y4_q             <= up_y4;
              state_q               <= StOpen;
            end
          end
        end

        default: state_q <= StIdle;
      endcase
    end
  end

  assign region_done_o  = (state_q == StUp) && (act_q == Level32);

  // ===========================================================================
  // Opens, commits and copies
  // ===========================================================================

  assign open_valid_o   = (state_q == StOpen);
  assign commit_valid_o = (state_q inside {StPuFinish, StNodeFinish}) && !commit_sent_q;
  assign copy_valid_o   = (state_q inside {StPuFinish, StNodeFinish}) && !copy_sent_q;
  assign commit_fire    = commit_valid_o && commit_ready_i;
  assign copy_fire      = copy_valid_o && copy_ready_i;
  assign finish_done    = (commit_sent_q || commit_fire) && (copy_sent_q || copy_fire);

  // The held-set select of the finish step has its own copy of the level, so
  // the wide edge select of the store does not load act_q. The copy is loaded
  // in the states that lead into StPuFinish and StNodeFinish.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fin_level_q <= Level4;
    end else if (state_q == StPuWait) begin
      fin_level_q <= Level4;
    end else if (state_q inside {StResolve, StDrain}) begin
      fin_level_q <= act_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      commit_sent_q <= 1'b0;
      copy_sent_q   <= 1'b0;
    end else if (start_i || finish_done) begin
      commit_sent_q <= 1'b0;
      copy_sent_q   <= 1'b0;
    end else begin
      if (commit_fire) begin
        commit_sent_q <= 1'b1;
      end
      if (copy_fire) begin
        copy_sent_q <= 1'b1;
      end
    end
  end

  always_comb begin
    open_o         = '0;
    open_o.tile    = dy_tile_t'(Tile);
    open_o.level   = open_level_q;
    open_o.x4      = open_x4_q;
    open_o.y4      = open_y4_q;

    commit_o       = '0;
    commit_o.tile  = dy_tile_t'(Tile);
    commit_o.plane = PlaneY;
    commit_o.level = act_q;
    commit_o.x4    = node_x4_q[act_q];
    commit_o.y4    = node_y4_q[act_q];
    commit_o.mode  = eng_mode[act_q];
  end

  assign edge_set_o   = {1'b0, fin_level_q, eng_cand[fin_level_q], bank_o[fin_level_q]};
  assign copy_set_o   = {1'b0, act_q, eng_cand[act_q], bank_o[act_q]};
  assign copy_level_o = act_q;
  assign copy_x4_o    = node_x4_q[act_q][2:0];
  assign copy_y4_o    = node_y4_q[act_q][2:0];

  // ===========================================================================
  // Node outcomes
  // ===========================================================================

  assign split_o      = res_forced || res_split;
  assign unsplit_o    = (state_q == StNodeFinish) && copy_fire;
  assign level_o      = act_q;
  assign node16_o     = {node_y4_q[act_q][2], node_x4_q[act_q][2]};
  assign node_blk_o   = blk_index(node_x4_q[act_q][2:1], node_y4_q[act_q][2:1]);
  assign mode_o       = eng_mode[act_q];
  assign cbf_o        = eng_cbf[act_q];
  assign mpm_flag_o   = eng_flag[act_q];
  assign mpm_idx_o    = eng_idx[act_q];
  assign rem_o        = eng_rem[act_q];
  assign pu_mode_o    = pu_mode_q;
  assign pu_cbf_o     = pu_cbf_q;
  assign pu_flag_o    = pu_flag_q;
  assign pu_idx_o     = pu_idx_q;
  assign pu_rem_o     = pu_rem_q;

  // ===========================================================================
  // Held set bookkeeping
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      claim_q   <= '0;
      copying_q <= '0;
    end else begin
      for (int l = 0; l < NumLevels; l++) begin
        if (eng_claim[l]) begin
          claim_q[l][bank_o[l]] <= 1'b1;
        end
      end

      // A cancelled subtree gives back every set it claimed
      if (drained) begin
        for (int l = 0; l < NumLevels; l++) begin
          if (drain_mask[l]) begin
            claim_q[l] <= '0;
          end
        end
      end

      if (res_split) begin
        claim_q[act_q][bank_o[act_q]] <= 1'b0;
      end

      if (copy_fire) begin
        claim_q[act_q][bank_o[act_q]]   <= 1'b0;
        copying_q[act_q][bank_o[act_q]] <= 1'b1;
      end

      if (retire_i) begin
        copying_q[retire_level_i][retire_bank_i] <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_no_stale_rsp :
  assert property (@(posedge clk_i) disable iff (!rst_ni) eng_done[0] |-> !eng_abort[0]);

  a_open_forced_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (state_q == StOpenWait) |-> (open_forced_q == open_forced));

  // The capture of an open node precedes every commit inside it
  logic [NumLevels-1:0] ancestors;

  assign ancestors = 4'b1111 << (3'(act_q) + 3'd1);

  a_capture_before_commit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    commit_valid_o |-> ((node_open_q & ancestors) == ancestors));

  a_finish_level :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (state_q inside {StPuFinish, StNodeFinish}) |-> (fin_level_q == act_q));

  a_engine_start_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (eng_start & ~eng_idle) == '0);

  a_start_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) region_start_i |-> (state_q == StIdle));
`endif

endmodule
