// =============================================================================
// dy_unit_pred_tb.sv : predictor, SATD and shortlist unit testbench
// =============================================================================

module dy_unit_pred_tb;

  import dy_pkg::*;
  import dy_model_pkg::*;

`ifdef DY_VARIANT_10B
  localparam dy_cfg_t Cfg = DyCfg10bit;
`else
  localparam dy_cfg_t Cfg = DyCfg8bit;
`endif

  localparam int BitDepth = Cfg.BitDepth;
  localparam int NumRdo = Cfg.NumRdoCand;
  localparam int Watchdog = 5000;

  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ===========================================================================
  // Design
  // ===========================================================================

  dy_ctu_ctx_t [NumTiles-1:0] ctu_ctx;
  dy_weights_t                weights;
  logic                       pass_valid;
  logic                       pass_ready;
  dy_pass_t                   pass;
  logic                       ref_req_valid;
  dy_ref_req_t                ref_req;
  dy_ref_set_t                ref_rsp;
  logic                       md_req_valid;
  logic                       md_req_ready;
  dy_md_req_t                 md_req;
  logic                       md_rsp_valid;
  dy_md_rsp_t                 md_rsp;
  logic                       pred_wr_valid;
  dy_pred_wr_t                pred_wr;
  logic                       rmd_valid;
  dy_rmd_rsp_t                rmd;
  logic                       pass_done_valid;
  dy_pass_t                   pass_done;
  logic                       busy;

  dy_pred #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .ctu_ctx_i        (ctu_ctx),
      .weights_i        (weights),
      .pass_valid_i     (pass_valid),
      .pass_ready_o     (pass_ready),
      .pass_i           (pass),
      .ref_req_valid_o  (ref_req_valid),
      .ref_req_o        (ref_req),
      .ref_rsp_i        (ref_rsp),
      .md_req_valid_o   (md_req_valid),
      .md_req_ready_i   (md_req_ready),
      .md_req_o         (md_req),
      .md_rsp_valid_i   (md_rsp_valid),
      .md_rsp_i         (md_rsp),
      .pred_wr_valid_o  (pred_wr_valid),
      .pred_wr_o        (pred_wr),
      .rmd_valid_o      (rmd_valid),
      .rmd_o            (rmd),
      .pass_done_valid_o(pass_done_valid),
      .pass_done_o      (pass_done),
      .busy_o           (busy)
  );

  // ===========================================================================
  // Neighbor manager and MD store
  // ===========================================================================

  dy_ref_set_t ref_set          [NumTiles][NumRefSlots];
  int          orig             [NumTiles][          3] [64*64];  // chroma uses 32x32 of it
  int          md_ready_percent;
  int          errors;
  bit          verbose;
  bit          serial;

  // Reference set, one cycle after the request
  always_ff @(posedge clk) begin
    if (ref_req_valid) ref_rsp <= ref_set[ref_req.tile][ref_req.slot];
    else ref_rsp <= 'x;
  end

  // MD store: random ready, answer two cycles after the accept
  logic       md_accept[2];
  dy_md_req_t md_pipe  [2];

  always_ff @(posedge clk) begin
    md_req_ready <= $urandom_range(99) < md_ready_percent;
    md_accept[0] <= md_req_valid && md_req_ready && rst_n;
    md_pipe[0]   <= md_req;
    md_accept[1] <= md_accept[0];
    md_pipe[1]   <= md_pipe[0];
  end

  always_comb begin
    md_rsp_valid = md_accept[1];
    md_rsp       = 'x;
    if (md_accept[1]) begin
      for (int i = 0; i < MdWordSamples; i++) begin
        md_rsp.samples[i] = SampleWidth'(orig[md_pipe[1].tile][md_pipe[1].plane]
                                            [(4*int'(md_pipe[1].blk_y)+i/8)*64+8*int'(md_pipe[1].blk_x)+i%8]);
      end
    end
  end

  // ===========================================================================
  // Expected predictions
  // ===========================================================================

  typedef struct {
    dy_tile_t      tile;
    dy_pass_kind_e kind;
    dy_plane_e     plane;
    int            cand;
    int            n;
    dy_model_blk_t pred;
    bit            seen[32];
  } expect_pred_t;

  expect_pred_t expected      [$];
  longint       cycle;
  longint       last_progress;
  int           passes_sent;
  int           passes_done;
  int           rmd_seen;
  int           beats_checked;
  dy_rmd_rsp_t  rmd_last;
  longint       busy_expected;
  longint       busy_cycles;
  dy_rmd_rsp_t  rmd_all       [$];
  int           quad_writes;
  longint       quad_first;
  longint       quad_last;
  int           accepts;
  longint       accept_first;
  longint       accept_last;

  // Accept of each tile's last 4x4 pass, and the cycles to its shortlist
  localparam int QuadShortlistCycles = 12;
  longint quad_accept [NumTiles];
  int     quad_latency[       $];

  always_ff @(posedge clk) cycle <= cycle + 1;

  // Predictor-busy cycles, one per beat of every pass
  longint busy_first;
  longint busy_last;

  always_ff @(posedge clk) begin
    if (rst_n && busy) begin
      busy_cycles <= busy_cycles + 1;
      if (busy_first < 0) busy_first <= cycle;
      busy_last <= cycle;
    end
  end

  function automatic void fail(string text);
    errors++;
    if (errors <= 20) $display("ERROR: %s", text);
  endfunction

  function automatic int find_pred(dy_tile_t tile, dy_pass_kind_e kind, dy_plane_e plane, int cand);
    foreach (expected[i]) begin
      if (expected[i].tile == tile && expected[i].kind == kind && expected[i].plane == plane
          && expected[i].cand == cand)
        return i;
    end
    return -1;
  endfunction

  // Beat b holds samples 32*b to 32*b+31 of the block in raster order. A 4x4
  // pass fills lanes 0 to 15 with list entry cand and, when the pair flag is
  // set, lanes 16 to 31 with entry cand + 1, else zeros.
  function automatic void check_beat(int index, int beat, int lane_from, int lane_to, int offset);
    int position;
    for (int i = lane_from; i <= lane_to; i++) begin
      position = 32 * beat + i - offset;
      if (int'(pred_wr.samples[i]) != expected[index].pred[position]) begin
        fail($sformatf(
             "%0dx%0d mode cand %0d kind %0d: predicted sample %0d is %0d, expected %0d",
             expected[index].n,
             expected[index].n,
             expected[index].cand,
             expected[index].kind,
             position,
             pred_wr.samples[i],
             expected[index].pred[position]
             ));
        return;
      end
    end
    expected[index].seen[beat] = 1;
    beats_checked++;
  endfunction

  always @(posedge clk) begin
    int index;
    int pair_index;
    if (rst_n && pred_wr_valid) begin
      last_progress = cycle;
      if (verbose) begin
        $display("%0d: pred_wr tile %0d kind %0d level %0d plane %0d cand %0d beat %0d", cycle,
                 pred_wr.tile, pred_wr.kind, pred_wr.level, pred_wr.plane, pred_wr.cand,
                 pred_wr.beat);
      end
      index = find_pred(pred_wr.tile, pred_wr.kind, pred_wr.plane, int'(pred_wr.cand));
      if (index < 0) begin
        fail($sformatf(
             "unexpected prediction write: tile %0d kind %0d plane %0d cand %0d",
             pred_wr.tile,
             pred_wr.kind,
             pred_wr.plane,
             pred_wr.cand
             ));
      end else if (expected[index].n == 4) begin
        check_beat(index, 0, 0, 15, 0);
        pair_index = find_pred(pred_wr.tile, pred_wr.kind, pred_wr.plane, int'(pred_wr.cand) + 1);
        if (pred_wr.kind == PassRmd && pred_wr.cand[0]) begin
          fail($sformatf("4x4 write with odd list index %0d", pred_wr.cand));
        end
        if (pred_wr.kind != PassRmd) pair_index = -1;
        if (pred_wr.pair != (pair_index >= 0)) begin
          fail($sformatf("4x4 write of cand %0d has pair flag %0d", pred_wr.cand, pred_wr.pair));
        end else if (pred_wr.pair) begin
          check_beat(pair_index, 0, 16, 31, 16);
        end else begin
          for (int i = 16; i < 32; i++) begin
            if (pred_wr.samples[i] != '0) begin
              fail($sformatf(
                   "4x4 write of cand %0d without a pair has sample %0d set", pred_wr.cand, i));
              break;
            end
          end
        end
        if (quad_writes == 0) quad_first = cycle;
        quad_last = cycle;
        quad_writes++;
      end else begin
        check_beat(index, int'(pred_wr.beat), 0, 31, 0);
      end
    end
    if (rst_n && pass_done_valid) begin
      last_progress = cycle;
      if (verbose) $display("%0d: pass done cand %0d", cycle, pass_done.cand);
      passes_done++;
    end
    if (rst_n && rmd_valid) begin
      last_progress = cycle;
      if (verbose) $display("%0d: shortlist %p", cycle, rmd.short_idx);
      rmd_seen++;
      rmd_last = rmd;
      rmd_all.push_back(rmd);
      if (rmd.level == Level4) quad_latency.push_back(int'(cycle - quad_accept[rmd.tile]));
    end
  end

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  task automatic send_pass(dy_pass_t value);
    pass_valid <= 1'b1;
    pass       <= value;
    do @(posedge clk); while (!pass_ready);
    if (accepts == 0) accept_first = cycle;
    accept_last = cycle;
    accepts++;
    if (value.kind == PassRmd && value.level == Level4 && value.last)
      quad_accept[value.tile] = cycle;
    if (verbose) begin
      $display(
          "%0d: pass tile %0d kind %0d level %0d plane %0d cand %0d mode %0d strip %0d last %0d",
          cycle, value.tile, value.kind, value.level, value.plane, value.cand, value.mode,
          value.strip, value.last);
    end
    passes_sent++;
    busy_expected += value.level == Level4 ? 1 : value.level == Level8 ? 2 : 8;
    if (serial) wait_idle(passes_sent);
  endtask

  // Valid drops here, not at the end of send_pass: Verilator 5.052 lets a
  // deassertion win over the next pass's assertion made in the same time step,
  // which would hide back-to-back passes from the design.
  task automatic wait_idle(int passes);
    pass_valid <= 1'b0;
    last_progress = cycle;
    while (passes_done < passes && cycle - last_progress < Watchdog) @(posedge clk);
    repeat (40) @(posedge clk);
    if (passes_done < passes)
      fail($sformatf("watchdog: %0d of %0d passes done", passes_done, passes));
  endtask

  function automatic void random_orig(dy_tile_t tile);
    int top;
    int base;
    top = (1 << BitDepth) - 1;
    for (int p = 0; p < 3; p++) begin
      base = $urandom_range(top);
      foreach (orig[tile][p][i]) begin
        orig[tile][p][i] = dy_model_lib::clip3(0, top, base + $urandom_range(64) - 32);
      end
    end
  endfunction

  // Raw reference samples, smooth now and then so the 32x32 bilinear filter
  // is taken
  function automatic void random_refs(output dy_model_refs_t refs);
    int top;
    int base;
    bit smooth;
    top    = (1 << BitDepth) - 1;
    base   = $urandom_range(top);
    smooth = $urandom_range(3) == 0;
    foreach (refs[i]) begin
      refs[i] = smooth ? dy_model_lib::clip3(0, top, base + i / 16) : $urandom_range(3) == 0 ?
          $urandom_range(top) : dy_model_lib::clip3(0, top, base + $urandom_range(40) - 20);
    end
  endfunction

  function automatic dy_ref_line_t to_line(dy_model_refs_t refs);
    dy_ref_line_t line;
    for (int i = 0; i < RefSpan; i++) begin
      line.left[i] = SampleWidth'(refs[i]);
      line.top[i]  = SampleWidth'(refs[ModelRefTop+i]);
    end
    line.corner = SampleWidth'(refs[ModelRefCorner]);
    return line;
  endfunction

  // One luma PU: model results and RMD passes, with the expected predictions
  // added to those already expected
  typedef struct {
    dy_tile_t       tile;
    int             n;
    int             x0;
    int             y0;
    dy_level_t      level;
    int             num;
    int             list[ModelMaxCand];
    int             mpm[3];
    longint         cost[ModelMaxCand];
    int             short_index[ModelMaxCand];
    dy_model_refs_t raw;
    dy_model_refs_t smoothed;
  } pu_plan_t;

  task automatic plan_pu(dy_tile_t tile, int n, int force_mode, output pu_plan_t plan,
                         ref dy_pass_t passes[$]);
    dy_model_blk_t pred;
    dy_model_blk_t resid;
    int            pruner      [2];
    bit            pruner_valid[2];
    int            strips;
    int            cand_step;
    dy_pass_t      value;
    expect_pred_t  entry;

    plan.tile  = tile;
    plan.n     = n;
    plan.level = dy_level_t'(dy_model_lib::log2_size(n) - 2);
    plan.x0    = n * $urandom_range(64 / n - 1);
    plan.y0    = n * $urandom_range(64 / n - 1);
    random_orig(tile);
    random_refs(plan.raw);
    dy_model_lib::smooth_refs(n, BitDepth, plan.raw, plan.smoothed);
    dy_model_lib::derive_mpm($urandom_range(34), $urandom_range(34), plan.mpm);
    pruner       = '{force_mode, $urandom_range(34)};
    pruner_valid = '{1, $urandom_range(1)};
    dy_model_lib::cand_list(plan.mpm, pruner, pruner_valid, plan.list, plan.num);

    ref_set[tile][plan.level].raw      = to_line(plan.raw);
    ref_set[tile][plan.level].filtered = to_line(plan.smoothed);
    ref_set[tile][plan.level].cand.num = 3'(plan.num);
    for (int i = 0; i < MaxCand; i++) begin
      ref_set[tile][plan.level].cand.list[i] = dy_mode_t'(plan.list[i]);
    end
    for (int i = 0; i < 3; i++) ref_set[tile][plan.level].cand.mpm[i] = dy_mode_t'(plan.mpm[i]);

    // Model results
    for (int c = 0; c < plan.num; c++) begin
      dy_model_lib::predict(n, plan.list[c], 1'b1, BitDepth, dy_model_lib::filter_flag(
                            n, plan.list[c]) ? plan.smoothed : plan.raw, pred);
      for (int i = 0; i < ModelMaxBlk; i++) resid[i] = 0;
      for (int y = 0; y < n; y++) begin
        for (int x = 0; x < n; x++) begin
          resid[y*n+x] = orig[tile][0][(plan.y0+y)*64+plan.x0+x] - pred[y*n+x];
        end
      end
      plan.cost[c] = dy_model_lib::satd_cost(
          dy_model_lib::satd(
              n, resid
          ),
          int'(ctu_ctx[tile].lambda_satd),
          dy_model_lib::mode_bits(
              plan.list[c], plan.mpm, weights)
      );
      if (n <= 8) begin
        entry.tile  = tile;
        entry.kind  = PassRmd;
        entry.plane = PlaneY;
        entry.cand  = c;
        entry.n     = n;
        entry.pred  = pred;
        foreach (entry.seen[i]) entry.seen[i] = 0;
        expected.push_back(entry);
      end
    end
    for (int c = plan.num; c < ModelMaxCand; c++) plan.cost[c] = 0;
    dy_model_lib::shortlist(plan.cost, plan.num, NumRdo, plan.short_index);

    // RMD passes
    strips    = n == 32 ? 4 : 1;
    cand_step = n == 4 ? 2 : 1;
    for (int c = 0; c < plan.num; c += cand_step) begin
      for (int s = 0; s < strips; s++) begin
        value       = '0;
        value.tile  = tile;
        value.kind  = PassRmd;
        value.level = plan.level;
        value.x4    = dy_pos_t'(plan.x0 / 4);
        value.y4    = dy_pos_t'(plan.y0 / 4);
        value.plane = PlaneY;
        value.cand  = dy_cand_idx_t'(c);
        value.mode  = dy_mode_t'(plan.list[c]);
        value.strip = 2'(s);
        value.last  = c + cand_step >= plan.num && s == strips - 1;
        value.epoch = dy_epoch_t'($urandom_range(3));
        passes.push_back(value);
      end
    end
  endtask

  // Shortlist answer of one PU against the model
  function automatic void check_shortlist(pu_plan_t plan, dy_rmd_rsp_t answer);
    int n;
    n = plan.n;
    for (int r = 0; r < NumRdo && r < plan.num; r++) begin
      if (int'(answer.short_idx[r]) != plan.short_index[r]
          || int'(answer.short_mode[r]) != plan.list[plan.short_index[r]]) begin
        fail($sformatf(
             "%0dx%0d PU: shortlist entry %0d is index %0d mode %0d, expected index %0d mode %0d (costs %p)",
             n,
             n,
             r,
             answer.short_idx[r],
             answer.short_mode[r],
             plan.short_index[r],
             plan.list[plan.short_index[r]],
             plan.cost
             ));
      end
    end
    for (int i = 0; i < 3; i++) begin
      if (int'(answer.mpm[i]) != plan.mpm[i]) fail("shortlist answer carries the wrong MPMs");
    end
    if (answer.tile != plan.tile || answer.level != plan.level
        || answer.x4 != dy_pos_t'(plan.x0 / 4) || answer.y4 != dy_pos_t'(plan.y0 / 4)) begin
      fail("shortlist answer carries the wrong PU tags");
    end
  endfunction

  // One luma PU: RMD passes, then RDO passes of the shortlist for 16x16 and
  // 32x32, checked against the model
  task automatic run_pu(dy_tile_t tile, int n, int force_mode);
    pu_plan_t      plan;
    dy_pass_t      passes    [$];
    dy_model_blk_t block;
    int            strips;
    int            start_rmd;
    dy_pass_t      value;
    expect_pred_t  entry;

    expected.delete();
    plan_pu(tile, n, force_mode, plan, passes);
    start_rmd = rmd_seen;
    foreach (passes[i]) send_pass(passes[i]);
    wait_idle(passes_sent);

    if (rmd_seen != start_rmd + 1) begin
      fail($sformatf("%0dx%0d PU: %0d shortlist answers, expected one", n, n, rmd_seen - start_rmd
           ));
    end else begin
      check_shortlist(plan, rmd_last);
    end
    check_all_seen();

    // RDO prediction passes of the shortlist
    strips = n == 32 ? 4 : 1;
    if (n >= 16) begin
      expected.delete();
      for (int r = 0; r < NumRdo && r < plan.num; r++) begin
        dy_model_lib::predict(n, plan.list[plan.short_index[r]], 1'b1, BitDepth,
                              dy_model_lib::filter_flag(n, plan.list[plan.short_index[r]]
                              ) ? plan.smoothed : plan.raw, block);
        entry.tile  = tile;
        entry.kind  = PassRdo;
        entry.plane = PlaneY;
        entry.cand  = r;
        entry.n     = n;
        entry.pred  = block;
        foreach (entry.seen[i]) entry.seen[i] = 0;
        expected.push_back(entry);
        for (int s = 0; s < strips; s++) begin
          value       = '0;
          value.tile  = tile;
          value.kind  = PassRdo;
          value.level = plan.level;
          value.x4    = dy_pos_t'(plan.x0 / 4);
          value.y4    = dy_pos_t'(plan.y0 / 4);
          value.plane = PlaneY;
          value.cand  = dy_cand_idx_t'(r);
          value.mode  = dy_mode_t'(plan.list[plan.short_index[r]]);
          value.strip = 2'(s);
          send_pass(value);
        end
      end
      wait_idle(passes_sent);
      check_all_seen();
    end
  endtask

  // One 4x4 PU in every tile, all RMD passes back to back. With the MD store
  // always ready, the predictor must take a pass and send its one write in
  // every cycle of the stream, and each shortlist must follow the accept of
  // its last pass by one reference read cycle, one build cycle and ten
  // pipeline cycles.
  task automatic quad_stream();
    pu_plan_t plans     [NumTiles];
    dy_pass_t passes    [       $];
    int       start_rmd;
    for (int round = 0; round < 64; round++) begin
      expected.delete();
      passes.delete();
      rmd_all.delete();
      for (int t = 0; t < NumTiles; t++) begin
        plan_pu(dy_tile_t'(t), 4, $urandom_range(34), plans[t], passes);
      end
      start_rmd   = rmd_seen;
      accepts     = 0;
      quad_writes = 0;
      quad_latency.delete();
      foreach (passes[i]) send_pass(passes[i]);
      wait_idle(passes_sent);

      if (rmd_seen != start_rmd + NumTiles) begin
        fail($sformatf(
             "4x4 stream: %0d shortlist answers, expected %0d", rmd_seen - start_rmd, NumTiles));
      end else begin
        for (int t = 0; t < NumTiles; t++) check_shortlist(plans[t], rmd_all[t]);
      end
      check_all_seen();
      foreach (quad_latency[i]) begin
        if (quad_latency[i] != QuadShortlistCycles) begin
          fail($sformatf(
               "4x4 shortlist %0d cycles after its last pass, expected %0d",
               quad_latency[i],
               QuadShortlistCycles
               ));
          break;
        end
      end
      if (accept_last - accept_first + 1 != longint'(passes.size())
          || quad_writes != passes.size()
          || quad_last - quad_first + 1 != longint'(passes.size())) begin
        fail($sformatf(
             "4x4 stream of %0d passes: accepted over %0d cycles, %0d writes over %0d cycles",
             passes.size(),
             accept_last - accept_first + 1,
             quad_writes,
             quad_last - quad_first + 1
             ));
      end
    end
  endtask

  // One PU of each size, each in its own tile because a tile holds one
  // original and one set of expected writes, with all RMD passes back to
  // back. With the MD store always ready the predictor must be busy in every
  // cycle from the first beat of the stream to the last.
  task automatic mixed_stream();
    pu_plan_t plans     [NumTiles];
    int       level_of  [NumTiles];
    dy_pass_t passes    [       $];
    longint   beats;
    int       start_rmd;
    int       found;
    for (int round = 0; round < 32; round++) begin
      expected.delete();
      passes.delete();
      rmd_all.delete();
      level_of = '{0, 1, 2, 3};
      level_of.shuffle();
      for (int t = 0; t < NumTiles; t++) begin
        plan_pu(dy_tile_t'(t), 4 << level_of[t], $urandom_range(34), plans[t], passes);
      end
      beats = 0;
      foreach (passes[i])
      beats += passes[i].level == Level4 ? 1 : passes[i].level == Level8 ? 2 : 8;
      start_rmd  = rmd_seen;
      busy_first = -1;
      foreach (passes[i]) send_pass(passes[i]);
      wait_idle(passes_sent);

      if (rmd_seen != start_rmd + NumTiles) begin
        fail($sformatf(
             "mixed stream: %0d shortlist answers, expected %0d", rmd_seen - start_rmd, NumTiles));
      end
      for (int t = 0; t < NumTiles; t++) begin
        if (plans[t].num != MaxCand) begin
          fail($sformatf("model list of %0d entries, expected %0d", plans[t].num, MaxCand));
        end
        found = 0;
        foreach (rmd_all[i]) begin
          if (rmd_all[i].tile == dy_tile_t'(t)) begin
            check_shortlist(plans[t], rmd_all[i]);
            found++;
          end
        end
        if (found != 1) fail($sformatf("tile %0d: %0d shortlists, expected one", t, found));
      end
      check_all_seen();
      if (busy_last - busy_first + 1 != beats) begin
        fail($sformatf(
             "mixed stream of %0d beats: predictor busy from cycle %0d to %0d",
             beats,
             busy_first,
             busy_last
             ));
      end
    end
  endtask

  // One chroma block of each plane with the given mode
  task automatic run_chroma(dy_tile_t tile, int n, int mode);
    dy_model_refs_t raw;
    dy_model_blk_t  block;
    expect_pred_t   entry;
    dy_pass_t       value;
    int             x0;
    int             y0;
    dy_level_t      level;
    level = dy_level_t'(dy_model_lib::log2_size(n) - 2);
    x0    = n * $urandom_range(32 / n - 1);
    y0    = n * $urandom_range(32 / n - 1);
    expected.delete();
    for (int p = 1; p < 3; p++) begin
      random_refs(raw);
      ref_set[tile][p==1?SlotCb : SlotCr].raw      = to_line(raw);
      ref_set[tile][p==1?SlotCb : SlotCr].filtered = to_line(raw);
      dy_model_lib::predict(n, mode, 1'b0, BitDepth, raw, block);
      entry.tile  = tile;
      entry.kind  = PassChroma;
      entry.plane = dy_plane_e'(p);
      entry.cand  = 1;
      entry.n     = n;
      entry.pred  = block;
      foreach (entry.seen[i]) entry.seen[i] = 0;
      expected.push_back(entry);
      value       = '0;
      value.tile  = tile;
      value.kind  = PassChroma;
      value.level = level;
      value.x4    = dy_pos_t'(x0 / 4);
      value.y4    = dy_pos_t'(y0 / 4);
      value.plane = dy_plane_e'(p);
      value.cand  = 3'd1;
      value.mode  = dy_mode_t'(mode);
      send_pass(value);
    end
    wait_idle(passes_sent);
    check_all_seen();
  endtask

  function automatic void check_all_seen();
    int beats;
    foreach (expected[i]) begin
      beats = (expected[i].n * expected[i].n + 31) / 32;
      for (int b = 0; b < beats; b++) begin
        if (!expected[i].seen[b]) begin
          fail($sformatf(
               "%0dx%0d kind %0d plane %0d cand %0d: prediction beat %0d never written",
               expected[i].n,
               expected[i].n,
               expected[i].kind,
               expected[i].plane,
               expected[i].cand,
               b
               ));
          break;
        end
      end
    end
  endfunction

  // ===========================================================================
  // Tests
  // ===========================================================================

  initial begin
    string test;
    int    seed;
    int    sizes[4] = '{4, 8, 16, 32};
    if (!$value$plusargs("TEST=%s", test)) test = "modes";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    verbose = $test$plusargs("VERBOSE");
    serial = test == "serial" || test == "stall";
    errors = 0;
    cycle = 0;
    passes_sent = 0;
    passes_done = 0;
    rmd_seen = 0;
    beats_checked = 0;
    busy_expected = 0;
    busy_cycles = 0;
    accepts = 0;
    quad_writes = 0;
    md_ready_percent = test == "stall" ? 40 : 100;
    rst_n = 1'b1;
    pass_valid = 1'b0;
    pass = '0;
    weights = '{
        zero: 12'd16,
        nonzero: 12'd24,
        last: 12'd16,
        mag1: 12'd16,
        mag2: 12'd40,
        mag3: 12'd72,
        mag4: 12'd160,
        mpm0: 12'd16,
        mpm12: 12'd40,
        rem: 12'd88,
        split: 12'd16,
        part: 12'd24,
        chroma_dm: 12'd8,
        chroma_other: 12'd40
    };
    for (int t = 0; t < NumTiles; t++) begin
      ctu_ctx[t]             = '0;
      ctu_ctx[t].valid       = 1'b1;
      ctu_ctx[t].qp          = 7'sd30;
      ctu_ctx[t].lambda_satd = dy_lambda_satd_t'($urandom_range(5000, 200) << (BitDepth - 8));
      ctu_ctx[t].lambda      = dy_lambda_t'($urandom_range(200000, 2000));
    end
    #1 rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (4) @(posedge clk);

    // Every mode at every PU size, then chroma at every block size
    case (test)
      "quad_stream": quad_stream();
      "mixed_stream": mixed_stream();
      "modes", "stall", "serial": begin
        foreach (sizes[s]) begin
          for (int mode = 0; mode < 35; mode++)
          run_pu(dy_tile_t'($urandom_range(3)), sizes[s], mode);
        end
        for (int n = 4; n <= 16; n *= 2) begin
          for (int mode = 0; mode < 35; mode += (test == "stall" ? 5 : 1)) begin
            run_chroma(dy_tile_t'($urandom_range(3)), n, mode);
          end
        end
      end
      default: fail({"unknown test ", test});
    endcase

    $display("%0d passes, %0d shortlists, %0d prediction beats checked", passes_done, rmd_seen,
             beats_checked);
    if (beats_checked == 0 || rmd_seen == 0) fail("nothing was checked");
    if (busy_cycles != busy_expected) begin
      fail($sformatf("predictor busy for %0d cycles, expected %0d beats", busy_cycles, busy_expected
           ));
    end
    $display("TEST %s %s: %0d errors", test, errors == 0 ? "PASSED" : "FAILED", errors);
    if (errors != 0) $fatal(1, "test %s failed", test);
    $finish;
  end

endmodule
