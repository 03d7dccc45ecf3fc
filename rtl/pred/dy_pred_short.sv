// =============================================================================
// dy_pred_short.sv : SATD cost accumulators and RMD shortlist
// =============================================================================

module dy_pred_short
  import dy_pkg::*;
#(
    parameter dy_cfg_t     Cfg       = DyCfg10bit,
    parameter int unsigned RateWidth = LambdaSatdW
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                     block_valid_i,
    input dy_pass_t                 block_pass_i,
    input logic                     block_rmd_i,
    input logic                     block_quad_i,
    input logic                     block_second_i,
    input logic                     block_accumulate_i,
    input logic                     block_add_rate_i,
    input logic                     block_last_i,
    input dy_mode_t [          1:0] block_mode_i,
    input logic     [RateWidth-1:0] block_rate_i,
    input dy_mode_t [          2:0] block_mpm_i,
    input logic     [          2:0] block_num_i,
    input dy_satd_t [          1:0] satd_i,

    // Block of the next cycle, for the registered accumulator selects
    input dy_tile_t     next_tile_i,
    input dy_level_t    next_level_i,
    input dy_cand_idx_t next_cand_i,

    output logic        rmd_valid_o,
    output dy_rmd_rsp_t rmd_o,

    output logic     pass_done_valid_o,
    output dy_pass_t pass_done_o
);

  localparam int unsigned NumRdoCand = Cfg.NumRdoCand;

  typedef struct packed {
    dy_pass_t       pass;
    logic           rmd;
    logic           quad;
    dy_mode_t [2:0] mpm;
    logic [2:0]     num;
  } retire_t;

  typedef struct packed {
    dy_satd_t     cost;
    dy_cand_idx_t idx;
    dy_mode_t     mode;
  } entry_t;

  // ===========================================================================
  // Candidate accumulators
  // ===========================================================================

  dy_satd_t  [NumTiles-1:0][NumLevels-1:0][MaxCand-1:0] acc_q;
  dy_mode_t  [NumTiles-1:0][NumLevels-1:0][MaxCand-1:0] acc_mode_q;
  logic      [NumTiles-1:0][NumLevels-1:0][MaxCand-1:0] written_q;

  logic                                                 retire_valid_q;
  retire_t                                              retire_q;
  logic                                                 retire_rmd;
  dy_tile_t                                             acc_tile;
  dy_level_t                                            acc_level;
  logic                                                 acc_restart;
  logic                                                 pu_restart;
  dy_satd_t                                             acc_base;
  dy_satd_t                                             acc_value;

  logic                                                 acc_we;

  // One-hot selects of the block's accumulators and shortlist, registered
  // from the block of the next cycle. They replace the tile, level and
  // candidate fields as read and write selects, whose fanout over thousands
  // of flops is too slow.
  logic      [NumTiles-1:0][NumLevels-1:0][MaxCand-1:0] acc_hot_q;
  logic      [NumTiles-1:0][NumLevels-1:0]              pu_hot_q;
  logic      [NumTiles-1:0]                             tile_hot_q;
  logic      [NumTiles-1:0][NumLevels-1:0]              retire_hot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_hot_q  <= '0;
      pu_hot_q   <= '0;
      tile_hot_q <= '0;
    end else begin
      acc_hot_q                                         <= '0;
      pu_hot_q                                          <= '0;
      tile_hot_q                                        <= '0;
      acc_hot_q[next_tile_i][next_level_i][next_cand_i] <= 1'b1;
      pu_hot_q[next_tile_i][next_level_i]               <= 1'b1;
      tile_hot_q[next_tile_i]                           <= 1'b1;
    end
  end

  assign retire_rmd = retire_valid_q && retire_q.rmd && !retire_q.quad && retire_q.pass.last;
  assign acc_tile = block_pass_i.tile;
  assign acc_level = block_pass_i.level;
  assign acc_we = block_valid_i && block_accumulate_i && !block_quad_i;

  // The first block of a candidate carries its rate and restarts its sum, and
  // the first block of entry 0 restarts the PU. Sums are not cleared at
  // retire because an aborted PU never retires and would leave stale sums.
  assign acc_restart = block_add_rate_i;
  assign pu_restart = acc_restart && (block_pass_i.cand == '0);

  always_comb begin
    acc_base = '0;
    for (int t = 0; t < NumTiles; t++) begin
      for (int l = 0; l < NumLevels; l++) begin
        for (int c = 0; c < MaxCand; c++) begin
          acc_base = acc_base | (acc_q[t][l][c] & {SatdWidth{acc_hot_q[t][l][c]}});
        end
      end
    end
    if (acc_restart) begin
      acc_base = '0;
    end
    acc_value = acc_base + satd_i[0] + (block_add_rate_i ? SatdWidth'(block_rate_i) : '0);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_q     <= '0;
      written_q <= '0;
    end else if (acc_we) begin
      for (int t = 0; t < NumTiles; t++) begin
        for (int l = 0; l < NumLevels; l++) begin
          if (pu_restart && pu_hot_q[t][l]) begin
            written_q[t][l] <= '0;
          end
          for (int c = 0; c < MaxCand; c++) begin
            if (acc_hot_q[t][l][c]) begin
              acc_q[t][l][c]     <= acc_value;
              written_q[t][l][c] <= 1'b1;
            end
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int t = 0; t < NumTiles; t++) begin
      for (int l = 0; l < NumLevels; l++) begin
        for (int c = 0; c < MaxCand; c++) begin
          if (acc_we && acc_hot_q[t][l][c]) begin
            acc_mode_q[t][l][c] <= block_mode_i[0];
          end
        end
      end
    end
  end

  // ===========================================================================
  // 4x4 shortlist
  // ===========================================================================

  // A 4x4 block arrives with both costs complete, so its entries are merged
  // at once into the tile's running shortlist, which a later entry displaces
  // only with a strictly lower cost. The last pass sends the shortlist from
  // this stage and skips the retire stage.
  localparam int unsigned NumItems = NumRdoCand + 2;

  entry_t [  NumTiles-1:0][NumRdoCand-1:0] best_q;
  entry_t [  NumItems-1:0]                 item;
  logic   [  NumItems-1:0]                 item_valid;
  logic   [  NumItems-1:0][           2:0] item_rank;
  entry_t [NumRdoCand-1:0]                 best_d;
  logic                                    quad_we;
  logic                                    quad_done;

  assign quad_we   = block_valid_i && block_accumulate_i && block_quad_i;
  assign quad_done = quad_we && block_pass_i.last;

  always_comb begin
    for (int r = 0; r < NumRdoCand; r++) begin
      item[r] = '0;
      for (int t = 0; t < NumTiles; t++) begin
        item[r] = item[r] | (best_q[t][r] & {$bits(entry_t) {tile_hot_q[t]}});
      end
      item_valid[r] = !pu_restart && (32'(block_pass_i.cand) > r);
    end
    item[NumRdoCand].cost    = satd_i[0];
    item[NumRdoCand].idx     = block_pass_i.cand;
    item[NumRdoCand].mode    = block_mode_i[0];
    item_valid[NumRdoCand]   = 1'b1;
    item[NumRdoCand+1].cost  = satd_i[1];
    item[NumRdoCand+1].idx   = block_pass_i.cand + 3'd1;
    item[NumRdoCand+1].mode  = block_mode_i[1];
    item_valid[NumRdoCand+1] = block_second_i;

    // Items are in list order, so a tie keeps the earlier one ahead
    for (int i = 0; i < NumItems; i++) begin
      item_rank[i] = '0;
      for (int j = 0; j < NumItems; j++) begin
        if (j != i && item_valid[j]
            && (item[j].cost < item[i].cost || (item[j].cost == item[i].cost && j < i))) begin
          item_rank[i] = item_rank[i] + 3'd1;
        end
      end
    end

    best_d = '0;
    for (int r = 0; r < NumRdoCand; r++) begin
      for (int i = 0; i < NumItems; i++) begin
        if (item_valid[i] && item_rank[i] == 3'(r)) begin
          best_d[r] = item[i];
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int t = 0; t < NumTiles; t++) begin
      if (quad_we && tile_hot_q[t]) begin
        best_q[t] <= best_d;
      end
    end
  end

  // ===========================================================================
  // Retire, shortlist and pass done
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      retire_valid_q <= 1'b0;
    end else begin
      retire_valid_q <= block_valid_i && block_last_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (block_valid_i && block_last_i) begin
      retire_q.pass <= block_pass_i;
      retire_q.rmd  <= block_rmd_i;
      retire_q.quad <= block_quad_i;
      retire_q.mpm  <= block_mpm_i;
      retire_q.num  <= block_num_i;
      retire_hot_q  <= pu_hot_q;
    end
  end

  dy_satd_t    [MaxCand-1:0]      cost;
  dy_mode_t    [MaxCand-1:0]      cost_mode;
  logic        [MaxCand-1:0][2:0] rank;
  dy_rmd_rsp_t                    rmd_d;
  dy_rmd_rsp_t                    quad_rmd;
  logic                           rank_held_q;
  dy_rmd_rsp_t                    rank_rmd_q;

  always_comb begin
    cost      = '0;
    cost_mode = '0;
    for (int t = 0; t < NumTiles; t++) begin
      for (int l = 0; l < NumLevels; l++) begin
        cost      = cost | (acc_q[t][l] & {($bits(cost)) {retire_hot_q[t][l]}});
        cost_mode = cost_mode | (acc_mode_q[t][l] & {($bits(cost_mode)) {retire_hot_q[t][l]}});
      end
    end
  end

  // Rank of each entry by cost, then list index
  always_comb begin
    for (int i = 0; i < MaxCand; i++) begin
      rank[i] = '0;
      for (int j = 0; j < MaxCand; j++) begin
        if (j != i && j < int'(retire_q.num)
            && (cost[j] < cost[i] || (cost[j] == cost[i] && j < i))) begin
          rank[i] = rank[i] + 3'd1;
        end
      end
    end

    rmd_d.tile       = retire_q.pass.tile;
    rmd_d.level      = retire_q.pass.level;
    rmd_d.x4         = retire_q.pass.x4;
    rmd_d.y4         = retire_q.pass.y4;
    rmd_d.epoch      = retire_q.pass.epoch;
    rmd_d.mpm        = retire_q.mpm;
    rmd_d.short_idx  = '0;
    rmd_d.short_mode = '0;
    for (int r = 0; r < NumRdoCand; r++) begin
      for (int i = 0; i < MaxCand; i++) begin
        if (i < int'(retire_q.num) && rank[i] == 3'(r)) begin
          rmd_d.short_idx[r]  = dy_cand_idx_t'(i);
          rmd_d.short_mode[r] = cost_mode[i];
        end
      end
    end
  end

  always_comb begin
    quad_rmd       = '0;
    quad_rmd.tile  = block_pass_i.tile;
    quad_rmd.level = block_pass_i.level;
    quad_rmd.x4    = block_pass_i.x4;
    quad_rmd.y4    = block_pass_i.y4;
    quad_rmd.epoch = block_pass_i.epoch;
    quad_rmd.mpm   = block_mpm_i;
    for (int r = 0; r < NumRdoCand; r++) begin
      quad_rmd.short_idx[r]  = best_d[r].idx;
      quad_rmd.short_mode[r] = best_d[r].mode;
    end
  end

  // A 4x4 shortlist takes the output first. A larger PU's shortlist that
  // meets one waits in a register, at most four cycles because each tile has
  // one 4x4 PU in RMD, and the next larger shortlist comes six beats later at
  // the earliest.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rmd_valid_o       <= 1'b0;
      pass_done_valid_o <= 1'b0;
      rank_held_q       <= 1'b0;
    end else begin
      rmd_valid_o       <= quad_done || retire_rmd || rank_held_q;
      pass_done_valid_o <= retire_valid_q;
      rank_held_q       <= (retire_rmd || rank_held_q) && quad_done;
    end
  end

  always_ff @(posedge clk_i) begin
    if (quad_done) begin
      rmd_o <= quad_rmd;
    end else if (rank_held_q) begin
      rmd_o <= rank_rmd_q;
    end else if (retire_rmd) begin
      rmd_o <= rmd_d;
    end
    if (retire_rmd && quad_done) begin
      rank_rmd_q <= rmd_d;
    end
    if (retire_valid_q) begin
      pass_done_o <= retire_q.pass;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // verilog_format: off
`ifndef SYNTHESIS
  logic [MaxCand-1:0] all_written;
  assign all_written = MaxCand'((1 << retire_q.num) - 1);

  a_acc_slot : assert property (@(posedge clk_i) disable iff (!rst_ni)
    block_valid_i && block_accumulate_i |-> block_pass_i.cand < block_num_i);
  a_rank_held_once : assert property (@(posedge clk_i) disable iff (!rst_ni)
    rank_held_q |-> !retire_rmd);
  a_shortlist_complete : assert property (@(posedge clk_i) disable iff (!rst_ni)
    retire_rmd |-> written_q[retire_q.pass.tile][retire_q.pass.level] == all_written);
  a_quad_restarts : assert property (@(posedge clk_i) disable iff (!rst_ni)
    quad_we |-> acc_restart && block_pass_i.level == Level4);
  a_sum_continues : assert property (@(posedge clk_i) disable iff (!rst_ni)
    acc_we && !acc_restart |-> written_q[acc_tile][acc_level][block_pass_i.cand]);
  a_pu_in_order : assert property (@(posedge clk_i) disable iff (!rst_ni)
    acc_we && acc_restart && !pu_restart |-> written_q[acc_tile][acc_level][0]);
  a_hot_select : assert property (@(posedge clk_i) disable iff (!rst_ni)
    block_valid_i |-> acc_hot_q[acc_tile][acc_level][block_pass_i.cand]
                      && tile_hot_q[acc_tile] && pu_hot_q[acc_tile][acc_level]);
  a_quad_shortlist_full : assert property (@(posedge clk_i) disable iff (!rst_ni)
    quad_done |-> 32'(block_pass_i.cand) + (block_second_i ? 2 : 1) == 32'(block_num_i)
                  && 32'(block_num_i) >= NumRdoCand);
`endif
// verilog_format: on

endmodule
