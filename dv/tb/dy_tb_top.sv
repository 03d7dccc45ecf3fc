// =============================================================================
// dy_tb_top.sv : top-level testbench harness
// =============================================================================

module dy_tb_top;

  import dy_pkg::*;
  import dy_tb_pkg::*;

  localparam int unsigned ClockHalfPeriod = 5;

  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #(ClockHalfPeriod) clk = ~clk;

  // ===========================================================================
  // Interfaces
  // ===========================================================================

  dy_tb_ctrl_if ctrl (.clk(clk));
  dy_tb_apb_if apb (
      .clk  (clk),
      .rst_n(rst_n)
  );
  dy_tb_axi_if axi (
      .clk  (clk),
      .rst_n(rst_n)
  );
  dy_tb_axis_if syn (
      .clk  (clk),
      .rst_n(rst_n)
  );
  dy_tb_axis_if rec (
      .clk  (clk),
      .rst_n(rst_n)
  );

  dy_tb_axis_src_if syn_src (.clk(clk));
  dy_tb_axis_src_if rec_src (.clk(clk));

  // The reset pin starts high and falls at 1 ps, so the asynchronous reset
  // of every flop sees an edge even when the simulator starts from random
  // state
  logic power_up = 1'b1;

  initial #1 power_up = 1'b0;

  // Assertions stay off until reset has been held for four clock edges. From
  // a random initial state, flops behind the internal reset synchronizer are
  // cleared only at the first clock edge, and checks sampled at that edge
  // would see the random values.
  initial begin
    $assertoff;
    repeat (4) @(posedge clk);
    $asserton;
  end

  assign rst_n = ctrl.rst_n || power_up;

  // ===========================================================================
  // Bus structs
  // ===========================================================================

  dy_apb_req_t  apb_req;
  dy_apb_rsp_t  apb_rsp;
  dy_axi_req_t  axi_req;
  dy_axi_rsp_t  axi_rsp;
  dy_axis_req_t syn_req;
  dy_axis_rsp_t syn_rsp;
  dy_axis_req_t rec_req;
  dy_axis_rsp_t rec_rsp;

  // A crossing burst is driven here instead of the design's in the checker
  // self-test, to show that the 4 KB assertion fires
  logic         selftest = 1'b0;
  logic         selftest_active = 1'b0;
  dy_axi_ar_t   selftest_ar;

  always_comb begin
    apb_req         = '0;
    apb_req.paddr   = apb.paddr;
    apb_req.psel    = apb.psel;
    apb_req.penable = apb.penable;
    apb_req.pwrite  = apb.pwrite;
    apb_req.pwdata  = apb.pwdata;
    apb_req.pstrb   = 4'hF;
  end

  assign apb.pready  = replay || selftest_active ? 1'b0 : apb_rsp.pready;
  assign apb.prdata  = apb_rsp.prdata;
  assign apb.pslverr = apb_rsp.pslverr;

  assign axi.ar_id    = selftest ? selftest_ar.id : axi_req.ar.id;
  assign axi.ar_addr  = selftest ? selftest_ar.addr : axi_req.ar.addr;
  assign axi.ar_len   = selftest ? selftest_ar.len : axi_req.ar.len;
  assign axi.ar_size  = selftest ? selftest_ar.size : axi_req.ar.size;
  assign axi.ar_burst = selftest ? selftest_ar.burst : axi_req.ar.burst;
  assign axi.ar_lock  = selftest_active ? '0 : axi_req.ar.lock;
  assign axi.ar_cache = selftest_active ? '0 : axi_req.ar.cache;
  assign axi.ar_prot  = selftest_active ? '0 : axi_req.ar.prot;
  assign axi.ar_qos   = selftest_active ? '0 : axi_req.ar.qos;
  assign axi.ar_valid = selftest_active ? selftest : axi_req.ar_valid && !replay;
  assign axi.r_ready  = replay || selftest_active ? rst_n : axi_req.r_ready;

  always_comb begin
    axi_rsp          = '0;
    axi_rsp.ar_ready = axi.ar_ready && !selftest;
    axi_rsp.r.id     = axi.r_id;
    axi_rsp.r.data   = axi.r_data;
    axi_rsp.r.resp   = axi.r_resp;
    axi_rsp.r.last   = axi.r_last;
    axi_rsp.r_valid  = axi.r_valid;
  end

  // The self-test replays the model's beats in place of the design's
  logic replay = 1'b0;

  assign syn.tdata      = replay ? syn_src.tdata : syn_req.tdata;
  assign syn.tlast      = replay ? syn_src.tlast : syn_req.tlast;
  assign syn.tdest      = replay ? syn_src.tdest : syn_req.tdest;
  assign syn.tuser      = replay ? syn_src.tuser : syn_req.tuser[0];
  assign syn.tvalid     = replay ? syn_src.tvalid : syn_req.tvalid;
  assign syn_rsp.tready = syn.tready && !replay;
  assign syn_src.tready = syn.tready;

  assign rec.tdata      = replay ? rec_src.tdata : rec_req.tdata;
  assign rec.tlast      = replay ? rec_src.tlast : rec_req.tlast;
  assign rec.tdest      = replay ? rec_src.tdest : rec_req.tdest;
  assign rec.tuser      = replay ? rec_src.tuser : rec_req.tuser[0];
  assign rec.tvalid     = replay ? rec_src.tvalid : rec_req.tvalid;
  assign rec_rsp.tready = rec.tready && !replay;
  assign rec_src.tready = rec.tready;

  // ===========================================================================
  // Design
  // ===========================================================================

`ifdef DY_VARIANT_10B
  dy_imd_10b u_dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .apb_req_i  (apb_req),
      .apb_rsp_o  (apb_rsp),
      .axi_req_o  (axi_req),
      .axi_rsp_i  (axi_rsp),
      .syn_req_o  (syn_req),
      .syn_rsp_i  (syn_rsp),
      .rec_req_o  (rec_req),
      .rec_rsp_i  (rec_rsp),
      .irq_done_o (ctrl.irq_done),
      .irq_error_o(ctrl.irq_error)
  );
`else
  dy_imd_8b u_dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .apb_req_i  (apb_req),
      .apb_rsp_o  (apb_rsp),
      .axi_req_o  (axi_req),
      .axi_rsp_i  (axi_rsp),
      .syn_req_o  (syn_req),
      .syn_rsp_i  (syn_rsp),
      .rec_req_o  (rec_req),
      .rec_rsp_i  (rec_rsp),
      .irq_done_o (ctrl.irq_done),
      .irq_error_o(ctrl.irq_error)
  );
`endif

  // ===========================================================================
  // Quadtree monitor
  // ===========================================================================

  bind dy_imd_top dy_tb_qt_mon #(
      .NumCand(Cfg.NumRdoCand)
  ) u_qt_mon (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .start_i         (start),
      .job_done_i      (job_done),
      .ctu_start_i     (ctu_start),
      .ctu_release_i   (ctu_release),
      .open_fire_i     (open_valid && open_ready),
      .open_i          (open),
      .open_done_i     (open_done),
      .commit_fire_i   (commit_valid && commit_ready),
      .commit_i        (commit),
      .pass_fire_i     (pass_valid && pass_ready),
      .pass_i          (pass),
      .rmd_valid_i     (rmd_valid),
      .rmd_i           (rmd),
      .rdo_req_fire_i  (rdo_req_valid & rdo_req_ready),
      .rdo_req_i       (rdo_req),
      .rdo_rsp_valid_i (rdo_rsp_valid),
      .rdo_rsp_i       (rdo_rsp),
      .region_release_i(orig_region_release),
      .pred_busy_i     (pred_busy),
      .pred_issue_i    (u_pred.issue),
      .pred_first_i    (u_pred.ctx_pop),
      .pred_last_i     (u_pred.beat.last),
      .lane_read_i     (rdo_orig_req_valid)
  );

  // ===========================================================================
  // Test
  // ===========================================================================

  initial begin
    dy_tb_env        env;
    string           test;
    int unsigned     seed;
    longint unsigned limit;

    selftest    = 1'b0;
    selftest_ar = '0;
    replay      = 1'b0;
    if (!$value$plusargs("TEST=%s", test)) test = "smoke";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    selftest_active = test == "axi_selftest";
    void'($urandom(seed));
    $display("test %s, seed %0d, BitDepth %0d", test, seed, TbCfg.BitDepth);

    env = new(ctrl, apb, axi, syn, rec, test);
    if (test == "axi_selftest") begin
      run_selftest(env);
    end else if (test == "rdcost_model") begin
      void'(env.settings.select(env.bit_depth));
      env.run_rdcost(1'b0);
    end else if (test.len() >= 6 && test.substr(0, 5) == "replay") begin
      replay = 1'b1;
      env.settings.name = "smoke";
      if (test.len() > 7 && test != "replay_corrupt")
        env.settings.name = test.substr(7, test.len() - 1);
      env.run_replay(syn_src, rec_src, test == "replay_corrupt");
      env.settings.name = test;
    end else begin
      env.run();
    end
    env.report();
    if (env.total_errors() != 0) $fatal(1, "test %s failed", test);
    $finish;
  end

  // Crossing burst at 0xFF0 with two beats, on an otherwise idle design.
  // Only the 4 KB assertion may fire.
  task automatic run_selftest(dy_tb_env env);
    bit [AddrWidth-1:0] addr;
    addr = 40'h00_1234_5FF0;
    for (int b = 0; b < 32; b++) env.axi.write_byte(addr + b, 8'(b));
    env.axi.expected_id = '0;
    fork
      env.axi.run();
    join_none
    ctrl.cb.rst_n <= 1'b0;
    repeat (3) @(ctrl.cb);
    ctrl.cb.rst_n <= 1'b1;
    repeat (3) @(ctrl.cb);
    selftest_ar <= '{id: '0, addr: addr, len: 8'd1, size: 3'd4, burst: AxiBurstIncr,
                     default: '0};
    selftest    <= 1'b1;
    do @(ctrl.cb); while (env.axi.bursts == 0);
    selftest <= 1'b0;
    repeat (200) @(ctrl.cb);
  endtask

  // Cycle limit over the whole run
  initial begin
    longint unsigned limit;
    if (!$value$plusargs("MAX_CYCLES=%d", limit)) limit = 5_000_000;
    repeat (limit) @(posedge clk);
    $display("TEST FAILED: cycle limit of %0d reached", limit);
    $fatal(1, "cycle limit");
  end

endmodule
