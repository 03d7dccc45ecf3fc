// =============================================================================
// dy_qt_chroma.sv : chroma mode decision per final CU of a region
// =============================================================================

module dy_qt_chroma
  import dy_pkg::*;
#(
    parameter int unsigned Tile = 0
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic                start_i,
    input  logic                region_x_i,
    input  logic                region_y_i,
    // Shared structs, each unit reads only its own fields
    /* verilator lint_off UNUSEDSIGNAL */
    input  dy_blk_info_t [15:0] blk_i,
    input  dy_ctu_ctx_t         ctx_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  dy_weight_t          w_dm_i,
    input  dy_weight_t          w_other_i,
    output logic                done_o,
    output logic                idle_o,

    // Neighbor manager
    output logic                 open_valid_o,
    input  logic                 open_ready_i,
    output dy_nbr_open_t         open_o,
    input  logic                 open_done_i,
    output logic                 commit_valid_o,
    input  logic                 commit_ready_i,
    output dy_nbr_commit_t       commit_o,
    output logic           [4:0] edge_set_o,

    // Predictor passes
    output logic     pass_valid_o,
    output dy_pass_t pass_o,
    input  logic     pass_grant_i,
    input  logic     pass_done_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  dy_pass_t pass_done_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // RDO
    input  logic        rdo_gate_i,
    output logic        rdo_req_valid_o,
    input  logic        rdo_req_ready_i,
    output dy_rdo_req_t rdo_req_o,
    input  logic        rdo_rsp_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  dy_rdo_rsp_t rdo_rsp_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic        collect_o,

    // Held set copies and block info
    output logic            copy_valid_o,
    input  logic            copy_ready_i,
    output logic      [4:0] copy_set_o,
    output dy_plane_e       copy_plane_o,
    output dy_level_t       copy_level_o,
    output logic      [2:0] copy_x4_o,
    output logic      [2:0] copy_y4_o,
    output logic            info_we_o,
    output logic      [3:0] info_blk_o,
    output logic            info_cbf_cb_o,
    output logic            info_cbf_cr_o,
    output logic      [2:0] info_ipm_o,
    output dy_mode_t        info_mode_o
);

  localparam logic [2:0] IpmDm = 3'd4;
  localparam logic [2:0] IpmPlanar = 3'd0;

  typedef enum logic [3:0] {
    StIdle,
    StScan,
    StOpen,
    StWaitOpen,
    StPass,
    StWaitPass,
    StGate,
    StRdo,
    StWaitRsp,
    StCommit,
    StCopy,
    StInfo
  } state_e;

  // ===========================================================================
  // State
  // ===========================================================================

  state_e                  state_q;
  logic         [4:0]      blk_q;
  dy_level_t               level_q;
  logic         [1:0]      bx_q;
  logic         [1:0]      by_q;
  dy_mode_t                dm_q;
  logic                    two_q;
  logic         [1:0]      step_q;
  logic         [2:0]      done_count_q;
  logic         [1:0][1:0] rsp_seen_q;
  dy_cost_t     [1:0]      cost_q;
  logic         [1:0][1:0] cbf_q;
  logic                    pick_q;
  logic                    region_x_q;
  logic                    region_y_q;

  /* verilator lint_off UNUSEDSIGNAL */
  dy_blk_info_t            blk;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                    step_last;
  logic         [1:0]      pass_step;
  logic                    step_cand;
  dy_plane_e               step_plane;
  dy_mode_t                step_mode;
  logic                    done_hit;
  logic                    rsp_hit;
  logic                    rsp_cand;
  logic                    rsp_cr;

  assign blk = blk_i[blk_q[3:0]];
  assign step_cand = step_q[1];
  assign step_plane = step_q[0] ? PlaneCr : PlaneCb;
  assign step_mode = step_cand ? ModePlanar : dm_q;
  assign step_last = (step_q == (two_q ? 2'd3 : 2'd1));

  // A grant comes in the cycle after the scheduler took the pass, so the next
  // step is shown in that cycle already
  assign pass_step = pass_grant_i ? step_q + 2'd1 : step_q;

  assign done_hit = pass_done_valid_i && (pass_done_i.tile == dy_tile_t'(Tile))
                 && (pass_done_i.kind == PassChroma);
  assign rsp_hit  = rdo_rsp_valid_i && (rdo_rsp_i.tile == dy_tile_t'(Tile))
                 && (rdo_rsp_i.plane != PlaneY);
  assign rsp_cand = rdo_rsp_i.rdo_cand;
  assign rsp_cr = (rdo_rsp_i.plane == PlaneCr);

  // Responses are summed one cycle after they arrive, because the lane pick
  // and the 48-bit add behind the response port do not fit the cycle
  logic     rsp_hit_q;
  logic     rsp_cand_q;
  logic     rsp_cr_q;
  dy_cost_t rsp_cost_q;
  logic     rsp_cbf_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_hit_q  <= 1'b0;
      rsp_cand_q <= 1'b0;
      rsp_cr_q   <= 1'b0;
      rsp_cost_q <= '0;
      rsp_cbf_q  <= 1'b0;
    end else begin
      rsp_hit_q  <= rsp_hit;
      rsp_cand_q <= rsp_cand;
      rsp_cr_q   <= rsp_cr;
      rsp_cost_q <= rdo_rsp_i.cost;
      rsp_cbf_q  <= rdo_rsp_i.cbf;
    end
  end

  // ===========================================================================
  // Requests
  // ===========================================================================

  always_comb begin
    open_o              = '0;
    open_o.tile         = dy_tile_t'(Tile);
    open_o.level        = level_q;
    open_o.x4           = dy_pos_t'({region_x_q, 2'b00}) + dy_pos_t'(bx_q);
    open_o.y4           = dy_pos_t'({region_y_q, 2'b00}) + dy_pos_t'(by_q);
    open_o.chroma       = 1'b1;

    pass_o              = '0;
    pass_o.tile         = dy_tile_t'(Tile);
    pass_o.kind         = PassChroma;
    pass_o.level        = level_q;
    pass_o.x4           = open_o.x4;
    pass_o.y4           = open_o.y4;
    pass_o.plane        = pass_step[0] ? PlaneCr : PlaneCb;
    pass_o.cand         = dy_cand_idx_t'(pass_step[1]);
    pass_o.mode         = pass_step[1] ? ModePlanar : dm_q;
    pass_o.last         = 1'b1;

    rdo_req_o           = '0;
    rdo_req_o.tile      = dy_tile_t'(Tile);
    rdo_req_o.plane     = step_plane;
    rdo_req_o.level     = level_q;
    rdo_req_o.x4        = open_o.x4;
    rdo_req_o.y4        = open_o.y4;
    rdo_req_o.pred_slot = dy_cand_idx_t'(step_cand);
    rdo_req_o.rdo_cand  = step_cand;
    rdo_req_o.mode      = step_mode;
    rdo_req_o.qp_prime  = ctx_i.qp_prime_c;
    rdo_req_o.lambda    = ctx_i.lambda;
    if (step_plane == PlaneCb) begin
      rdo_req_o.mode_bits = step_cand ? dy_bits_t'(w_other_i) : dy_bits_t'(w_dm_i);
    end

    commit_o       = '0;
    commit_o.tile  = dy_tile_t'(Tile);
    commit_o.plane = step_q[0] ? PlaneCr : PlaneCb;
    commit_o.level = level_q;
    commit_o.x4    = open_o.x4;
    commit_o.y4    = open_o.y4;
    commit_o.mode  = pick_q ? ModePlanar : dm_q;
  end

  assign open_valid_o    = (state_q == StOpen);
  assign pass_valid_o    = (state_q == StPass) && !(pass_grant_i && step_last);
  assign rdo_req_valid_o = (state_q == StRdo);
  assign collect_o       = (state_q inside {StRdo, StWaitRsp});
  assign commit_valid_o  = (state_q == StCommit);
  assign edge_set_o      = {1'b1, 2'b00, pick_q, step_q[0]};

  assign copy_valid_o    = (state_q == StCopy);
  assign copy_set_o      = {1'b1, 2'b00, pick_q, step_q[0]};
  assign copy_plane_o    = step_q[0] ? PlaneCr : PlaneCb;
  assign copy_level_o    = level_q;
  assign copy_x4_o       = {1'b0, bx_q};
  assign copy_y4_o       = {1'b0, by_q};

  assign info_we_o       = (state_q == StInfo);
  assign info_blk_o      = blk_q[3:0];
  assign info_cbf_cb_o   = cbf_q[pick_q][0];
  assign info_cbf_cr_o   = cbf_q[pick_q][1];
  assign info_ipm_o      = pick_q ? IpmPlanar : IpmDm;
  assign info_mode_o     = pick_q ? ModePlanar : dm_q;

  // ===========================================================================
  // Sequencer
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= StIdle;
      blk_q        <= '0;
      level_q      <= Level4;
      bx_q         <= '0;
      by_q         <= '0;
      dm_q         <= '0;
      two_q        <= 1'b0;
      step_q       <= '0;
      done_count_q <= '0;
      rsp_seen_q   <= '0;
      cost_q       <= '0;
      cbf_q        <= '0;
      pick_q       <= 1'b0;
      region_x_q   <= 1'b0;
      region_y_q   <= 1'b0;
    end else begin
      case (state_q)
        StIdle: begin
          if (start_i) begin
            state_q    <= StScan;
            blk_q      <= '0;
            region_x_q <= region_x_i;
            region_y_q <= region_y_i;
          end
        end

        // Next CU origin inside the picture, z-order
        StScan: begin
          if (blk_q[4]) begin
            state_q <= StIdle;
          end else if (blk.in_pic && blk.cu_origin) begin
            state_q <= StOpen;
            level_q <= dy_level_t'(blk.log2_size_m3);
            bx_q    <= {blk_q[2], blk_q[0]};
            by_q    <= {blk_q[3], blk_q[1]};
            dm_q    <= blk.luma_mode[0];
            two_q   <= (blk.luma_mode[0] != ModePlanar);
          end else begin
            blk_q <= blk_q + 5'd1;
          end
        end

        StOpen: begin
          if (open_ready_i) begin
            state_q <= StWaitOpen;
          end
        end

        StWaitOpen: begin
          if (open_done_i) begin
            state_q      <= StPass;
            step_q       <= '0;
            done_count_q <= '0;
            rsp_seen_q   <= '0;
            cost_q       <= '0;
          end
        end

        StPass: begin
          if (pass_grant_i) begin
            if (step_last) begin
              state_q <= StWaitPass;
            end else begin
              step_q <= step_q + 2'd1;
            end
          end
        end

        StWaitPass: begin
          if (done_count_q == (two_q ? 3'd4 : 3'd2)) begin
            state_q <= StGate;
          end
        end

        StGate: begin
          if (rdo_gate_i) begin
            state_q <= StRdo;
            step_q  <= '0;
          end
        end

        StRdo: begin
          if (rdo_req_ready_i) begin
            if (step_last) begin
              state_q <= StWaitRsp;
            end else begin
              step_q <= step_q + 2'd1;
            end
          end
        end

        // Lower summed cost wins, ties to DM
        StWaitRsp: begin
          if ((rsp_seen_q[0] == 2'b11) && (!two_q || (rsp_seen_q[1] == 2'b11))) begin
            state_q <= StCommit;
            step_q  <= '0;
            pick_q  <= two_q && (cost_q[1] < cost_q[0]);
          end
        end

        StCommit: begin
          if (commit_ready_i) begin
            step_q <= step_q + 2'd1;
            if (step_q[0]) begin
              state_q <= StCopy;
              step_q  <= '0;
            end
          end
        end

        StCopy: begin
          if (copy_ready_i) begin
            step_q <= step_q + 2'd1;
            if (step_q[0]) begin
              state_q <= StInfo;
            end
          end
        end

        StInfo: begin
          state_q <= StScan;
          blk_q   <= blk_q + (5'd1 << (2 * level_q));
        end

        default: state_q <= StIdle;
      endcase

      if (done_hit) begin
        done_count_q <= done_count_q + 3'd1;
      end
      if (rsp_hit_q) begin
        rsp_seen_q[rsp_cand_q][rsp_cr_q] <= 1'b1;
        cost_q[rsp_cand_q]               <= cost_q[rsp_cand_q] + rsp_cost_q;
        cbf_q[rsp_cand_q][rsp_cr_q]      <= rsp_cbf_q;
      end
    end
  end

  assign done_o = (state_q == StScan) && blk_q[4];
  assign idle_o = (state_q == StIdle);

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_start_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> idle_o);

  a_rsp_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_hit |-> collect_o);

  a_pass_done_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    done_hit |-> (state_q inside {StPass, StWaitPass}));

  a_open_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    open_valid_o && !open_ready_i |=> open_valid_o && $stable(
      open_o
  ));

  a_commit_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    commit_valid_o && !commit_ready_i |=> commit_valid_o && $stable(
      commit_o
  ));
`endif

endmodule
