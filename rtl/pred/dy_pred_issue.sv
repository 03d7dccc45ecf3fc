// =============================================================================
// dy_pred_issue.sv : predictor beat issue, original prefetch, credits
// =============================================================================

module dy_pred_issue
  import dy_pkg::*;
#(
    parameter type         info_t    = logic,
    parameter type         beat_t    = logic,
    parameter int unsigned OutDepth  = 6,
    parameter int unsigned OrigDepth = 12
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic  ctx_valid_i,
    input  info_t ctx_info_i,
    output logic  ctx_pop_o,

    output logic       md_req_valid_o,
    input  logic       md_req_ready_i,
    output dy_md_req_t md_req_o,
    input  logic       md_use_i,

    output logic        issue_o,
    output beat_t       beat_o,
    output logic  [4:0] origin_x_o,
    output logic  [4:0] origin_y_o
);

  localparam int unsigned CreditWidth = 3;
  localparam int unsigned OrigWidth = $clog2(OrigDepth + 1);

  typedef logic [CreditWidth-1:0] credit_t;
  typedef logic [OrigWidth-1:0] orig_count_t;
  typedef logic [2:0] beat_index_t;
  typedef logic [3:0] word_count_t;

  // ===========================================================================
  // Beat origin
  // ===========================================================================

  function automatic logic [9:0] origin_of(dy_level_t level, logic rmd, logic [1:0] strip,
                                           beat_index_t index);
    logic [4:0] x;
    logic [4:0] y;
    x = '0;
    y = '0;
    case (level)
      Level4: begin
        x = '0;
        y = '0;
      end
      Level8: begin
        y = {2'd0, index[0], 2'd0};
      end
      Level16: begin
        if (rmd) begin
          x = {1'b0, index[1], 3'd0};
          y = {1'b0, index[2], index[0], 2'd0};
        end else begin
          y = {1'b0, index, 1'b0};
        end
      end
      default: begin
        if (rmd) begin
          x = {index[2:1], 3'd0};
          y = {strip, index[0], 2'd0};
        end else begin
          y = {strip, index};
        end
      end
    endcase
    return {x, y};
  endfunction

  // ===========================================================================
  // Current pass
  // ===========================================================================

  logic        current_valid_q;
  info_t       current_q;
  beat_index_t current_index_q;
  logic        start;
  info_t       beat_info;
  beat_index_t beat_index;
  logic        start_push;
  logic        credit_ok;
  credit_t     credit_q;
  credit_t     credit_drained;

  assign beat_info = current_valid_q ? current_q : ctx_info_i;
  assign beat_index = current_valid_q ? current_index_q : '0;

  assign {origin_x_o, origin_y_o} = origin_of(
      beat_info.pass.level, beat_info.rmd, beat_info.pass.strip, beat_index
  );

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
  // Original prefetch
  // ===========================================================================

  // Words are requested in beat order, first the rest of the current pass and
  // then the pass at the head of the context FIFO. A pass starts once its
  // first word is requested, and each later beat issues once its own word is,
  // so a pass that follows a shorter one does not wait for all of its words.
  // The MD store answers in time for the tap stage of a beat that issues in
  // the cycle of its request. A beat then waits only while the MD store
  // refuses its word.
  word_count_t       head_words;
  word_count_t       fetched_q;
  word_count_t       current_words_q;
  word_count_t       current_fetched_q;
  orig_count_t       held_q;
  logic              fetch_current;
  logic              md_take;
  logic              take_current;
  logic              take_head;
  dy_tile_t          fetch_tile;
  dy_level_t         fetch_level;
  logic        [2:0] fetch_x8;
  dy_pos_t           fetch_y4;
  logic        [1:0] fetch_strip;
  beat_index_t       fetch_index;
  word_count_t       head_fetched;
  word_count_t       current_fetched;
  logic              head_word_ready;
  logic              beat_word_ready;

  assign head_words = ctx_info_i.rmd ? word_count_t'(ctx_info_i.last_beat) + 4'd1 : '0;
  assign fetch_current = current_valid_q && (current_fetched_q < current_words_q);
  assign fetch_tile = fetch_current ? current_q.pass.tile : ctx_info_i.pass.tile;
  assign fetch_level = fetch_current ? current_q.pass.level : ctx_info_i.pass.level;
  assign fetch_x8 = fetch_current ? current_q.pass.x4[3:1] : ctx_info_i.pass.x4[3:1];
  assign fetch_y4 = fetch_current ? current_q.pass.y4 : ctx_info_i.pass.y4;
  assign fetch_strip = fetch_current ? current_q.pass.strip : ctx_info_i.pass.strip;
  assign fetch_index = beat_index_t'(fetch_current ? current_fetched_q : fetched_q);

  assign md_req_valid_o = (fetch_current || (ctx_valid_i && (fetched_q < head_words)))
                       && (32'(held_q) < OrigDepth);
  assign md_take = md_req_valid_o && md_req_ready_i;
  assign take_current = md_take && fetch_current;
  assign take_head = md_take && !fetch_current;

  assign head_fetched = fetched_q + word_count_t'(take_head);
  assign current_fetched = current_fetched_q + word_count_t'(take_current);
  assign head_word_ready = (head_words == '0) || (head_fetched != '0);
  assign beat_word_ready = (current_words_q == '0)
                        || (current_fetched > word_count_t'(current_index_q));

  // Word k of an RMD pass is the 8x4 block of beat k
  always_comb begin
    beat_index_t k;
    logic [1:0] dx;
    logic [2:0] dy;
    k = fetch_index;
    case (fetch_level)
      Level4:  {dx, dy} = '0;
      Level8:  {dx, dy} = {2'd0, 2'd0, k[0]};
      Level16: {dx, dy} = {1'b0, k[1], 1'b0, k[2], k[0]};
      default: {dx, dy} = {k[2:1], fetch_strip, k[0]};
    endcase
    md_req_o.tile  = fetch_tile;
    md_req_o.plane = PlaneY;
    md_req_o.blk_x = fetch_x8 + dx;
    md_req_o.blk_y = fetch_y4 + 4'(dy);
  end

  // ===========================================================================
  // Credits and issue
  // ===========================================================================

  // The output FIFO drains one write per cycle and has no back pressure.
  // credit_q predicts its occupancy, counted in writes, when the beat issued
  // now reaches it. A pass writes at most one beat per cycle, so a pass whose
  // first write fits has room for all of them.
  assign credit_drained = credit_q - credit_t'(credit_q != '0);
  assign start_push     = !ctx_info_i.rmd || (ctx_info_i.pass.level <= Level8);
  assign credit_ok      = (32'(credit_drained) + 32'(start_push)) <= OutDepth - 1;

  assign start          = !current_valid_q && ctx_valid_i && credit_ok && head_word_ready;
  assign issue_o        = current_valid_q ? beat_word_ready : start;
  assign ctx_pop_o      = start;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      current_valid_q   <= 1'b0;
      current_index_q   <= '0;
      current_words_q   <= '0;
      current_fetched_q <= '0;
      credit_q          <= '0;
      fetched_q         <= '0;
      held_q            <= '0;
    end else begin
      credit_q <= credit_drained + credit_t'(issue_o && beat_o.push);
      held_q   <= held_q + orig_count_t'(md_take) - orig_count_t'(md_use_i);
      if (ctx_pop_o) begin
        fetched_q         <= '0;
        current_words_q   <= head_words;
        current_fetched_q <= head_fetched;
      end else begin
        fetched_q         <= head_fetched;
        current_fetched_q <= current_fetched;
      end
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
  a_held_bound : assert property (@(posedge clk_i) disable iff (!rst_ni)
    32'(held_q) <= OrigDepth);
  a_use_held : assert property (@(posedge clk_i) disable iff (!rst_ni)
    md_use_i |-> held_q != '0);

  // A started pass waits only while the MD store refuses its next word
  a_pass_wait_md : assert property (@(posedge clk_i) disable iff (!rst_ni)
    current_valid_q && !issue_o |-> fetch_current && md_req_valid_o && !md_req_ready_i);
  a_words_in_order : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !current_valid_q |-> current_fetched_q == current_words_q || current_words_q == '0);
  a_pass_write_room : assert property (@(posedge clk_i) disable iff (!rst_ni)
    issue_o && current_valid_q |-> (32'(credit_drained) + 32'(beat_o.push)) <= OutDepth - 1);
`endif
  // verilog_format: on

endmodule
