// =============================================================================
// dy_qt_pu_abstract.sv : free PU engine for the commit proof
// =============================================================================

// Replaces dy_qt_pu in the commit proof. Every output is free except for the
// contract below, which dy_formal_bind.sv asserts on the real engine in the
// top-level testbench.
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

    input logic          start_i,
    input dy_pos_t       x4_i,
    input dy_pos_t       y4_i,
    input logic          abort_i,
    input logic    [2:0] cand_num_i,

    /* verilator lint_off UNUSEDSIGNAL */
    input dy_ctu_ctx_t ctx_i,
    input dy_weights_t weights_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic        chain_class_i,

    output logic              pass_valid_o,
    output dy_pass_t          pass_o,
    output logic        [1:0] pass_class_o,
    input  logic              pass_grant_i,
    input  logic              pass_done_valid_i,
    input  dy_pass_t          pass_done_i,
    input  logic              rmd_valid_i,
    input  dy_rmd_rsp_t       rmd_i,

    input  logic        rdo_gate_i,
    output logic        bank_claim_o,
    output logic        rdo_req_valid_o,
    input  logic        rdo_req_ready_i,
    output dy_rdo_req_t rdo_req_o,
    input  logic        rdo_rsp_valid_i,
    input  dy_rdo_rsp_t rdo_rsp_i,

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

    input  dy_cost_t bound_i,
    output logic     over_o
);

  // ===========================================================================
  // Free values
  // ===========================================================================

  // Left undriven on purpose, the proof flow turns them into free inputs
  logic     free_pass_valid;
  dy_pass_t free_pass;
  logic     free_idle;
  logic     free_done;

  // ===========================================================================
  // Engine contract
  // ===========================================================================

  logic     active_q;
  logic     done_q;
  dy_pos_t  x4_q;
  dy_pos_t  y4_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      done_q   <= 1'b0;
      x4_q     <= '0;
      y4_q     <= '0;
    end else begin
      done_q <= done_o;
      if (done_o || abort_i) begin
        active_q <= 1'b0;
      end
      if (start_i) begin
        active_q <= 1'b1;
        x4_q     <= x4_i;
        y4_q     <= y4_i;
      end
    end
  end

  // Passes only between start and done or abort, at the started position
  assign pass_valid_o = free_pass_valid && (start_i || active_q);

  always_comb begin
    pass_o       = free_pass;
    pass_o.tile  = dy_tile_t'(Tile);
    pass_o.level = dy_level_t'(Level);
    pass_o.plane = PlaneY;
    pass_o.x4    = start_i ? x4_i : x4_q;
    pass_o.y4    = start_i ? y4_i : y4_q;
    if (free_pass.kind == PassChroma) begin
      pass_o.kind = PassRmd;
    end
  end

  // Done may stay asserted for one more cycle, because the engine counts
  // its last RDO response in the cycle after it arrives
  assign done_o = free_done && (active_q || done_q) && !abort_i;
  assign idle_o = free_idle && !active_q;

endmodule
