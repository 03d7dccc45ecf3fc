// =============================================================================
// dy_pred_issue.sv : predictor beat issue and output credits
// =============================================================================

module dy_pred_issue
  import dy_pkg::*;
#(
    parameter type         info_t   = logic,
    parameter type         beat_t   = logic,
    parameter int unsigned OutDepth = 6
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic  ctx_valid_i,
    input  info_t ctx_info_i,
    output logic  ctx_pop_o,

    output logic       md_req_valid_o,
    input  logic       md_req_ready_i,
    output dy_md_req_t md_req_o,

    output logic        issue_o,
    output beat_t       beat_o,
    output logic  [4:0] origin_x_o,
    output logic  [4:0] origin_y_o
);

  localparam int unsigned CreditWidth = 3;

  typedef logic [CreditWidth-1:0] credit_t;
  typedef logic [2:0] beat_index_t;

  // ===========================================================================
  // Current pass
  // ===========================================================================

  logic        current_valid_q;
  info_t       current_q;
  beat_index_t current_index_q;
  logic        beat_valid;
  info_t       beat_info;
  beat_index_t beat_index;
  logic        credit_ok;
  credit_t     credit_q;
  credit_t     credit_drained;

  assign beat_valid = current_valid_q || ctx_valid_i;
  assign beat_info  = current_valid_q ? current_q : ctx_info_i;
  assign beat_index = current_valid_q ? current_index_q : '0;

  // ===========================================================================
  // Beat origin
  // ===========================================================================

  always_comb begin
    logic [1:0] strip;
    strip    = beat_info.pass.strip;
    origin_x_o = '0;
    origin_y_o = '0;
    case (beat_info.pass.level)
      Level4: begin
        origin_x_o = '0;
        origin_y_o = '0;
      end
      Level8: begin
        origin_y_o = {2'd0, beat_index[0], 2'd0};
      end
      Level16: begin
        if (beat_info.rmd) begin
          origin_x_o = {1'b0, beat_index[1], 3'd0};
          origin_y_o = {1'b0, beat_index[2], beat_index[0], 2'd0};
        end else begin
          origin_y_o = {1'b0, beat_index, 1'b0};
        end
      end
      default: begin
        if (beat_info.rmd) begin
          origin_x_o = {beat_index[2:1], 3'd0};
          origin_y_o = {strip, beat_index[0], 2'd0};
        end else begin
          origin_y_o = {strip, beat_index};
        end
      end
    endcase
  end

  // ===========================================================================
  // Beat fields
  // ===========================================================================

  always_comb begin
    beat_o.info    = beat_info;
    beat_o.wr_beat = {2'd0, beat_index};
    if (!beat_info.rmd && beat_info.pass.level == Level32) begin
      beat_o.wr_beat = {beat_info.pass.strip, beat_index};
    end
    beat_o.last = (beat_index == beat_info.last_beat);
    beat_o.push = !beat_info.rmd || (beat_info.pass.level <= Level8);
    beat_o.pair = beat_info.quad && beat_info.second;
    beat_o.bottom = beat_index[0];
    beat_o.add_rate   = beat_info.quad
                    || (beat_index == 3'd1
                        && (beat_info.pass.level != Level32 || beat_info.pass.strip == 2'd0));
  end

  // ===========================================================================
  // Credits and issue
  // ===========================================================================

  // The output FIFO drains one write per cycle and has no back pressure.
  // credit_q predicts its occupancy, counted in writes, when the beat issued
  // now reaches it, so a beat issues only if that write still fits. A 4x4
  // pass writes both list entries in one beat.
  assign credit_drained = credit_q - credit_t'(credit_q != '0);
  assign credit_ok      = (32'(credit_drained) + 32'(beat_o.push)) <= OutDepth - 1;

  assign md_req_valid_o = beat_valid && credit_ok && beat_info.rmd;
  assign issue_o        = beat_valid && credit_ok && (!beat_info.rmd || md_req_ready_i);
  assign ctx_pop_o      = issue_o && !current_valid_q;

  always_comb begin
    md_req_o.tile  = beat_info.pass.tile;
    md_req_o.plane = PlaneY;
    md_req_o.blk_x = beat_info.pass.x4[3:1] + origin_x_o[4:3];
    md_req_o.blk_y = beat_info.pass.y4 + 4'(origin_y_o[4:2]);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      current_valid_q <= 1'b0;
      current_index_q <= '0;
      credit_q        <= '0;
    end else begin
      credit_q <= credit_drained + credit_t'(issue_o && beat_o.push);
      if (issue_o) begin
        if (beat_o.last) begin
          current_valid_q <= 1'b0;
        end else begin
          current_valid_q <= 1'b1;
          current_index_q <= beat_index + 3'd1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (ctx_pop_o) begin
      current_q <= ctx_info_i;
    end
  end


  // ===========================================================================
  // Assertions
  // ===========================================================================

  // verilog_format: off
`ifndef SYNTHESIS
  a_md_stable : assert property (@(posedge clk_i) disable iff (!rst_ni)
    md_req_valid_o && !md_req_ready_i |=> md_req_valid_o && $stable(md_req_o));
  a_credit_bound : assert property (@(posedge clk_i) disable iff (!rst_ni)
    32'(credit_q) <= OutDepth - 1);
  a_pop_valid : assert property (@(posedge clk_i) disable iff (!rst_ni)
    ctx_pop_o |-> ctx_valid_i);
`endif
  // verilog_format: on

endmodule
