// =============================================================================
// dy_tb_env.svh : test settings, environment and job sequence
// =============================================================================

// Settings of one test, chosen by name and then randomized once
class dy_tb_settings;

  string name;
  string source = "testsrc2";  // case file stem or synthetic kind
  bit synthetic;
  int unsigned width = 200;
  int unsigned height = 72;
  int unsigned tile_cols = 1;
  int pic_qp = -100;  // random in 22..37 when left here
  string qpmap = "off";
  string thresholds = "off";  // off, fire, share, never, random
  bit cross_4k;
  bit jitter_weights;
  int unsigned latency = 150;
  int unsigned gap_percent = 10;
  int unsigned syn_ready = 100;
  int unsigned rec_ready = 100;
  int unsigned stall_cycles;  // both streams held off once
  int unsigned stall_max;  // both streams held off repeatedly, 1/4 to all of it
  string reach;  // case the test must be shown to reach
  int unsigned stripe_modes[2];  // first and last mode of a stripes picture
  int unsigned error_beats;  // beats answered with SLVERR or DECERR
  int unsigned reset_midway;  // resets under traffic before the last job
  bit expect_reject;
  bit regs_test;
  bit dirty_high_bits;
  int unsigned watchdog = 40000;
  int unsigned max_cycles_per_ctu;  // throughput target, zero for none
  bit counters_test;
  int unsigned min_pred_busy;  // predictor busy target in percent

  // 4x4 chain tests
  string mix;  // recipe of a picture composed block by block
  int unsigned reset_after = 1500;  // earliest reset under traffic, cycles after START
  int unsigned reset_spread = 6000;

  function new(string name);
    this.name = name;
  endfunction

  // ===========================================================================
  // Test list
  // ===========================================================================

  function bit select(int unsigned bit_depth);
    case (name)
      "smoke": begin
      end
      "partial": begin
        source = "mandelbrot";
        width  = 72;
        height = 136;
      end
      "noise_qp": begin
        source = "noise";
        width = 136;
        height = 72;
        jitter_weights = 1;
      end
      "qpmap": begin
        source = "noise";
        width  = 136;
        height = 72;
        qpmap  = "random";
      end
      "backpressure": begin
        syn_ready   = 75;
        rec_ready   = 75;
        gap_percent = 30;
      end
      "tiles2": begin
        source = "smptehdbars";
        width = 1032;
        height = 40;
        tile_cols = 2;
        syn_ready = 75;
        rec_ready = 75;
      end
      "tiles4": begin
        source = "smptehdbars";
        width = 1032;
        height = 40;
        tile_cols = 4;
        syn_ready = 75;
        rec_ready = 75;
      end
      "saturated": begin
        if (bit_depth > 8) begin
          source = "saturated";
          width  = 64;
          height = 64;
        end else begin
          source = "saturated";
          synthetic = 1;
          width = 64;
          height = 64;
        end
        dirty_high_bits = bit_depth > 8;
      end
      "regs": begin
        regs_test = 1;
        width = 200;
        height = 72;
      end
      "descriptor_errors": begin
      end
      "idle_registers": begin
      end
      "stale_beats": begin
        syn_ready = 75;
        rec_ready = 75;
      end
      "back_to_back": begin
        watchdog = 60000;
      end
      "axi_errors": begin
        error_beats = 6;
      end
      "reset_midway": begin
        reset_midway = 1;
        syn_ready = 75;
        rec_ready = 75;
      end
      "reset_twice": begin
        source = "noise";
        width = 136;
        height = 72;
        reset_midway = 2;
        gap_percent = 40;
      end
      "qpmap_reset": begin
        reset_midway = 1;
        qpmap = "alternate";
        syn_ready = 75;
        rec_ready = 75;
      end

      // Design-review findings
      "dr01_w104": begin
        source = "edges";
        width  = 104;
        height = 56;
      end
      "dr01_w104_th": begin
        source = "edges";
        width = 104;
        height = 56;
        thresholds = "random";
      end
      "dr01_h112": begin
        source = "edges";
        width  = 72;
        height = 112;
      end
      "dr01_h112_th": begin
        source = "edges";
        width = 72;
        height = 112;
        thresholds = "random";
      end
      "dr01_w1064": begin
        source = "ramp";
        synthetic = 1;
        width = 1064;
        height = 72;
        tile_cols = 4;
        thresholds = "fire";
      end
      "dr04_cross4k": begin
        cross_4k = 1;
      end
      "dr05_reject": begin
        source = "flat";
        synthetic = 1;
        width = 960;
        height = 64;
        tile_cols = 4;
        expect_reject = 1;
      end
      "dr05_accept": begin
        source = "flat";
        synthetic = 1;
        width = 1024;
        height = 8;
        tile_cols = 4;
      end
      "dr12_lead": begin
        source = "blocks";
        synthetic = 1;
        width = 1032;
        height = 136;
        tile_cols = 4;
        syn_ready = 60;
        rec_ready = 60;
      end
      "dr14_128": begin
        source = "ramp";
        synthetic = 1;
        width = 128;
        height = 128;
      end
      "dr14_1000": begin
        source = "ramp";
        synthetic = 1;
        width = 1000;
        height = 8;
        tile_cols = 4;
      end
      "dr06_load": begin
        source = "blocks";
        synthetic = 1;
        width = 1032;
        height = 40;
        tile_cols = 4;
        pic_qp = 22;
      end
      "dr07_fire": begin
        source = "patches";
        synthetic = 1;
        width = 1024;
        height = 128;
        tile_cols = 4;
        pic_qp = 27;
        thresholds = "share";
        reach = "fire";
      end
      "dr08_flat_stall": begin
        source = "sparse";
        synthetic = 1;
        width = 256;
        height = 128;
        syn_ready = 60;
        rec_ready = 40;
        stall_max = 4000;
        reach = "parents";
      end
      "dr09_qpy": begin
        source = "blocks";
        synthetic = 1;
        width = 200;
        height = 72;
        qpmap = "alternate";
        pic_qp = 30;
      end
      "dr09_extremes": begin
        source = "blocks";
        synthetic = 1;
        width = 200;
        height = 72;
        qpmap = "extremes";
      end

      // 4x4 chain timing
      "chain_nxn", "chain_fire", "chain_reset", "chain_random":
      dy_tb_chain::select(this, bit_depth);

      // Corner cases of the requirements
      "nxn_bottom_left": begin
        source = "fine";
        synthetic = 1;
        width = 1024;
        height = 64;
        tile_cols = 4;
        pic_qp = 12;
        reach = "nxn";
      end
      "edge_modes": begin
        source = "diagonal";
        synthetic = 1;
        width = 1032;
        height = 128;
        tile_cols = 4;
        pic_qp = 22;
        reach = "edge_modes";
      end
      "chroma_overlap": begin
        source = "chroma";
        synthetic = 1;
        width = 256;
        height = 128;
        pic_qp = 22;
      end

      // Every angular mode at 16x16 and 32x32, from stripes along each mode
      "modes_vertical": begin
        source = "modes_vertical";
        width = 64;
        height = 1088;
        pic_qp = 27;
        reach = "stripes";
        stripe_modes = '{18, 34};
      end
      "modes_horizontal": begin
        source = "modes_horizontal";
        width = 64;
        height = 512;
        pic_qp = 32;
        reach = "stripes";
        stripe_modes = '{10, 17};
      end
      "modes_positive": begin
        source = "modes_positive";
        width = 128;
        height = 512;
        pic_qp = 7;
        reach = "stripes";
        stripe_modes = '{2, 9};
      end

      // Coverage
      "cov_qp_sweep": begin
        source = "blocks";
        synthetic = 1;
        width = 4096;
        height = 8;
        tile_cols = 4;
        qpmap = "sweep";
      end
      "cov_counters": begin
        source = "noise";
        width = 136;
        height = 72;
        counters_test = 1;
      end
      "cov_angles": begin
        source = "angles";
        synthetic = 1;
        width = 512;
        height = 128;
        tile_cols = 2;
        qpmap = "random";
      end

      // Long list
      "perf_4k_off", "perf_4k_never", "perf_4k_two_rows": begin
        throughput_conditions(name == "perf_4k_two_rows" ? 128 : 256);
        if (name == "perf_4k_never") thresholds = "never";
      end
      "rdcost", "rdcost_model": begin
      end
      "flat_blocks": begin
        source = "flatmix";
        width  = 168;
        height = 72;
      end
      "saturated_full": begin
        source = "saturated_full";
        width = 72;
        height = 40;
        dirty_high_bits = bit_depth > 8;
      end
      "saturated_alternate": begin
        source = "saturated_alternate";
        width  = 136;
        height = 72;
      end
      "random": begin
        randomize_all(bit_depth);
      end
      default: return 0;
    endcase
    if (pic_qp == -100) pic_qp = $urandom_range(37, 22);
    if (max_cycles_per_ctu != 0) min_pred_busy = 85;
    return 1;
  endfunction

  // Conditions of the throughput targets: a 3840-wide picture in four
  // tiles, 150-cycle read latency and 25 % TREADY low on both streams
  function void throughput_conditions(int unsigned picture_height);
    source             = "ramp";
    synthetic          = 1;
    width              = 3840;
    height             = picture_height;
    tile_cols          = 4;
    latency            = 150;
    syn_ready          = 75;
    rec_ready          = 75;
    watchdog           = 100000;
    max_cycles_per_ctu = 4600;
  endfunction

  function void randomize_all(int unsigned bit_depth);
    string stems[5] = '{"testsrc2", "mandelbrot", "noise", "flat", "edges"};
    int unsigned sizes[5][2] = '{'{200, 72}, '{72, 136}, '{136, 72}, '{128, 64}, '{104, 56}};
    int pick;
    pick           = $urandom_range(4);
    source         = stems[pick];
    width          = sizes[pick][0];
    height         = sizes[pick][1];
    qpmap          = $urandom_range(1) ? "random" : "off";
    thresholds     = $urandom_range(1) ? "random" : "off";
    syn_ready      = $urandom_range(100, 40);
    rec_ready      = $urandom_range(100, 40);
    gap_percent    = $urandom_range(40);
    jitter_weights = 1;
  endfunction

endclass

// =============================================================================
// Environment
// =============================================================================

class dy_tb_env;

  virtual dy_tb_ctrl_if ctrl;
  dy_tb_settings        settings;
  dy_tb_apb_agent       apb;
  dy_tb_axi_slave       axi;
  dy_tb_axis_sink       syn;
  dy_tb_axis_sink       rec;
  dy_tb_scoreboard      scoreboard;
  dy_tb_picture         picture;
  dy_tb_job             job;
  dy_model              model;
  dy_tb_cov             cov;
  dy_model_picture      model_picture;
  dy_model_job          model_job;
  string                cases_dir;
  int unsigned          bit_depth;
  int unsigned          errors;
  longint unsigned      cycle;
  longint unsigned      job_cycles;
  bit                   job_done;
  int unsigned          ctus;
  dy_tb_reach           reach;
  bit                   model_only;
  bit                   stale_before_start;
  bit                   stale_in_job;
  int unsigned          stale_in_job_sent;

  // Throughput window, from the first CTU row out to the last row's start,
  // or by CTUs in a job of fewer than three rows
  bit                   perf_stop;
  int unsigned          perf_points;
  longint unsigned      perf_cycle         [2];
  longint unsigned      perf_job_cycles    [2];
  longint unsigned      perf_pred_busy     [2];
  int unsigned          perf_ctus          [2];
  bit                   perf_valid         [2];
  string                perf_lines         [$];

  function new(virtual dy_tb_ctrl_if ctrl, virtual dy_tb_apb_if apb_vif,
               virtual dy_tb_axi_if axi_vif, virtual dy_tb_axis_if syn_vif,
               virtual dy_tb_axis_if rec_vif, string test);
    this.ctrl = ctrl;
    bit_depth = TbCfg.BitDepth;
    settings  = new(test);
    apb       = new(apb_vif);
    axi       = new(axi_vif);
    syn       = new(syn_vif, StreamSyntax, null);
    rec       = new(rec_vif, StreamRecon, null);
    model     = new(TbCfg);
    cov       = new;
    if (!$value$plusargs("CASES=%s", cases_dir)) cases_dir = "dv/tests/cases";

    // A run with +MODEL_ONLY stops after the reach counts, to tune a test's
    // content, and never reports PASSED
    model_only = $test$plusargs("MODEL_ONLY");
  endfunction

  function void error(string text);
    $display("ERROR: %s", $sformatf("%s", text));
    errors++;
  endfunction

  // ===========================================================================
  // Job preparation
  // ===========================================================================

  function bit make_picture();
    string path;
    picture = new(settings.width, settings.height, bit_depth);
    if (settings.mix != "") return dy_tb_chain::compose(picture, settings.mix, cases_dir, $urandom);
    if (settings.synthetic) begin
      picture.synthesize(settings.source, $urandom);
      return 1;
    end
    path = $sformatf(
        "%s/%s_%0dx%0d_%0db.yuv",
        cases_dir,
        settings.source,
        settings.width,
        settings.height,
        bit_depth
    );
    return picture.load(path);
  endfunction

  // Software steps the job tag by one for every job
  function bit make_job(dy_tb_job previous);
    job = new(settings.width, settings.height, settings.tile_cols, bit_depth);
    job.cross_4k = settings.cross_4k;
    if (!job.randomize()) begin
      error("job randomization failed");
      return 0;
    end
    if (previous != null) job.job_tag = previous.job_tag + 1'b1;
    job.pic_qp = settings.pic_qp;
    job.make_qpmap(settings.qpmap);
    if (settings.jitter_weights) job.jitter_weights();
    case (settings.thresholds)
      "fire":
      job.thresh = '{
          th32: 32'd600000 << (2 * (bit_depth - 8)),
          th16: '1,
          th8: 32'd20000 << (2 * (bit_depth - 8))
      };
      "share":
      job.thresh = '{
          th32: 32'd8000 << (2 * (bit_depth - 8)),
          th16: 32'd3000 << (2 * (bit_depth - 8)),
          th8: 32'd1200 << (2 * (bit_depth - 8))
      };
      "never": job.thresh = '{th32: 32'd1, th16: 32'd1, th8: 32'd1};
      "chain": job.thresh = dy_tb_chain::thresholds(bit_depth);
      "random":
      job.thresh = '{
          th32: $urandom_range(400000),
          th16: $urandom_range(100000),
          th8: $urandom_range(25000)
      };
      default: job.thresh = '0;
    endcase
    return 1;
  endfunction

  // Expected beats from the reference model
  function void predict();
    dy_tb_beat_t beat[$];
    bit          last[$];
    string       note[$];

    model_picture = new(int'(picture.width), int'(picture.height), int'(bit_depth));
    for (int p = 0; p < 3; p++) begin
      for (int unsigned y = 0; y < picture.plane_height(p); y++) begin
        for (int unsigned x = 0; x < picture.plane_width(p); x++) begin
          model_picture.set(p, x, y, int'(picture.get(p, x, y)));
        end
      end
    end

    model_job                    = new();
    model_job.desc.luma_base     = job.luma_base;
    model_job.desc.cb_base       = job.cb_base;
    model_job.desc.cr_base       = job.cr_base;
    model_job.desc.luma_stride   = job.luma_stride;
    model_job.desc.chroma_stride = job.chroma_stride;
    model_job.desc.width         = PicDimWidth'(job.width);
    model_job.desc.height        = PicDimWidth'(job.height);
    model_job.desc.tile_cols     = 3'(job.tile_cols);
    model_job.desc.pic_qp        = QpWidth'(job.pic_qp);
    model_job.desc.qpmap_base    = job.qpmap_base;
    model_job.desc.qpmap_en      = job.qpmap_en;
    model_job.desc.job_tag       = job.job_tag;
    model_job.weights            = job.weights;
    model_job.thresh             = job.thresh;
    for (int qp = 0; qp < NumQpEntries; qp++) begin
      model_job.lambda[qp]      = job.lambda[qp].lambda;
      model_job.lambda_satd[qp] = job.lambda[qp].lambda_satd;
    end
    model_job.qp_map = job.qpmap;

    model.run(model_picture, model_job);

    scoreboard = new(job);
    scoreboard.cov = cov;
    syn.scoreboard = scoreboard;
    rec.scoreboard = scoreboard;
    if (model.error != "") return;
    ctus = 0;
    for (int t = 0; t < NumTiles; t++) begin
      ctus += model.ctus[t].size();
      for (int s = 0; s < 2; s++) begin
        beat.delete();
        last.delete();
        note.delete();
        if (s == 0) begin
          foreach (model.syn_beats[t][i]) begin
            beat.push_back(model.syn_beats[t][i].tdata);
            last.push_back(model.syn_beats[t][i].tlast);
          end
          note = model.syn_notes[t];
        end else begin
          foreach (model.rec_beats[t][i]) begin
            beat.push_back(model.rec_beats[t][i].tdata);
            last.push_back(model.rec_beats[t][i].tlast);
          end
          note = model.rec_notes[t];
        end
        scoreboard.set_expected(dy_tb_stream_e'(s), t, beat, last, note);
      end
    end
  endfunction

  function void load_memory();
    int unsigned bytes;
    bytes = bit_depth > 8 ? 2 : 1;
    axi.mem.delete();
    axi.load_plane(picture, 0, job.luma_base, job.luma_stride, bytes);
    axi.load_plane(picture, 1, job.cb_base, job.chroma_stride, bytes);
    axi.load_plane(picture, 2, job.cr_base, job.chroma_stride, bytes);
    if (settings.dirty_high_bits) begin
      axi.dirty_high_bits(picture, 0, job.luma_base, job.luma_stride);
      axi.dirty_high_bits(picture, 1, job.cb_base, job.chroma_stride);
      axi.dirty_high_bits(picture, 2, job.cr_base, job.chroma_stride);
    end
    if (job.qpmap_en) axi.load_qpmap(job);
    axi.expected_id = job.job_tag;
  endfunction

  function void configure_agents();
    axi.latency     = settings.latency;
    axi.gap_percent = settings.gap_percent;
    axi.error_resp.delete();
    for (int unsigned i = 0; i < settings.error_beats; i++) begin
      axi.error_resp[axi.beats_sent+$urandom_range(400)] = $urandom_range(1) ? AxiRespSlverr :
          AxiRespDecerr;
    end
    syn.ready_percent = settings.syn_ready;
    rec.ready_percent = settings.rec_ready;
    if (settings.stall_cycles > 0) begin
      syn.stall_from  = syn.cycle + 2000;
      syn.stall_until = syn.stall_from + settings.stall_cycles;
      rec.stall_from  = rec.cycle + 1500;
      rec.stall_until = rec.stall_from + settings.stall_cycles;
    end
    if (settings.stall_max > 0) begin
      syn.stall_min     = settings.stall_max / 4;
      syn.stall_max     = settings.stall_max;
      syn.stall_gap_min = settings.stall_max / 4;
      syn.stall_gap_max = settings.stall_max;
      rec.stall_min     = syn.stall_min;
      rec.stall_max     = syn.stall_max;
      rec.stall_gap_min = syn.stall_gap_min;
      rec.stall_gap_max = syn.stall_gap_max;
    end
  endfunction

  // A directed test that cannot reach its case asserts nothing, so it fails
  function void check_reach();
    reach = new(job);
    reach.count(model.ctus);
    $display("reach: %s", reach.summary());
    for (int s = 0; s < 4; s++) begin
      string text;
      text = $sformatf("reach: %0dx%0d PU modes", 4 << s, 4 << s);
      foreach (model.luma_mode_count[s][m]) begin
        if (model.luma_mode_count[s][m] != 0)
          text = {text, $sformatf(" %0d:%0d", m, model.luma_mode_count[s][m])};
      end
      $display("%s", text);
    end
    case (settings.reach)
      "fire": begin
        for (int l = 0; l < 3; l++) begin
          if (reach.fired[l] == 0 || reach.fired[l] == reach.examined[l]) begin
            error($sformatf(
                  "reach: threshold of level %0d fired on %0d of %0d nodes, not on a share",
                  32 >> l,
                  reach.fired[l],
                  reach.examined[l]
                  ));
          end
        end

        // Parents that win without their threshold are where the running-sum
        // stop can cut children off
        if (reach.parent_wins[0] + reach.parent_wins[1] == 0) begin
          error("reach: no 32x32 or 16x16 parent won without its threshold firing");
        end
      end
      "parents": begin
        for (int l = 0; l < 2; l++) begin
          if (4 * reach.parent_wins[l] < reach.examined[l] || reach.parent_wins[l] == reach.examined[l]) begin
            error($sformatf(
                  "reach: %0dx%0d parents won %0d of %0d nodes, not between a quarter and all",
                  32 >> l,
                  32 >> l,
                  reach.parent_wins[l],
                  reach.examined[l]
                  ));
          end
        end
      end
      "nxn": begin
        if (reach.nxn_cus < 16 || reach.late_pus_bottom_left == 0) begin
          error($sformatf(
                "reach: %0d NxN CUs, %0d of their PUs 1 and 3 chose planar or modes 2 to 9",
                reach.nxn_cus,
                reach.late_pus_bottom_left
                ));
        end
      end

      "nxn_share", "fire_nxn": begin
        string problems[$];
        dy_tb_chain::check(reach, settings.reach, problems);
        foreach (problems[i]) error(problems[i]);
      end

      "stripes": begin
        for (int m = settings.stripe_modes[0]; m <= settings.stripe_modes[1]; m++) begin
          if (model.luma_mode_count[2][m] + model.luma_mode_count[3][m] == 0)
            error($sformatf("reach: no 16x16 or 32x32 PU chose mode %0d", m));
        end
      end
      "edge_modes": begin
        foreach (reach.edge_modes[k]) begin
          if (reach.edge_modes[k] == 0)
            error($sformatf("reach: no PU on a tile or picture edge chose %s", reach.ModeNames[k]));
        end
      end
      default: ;
    endcase
  endfunction

  // ===========================================================================
  // Reset
  // ===========================================================================

  task reset(int unsigned cycles);
    ctrl.cb.rst_n <= 1'b0;
    apb.idle();
    repeat (cycles) @(ctrl.cb);
    syn.flush_after_reset();
    rec.flush_after_reset();

    // The caller's next APB access starts in the first cycle after the reset
    ctrl.cb.rst_n <= 1'b1;
  endtask

  // ===========================================================================
  // One job
  // ===========================================================================

  function longint unsigned last_progress();
    longint unsigned latest;
    latest = axi.last_activity;
    if (syn.last_activity > latest) latest = syn.last_activity;
    if (rec.last_activity > latest) latest = rec.last_activity;
    return latest;
  endfunction

  // Waits for the done interrupt, or stops after cut_after cycles when it is
  // nonzero. Returns 0 when the watchdog fired.
  task wait_done(int unsigned cut_after, output bit done);
    longint unsigned start;
    longint unsigned base;
    start = axi.cycle;
    base  = axi.cycle;
    done  = 0;
    forever begin
      @(ctrl.cb);
      if (ctrl.cb.irq_done) begin
        done = 1;
        break;
      end
      if (cut_after != 0 && axi.cycle - start >= cut_after) break;
      if (last_progress() > base) base = last_progress();
      if (axi.cycle - base > settings.watchdog) begin
        error($sformatf(
              "watchdog: no AXI or stream transfer for %0d cycles (%s)",
              settings.watchdog,
              scoreboard.summary()
              ));
        break;
      end
    end
    job_cycles = axi.cycle - start;
    job_done   = done;
  endtask

  task check_end(bit expect_error);
    bit [31:0] data;
    repeat (300) @(ctrl.cb);
    apb.read(apb.RegStatus, data);
    if (data[0]) error("STATUS.BUSY still high after the done interrupt");
    apb.read(apb.RegIrqStatus, data);
    if (!data[0]) error("IRQ_STATUS.DONE low after the done interrupt");
    if (data[1] != expect_error)
      error($sformatf("IRQ_STATUS.ERROR is %0d, expected %0d", data[1], expect_error));
    apb.write(apb.RegIrqStatus, 32'h3);
    @(ctrl.cb);
    @(ctrl.cb);
    if (ctrl.cb.irq_done || ctrl.cb.irq_error) error("interrupt still high after W1C");
    if (!syn.idle() || !rec.idle()) error("a stream packet is still open at the end of the job");
    if (scoreboard.expected_left() != 0) begin
      error($sformatf("%0d expected packets never arrived", scoreboard.expected_left()));
    end
    scoreboard.cross_check();

    // The next job replaces the scoreboard, so its errors are kept here
    errors += scoreboard.errors + scoreboard.records.errors;
    scoreboard.errors         = 0;
    scoreboard.records.errors = 0;
  endtask

  task run_job(output bit done, input int unsigned cut_after = 0);
    dy_tb_job previous;
    previous = job;
    done = 0;
    if (!make_picture()) begin
      error("picture could not be made");
      return;
    end
    if (!make_job(previous)) return;
    predict();
    $display("job: %s, %s", picture.name, job.describe());
    if (model.error == "") check_reach();
    if (model_only) return;
    load_memory();
    configure_agents();
    apb.program_job(job);
    apb.check_program(job);
    if (stale_before_start) send_stale_idle(job.job_tag);

    if (model.error != "") begin
      if (!settings.expect_reject) begin
        error({"model rejects the descriptor: ", model.error});
        return;
      end
      check_reject();
      done = 1;
      return;
    end
    if (settings.expect_reject) begin
      error("model accepts a descriptor that the test expects to be rejected");
      return;
    end

    apb.start();
    perf_stop   = 0;
    perf_points = 0;
    if (settings.min_pred_busy != 0) begin
      fork
        perf_window();
      join_none
    end
    if (stale_in_job) begin
      fork
        send_stale_in_job();
      join_none
    end
    wait_done(cut_after, done);
    perf_stop = 1;
  endtask

  // A rejected descriptor starts nothing and raises the error interrupt
  task check_reject();
    bit [31:0] data;
    int unsigned bursts;
    bursts = axi.bursts;
    apb.start();
    repeat (200) @(ctrl.cb);
    if (!ctrl.cb.irq_error) error("no error interrupt for a rejected descriptor");
    apb.read(apb.RegIrqStatus, data);
    if (data[1:0] != 2'b10)
      error($sformatf("IRQ_STATUS %b after a rejected descriptor", data[1:0]));
    apb.read(apb.RegStatus, data);
    if (data[0]) error("BUSY high after a rejected descriptor");
    if (axi.bursts != bursts || syn.beats != 0 || rec.beats != 0) begin
      error("a rejected descriptor produced bus or stream traffic");
    end
    apb.write(apb.RegIrqStatus, 32'h3);
  endtask

  // ===========================================================================
  // Throughput counters
  // ===========================================================================

  function bit first_row_out();
    for (int unsigned t = 0; t < job.tile_cols; t++) begin
      for (int s = 0; s < 2; s++) begin
        if (scoreboard.received[s][t].size() < job.col_bound(t + 1) - job.col_bound(t)) return 0;
      end
    end
    return 1;
  endfunction

  // CTUs of tile t that have left on both streams
  function int unsigned tile_ctus_out(int unsigned t);
    int unsigned syntax_ctus;
    int unsigned recon_ctus;
    syntax_ctus = scoreboard.received[StreamSyntax][t].size();
    recon_ctus  = scoreboard.received[StreamRecon][t].size();
    return syntax_ctus < recon_ctus ? syntax_ctus : recon_ctus;
  endfunction

  // Window of a job of one or two CTU rows, from every tile's first CTU out
  // to the first tile that is left with only its last CTU
  function bit first_ctus_out();
    for (int unsigned t = 0; t < job.tile_cols; t++) if (tile_ctus_out(t) == 0) return 0;
    return 1;
  endfunction

  function bit last_ctu_started();
    int unsigned tile_ctus;
    for (int unsigned t = 0; t < job.tile_cols; t++) begin
      tile_ctus = (job.col_bound(t + 1) - job.col_bound(t)) * job.ctu_rows();
      if (tile_ctus_out(t) + 1 >= tile_ctus) return 1;
    end
    return 0;
  endfunction

  // A counter that reads zero during a job cannot be checked, so it fails
  task read_counters(int point);
    bit [31:0] job_value;
    bit [31:0] pred_value;
    bit [31:0] status;
    bit        job_error;
    bit        pred_error;
    perf_cycle[point] = axi.cycle;
    perf_ctus[point]  = scoreboard.ctus_done();
    apb.transfer(1'b0, apb.RegJobCycles, '0, job_value, job_error);
    apb.transfer(1'b0, apb.RegPredBusy, '0, pred_value, pred_error);
    apb.read(apb.RegStatus, status);
    perf_job_cycles[point] = job_value;
    perf_pred_busy[point]  = pred_value;
    perf_valid[point]      = !job_error && !pred_error && job_value != 0 && pred_value != 0;
    if (!status[0]) begin
      error($sformatf("perf: BUSY is low at window point %0d, before the job's last row", point));
      perf_valid[point] = 0;
      return;
    end
    if (job_error || job_value == 0) begin
      error($sformatf(
            "perf: JOB_CYCLES (0x020) reads %0d with PSLVERR %0d while BUSY is high, so cycles per CTU cannot be checked against it",
            job_value,
            job_error
            ));
    end
    if (pred_error || pred_value == 0) begin
      error($sformatf(
            "perf: PRED_BUSY (0x024) reads %0d with PSLVERR %0d while BUSY is high, so predictor busy cannot be measured",
            pred_value,
            pred_error
            ));
    end
  endtask

  task perf_window();
    bit short_job;
    short_job = job.ctu_rows() < 3;
    if (short_job && job.ctu_cols() < 2 * job.tile_cols) begin
      error($sformatf(
            "perf: %0d CTU columns over %0d tiles leave no window between the first and the last CTU",
            job.ctu_cols(),
            job.tile_cols
            ));
      return;
    end
    while (short_job ? !first_ctus_out() : !first_row_out()) begin
      if (perf_stop) return;
      @(ctrl.cb);
    end
    read_counters(0);
    perf_points = 1;
    while (short_job ? !last_ctu_started() : scoreboard.highest_row < int'(job.ctu_rows()) - 1) begin
      if (perf_stop) return;
      @(ctrl.cb);
    end
    read_counters(1);
    perf_points = 2;
  endtask

  // Steady state is the window between the two points. Both register
  // samples take the same APB path, so their difference must equal the
  // testbench's count exactly.
  task check_perf();
    bit              [31:0] final_cycles;
    bit                     slverr;
    longint unsigned        window;
    longint unsigned        counted;
    longint unsigned        busy;
    int unsigned            window_ctus;
    real                    percent;
    if (perf_points < 2) begin
      error($sformatf("perf: only %0d of the two window points were reached", perf_points));
      return;
    end
    window      = perf_cycle[1] - perf_cycle[0];
    window_ctus = perf_ctus[1] - perf_ctus[0];
    if (window_ctus == 0) begin
      error("perf: no CTU left both streams inside the window");
      return;
    end
    perf_lines.push_back($sformatf(
                         "performance: steady state %0d cycles for %0d CTUs, %0d cycles per CTU",
                         window,
                         window_ctus,
                         window / window_ctus
                         ));
    if (window > longint'(settings.max_cycles_per_ctu) * window_ctus) begin
      error($sformatf(
            "steady state %0d cycles per CTU, above the target of %0d",
            window / window_ctus,
            settings.max_cycles_per_ctu
            ));
    end

    apb.transfer(1'b0, apb.RegJobCycles, '0, final_cycles, slverr);
    if (slverr || final_cycles == 0) begin
      error(
          $sformatf(
          "perf: JOB_CYCLES (0x020) reads %0d with PSLVERR %0d after the job", final_cycles, slverr
          ));
    end else if (final_cycles + 16 < job_cycles || final_cycles > job_cycles + 16) begin
      error($sformatf(
            "perf: JOB_CYCLES reads %0d after the job, the testbench counted %0d from START to the done interrupt",
            final_cycles,
            job_cycles
            ));
    end
    if (!perf_valid[0] || !perf_valid[1]) return;

    counted = perf_job_cycles[1] - perf_job_cycles[0];
    busy    = perf_pred_busy[1] - perf_pred_busy[0];
    if (counted != window) begin
      error($sformatf("perf: JOB_CYCLES advanced %0d cycles over a window of %0d", counted, window
            ));
    end
    if (busy > counted) begin
      error($sformatf("perf: PRED_BUSY advanced %0d cycles over a window of %0d", busy, counted));
      return;
    end
    percent = 100.0 * real'(busy) / real'(counted);
    perf_lines.push_back($sformatf(
                         "performance: steady state predictor busy %0d of %0d cycles, %0.1f %%",
                         busy,
                         counted,
                         percent
                         ));
    if (busy * 100 < counted * settings.min_pred_busy) begin
      error($sformatf(
            "steady state predictor busy %0.1f %%, below the target of %0d %%",
            percent,
            settings.min_pred_busy
            ));
    end
  endtask

  // JOB_CYCLES and PRED_BUSY hold their values after the job, and the next
  // START clears them
  task check_counters();
    bit [31:0] cycles;
    bit [31:0] busy;
    bit        done;
    apb.read(apb.RegJobCycles, cycles);
    apb.read(apb.RegPredBusy, busy);
    $display("counters: JOB_CYCLES %0d, PRED_BUSY %0d, %0d cycles counted by the testbench",
             cycles, busy, job_cycles);
    if (cycles + 16 < job_cycles || cycles > job_cycles + 16) begin
      error($sformatf(
            "JOB_CYCLES reads %0d after the job, the testbench counted %0d", cycles, job_cycles));
    end
    if (busy == 0 || busy > cycles) error($sformatf("PRED_BUSY reads %0d after the job", busy));

    run_job(done, 20);
    apb.read(apb.RegJobCycles, cycles);
    apb.read(apb.RegPredBusy, busy);
    if (cycles == 0 || cycles > 64 || busy > cycles) begin
      error($sformatf("JOB_CYCLES %0d and PRED_BUSY %0d early in the next job", cycles, busy));
    end
    wait_done(0, done);
    if (!done) return;
    check_end(1'b0);
  endtask

  // ===========================================================================
  // Register checks
  // ===========================================================================

  task check_registers();
    bit [31:0] data;
    bit        done;
    apb.check(apb.RegId, 32'h4459_494D, "ID");
    apb.check(apb.RegVersion, 32'h0001_0000, "VERSION");
    apb.check(apb.RegStatus, 32'h0, "STATUS after reset");
    apb.check(apb.RegTh8, 32'h0, "TH8 after reset");
    apb.check_error_status(32'h0, "after reset");
    apb.check_error_addr('0, "after reset");
    apb.read(12'h03C, data, 1'b1);
    apb.write(12'h7F0, 32'h1, 1'b1);
    check_field_widths();

    // Ones written to clear bits set nothing
    apb.write(apb.RegErrorStatus, 32'hFFFF_FFFF);
    apb.check_error_status(32'h0, "after writing ones while clear");

    // Configuration writes while busy are refused
    run_job(done, 400);
    apb.busy(data[0]);
    if (!data[0]) begin
      error("BUSY low shortly after START");
      return;
    end
    apb.write(apb.RegPicQp, 32'd40, 1'b1);
    apb.check(apb.RegPicQp, 32'(job.pic_qp) & 32'h7F, "PIC_QP after a refused write");
    check_ignored_start();
    wait_done(0, done);
    if (!done) return;
    check_end(1'b0);

    // START_BUSY holds after the job and clears only bit by bit
    apb.check_error_status(apb.ErrorStartBusy, "after the job");
    apb.write(apb.RegErrorStatus, apb.ErrorDescriptor | apb.ErrorAxiResponse);
    apb.check_error_status(apb.ErrorStartBusy, "after clearing the other bits");
    apb.write(apb.RegErrorStatus, 32'h0);
    apb.check_error_status(apb.ErrorStartBusy, "after writing zero");

    // A START that starts a job clears it, and a clear while busy is served
    run_job(done, 40);
    apb.check_error_status(32'h0, "after a START that starts a job");
    check_ignored_start();
    apb.write(apb.RegErrorStatus, apb.ErrorStartBusy);
    apb.check_error_status(32'h0, "after clearing START_BUSY while busy");
    wait_done(0, done);
    if (!done) return;
    check_end(1'b0);
    apb.check_error_status(32'h0, "after the second job");
  endtask

  // Every RW register reads back what was written, cut to its fields. Each
  // is set back to zero before the next, so no two large fields meet.
  task check_field_widths();
    bit [11:0] list[$];
    bit [31:0] values[$];
    bit [31:0] mask;
    bit [31:0] qps[8] = '{
        32'h0000_0079,
        32'h0000_007F,
        32'h0000_0040,
        32'h0000_003F,
        32'h0000_0033,
        32'h0000_0016,
        32'hFFFF_FFF9,
        32'hFFFF_FFCE
    };
    apb.rw_registers(list);
    list.push_front(apb.RegIrqEnable);

    // Reset values
    foreach (list[i]) apb.check(list[i], 32'h0, $sformatf("RW register %h after reset", list[i]));

    // Picture QP, negative and positive
    foreach (qps[i]) begin
      apb.write(apb.RegPicQp, qps[i]);
      apb.check(apb.RegPicQp, qps[i] & 32'h7F, $sformatf("PIC_QP written %h", qps[i]));
    end
    apb.write(apb.RegPicQp, 32'h0);

    foreach (list[i]) begin
      mask   = apb.field_mask(list[i]);
      values = '{apb.field_tops(list[i]), 32'hFFFF_FFFF, $urandom, ~mask, 32'h0};
      foreach (values[v]) begin
        apb.write(list[i], values[v]);
        apb.check(list[i], values[v] & mask, $sformatf(
                  "RW register %h written %h", list[i], values[v]));
      end
    end
  endtask

  // START while BUSY is ignored and reported without an interrupt
  task check_ignored_start();
    bit [31:0] data;
    bit [31:0] cycles_before;
    bit [31:0] cycles_after;
    apb.read(apb.RegJobCycles, cycles_before);
    apb.write(apb.RegCtrl, 32'h1);
    apb.read(apb.RegJobCycles, cycles_after);
    if (cycles_after <= cycles_before || cycles_after > cycles_before + 32) begin
      error($sformatf(
            "JOB_CYCLES went from %0d to %0d over a START written while BUSY",
            cycles_before,
            cycles_after
            ));
    end
    repeat (4) @(ctrl.cb);
    apb.check_error_status(apb.ErrorStartBusy, "after START while BUSY");
    apb.read(apb.RegIrqStatus, data);
    if (data[1]) error("IRQ_STATUS.ERROR set by START while BUSY");
    if (ctrl.cb.irq_error) error("irq_error_o raised by START while BUSY");
    apb.busy(data[0]);
    if (!data[0]) error("BUSY low after a START written while BUSY");
  endtask

  // ===========================================================================
  // AXI read errors
  // ===========================================================================

  // The slave's latency leaves no error response in the first cycles of a job
  task run_axi_errors();
    bit                 done;
    bit [AddrWidth-1:0] first;
    axi.error_bursts.delete();
    run_job(done, 20);
    apb.check_error_status(32'h0, "after START");
    apb.check_error_addr('0, "after START");
    wait_done(0, done);
    if (!done) return;
    if (!ctrl.cb.irq_error) error("irq_error_o low after a job with error responses");
    check_end(1'b1);
    if (axi.error_bursts.size() < 2) begin
      error($sformatf(
            "reach: error responses hit %0d bursts, not two or more", axi.error_bursts.size()));
      if (axi.error_bursts.size() == 0) return;
    end
    first = axi.error_bursts[0].addr;
    $display("axi_errors: %0d beats answered with an error in %0d bursts, first at %h",
             axi.errors_injected, axi.error_bursts.size(), first);
    apb.check_error_status(apb.ErrorAxiResponse, "after a job with error responses");
    apb.check_error_addr(first, "after the job");

    // A clean job clears both at START
    settings.error_beats = 0;
    axi.error_bursts.delete();
    run_job(done, 20);
    apb.check_error_status(32'h0, "after the next START");
    apb.check_error_addr('0, "after the next START");
    wait_done(0, done);
    if (!done) return;
    check_end(1'b0);
    apb.check_error_status(32'h0, "after a job without error responses");
    apb.check_error_addr('0, "after a job without error responses");
    if (axi.error_bursts.size() != 0) error("error responses in the job meant to be clean");
  endtask

  // ===========================================================================
  // Descriptor check
  // ===========================================================================

  localparam int NumDescriptorCases = 18;

  // Each case breaks one rule of an otherwise valid descriptor
  task run_descriptor_errors();
    dy_tb_job bad;
    string    what;
    bit       done;
    int       qp_min;
    qp_min = -6 * (int'(bit_depth) - 8);
    for (int c = 0; c < NumDescriptorCases; c++) begin
      if (c == NumDescriptorCases - 1) bad = new(960, 64, 4, bit_depth);
      else bad = new(settings.width, settings.height, settings.tile_cols, bit_depth);
      if (!bad.randomize()) begin
        error("job randomization failed");
        return;
      end
      case (c)
        0: begin
          what = "width zero";
          bad.width = 0;
        end
        1: begin
          what = "height zero";
          bad.height = 0;
        end
        2: begin
          what = "width 4104";
          bad.width = 4104;
        end
        3: begin
          what = "height 4104";
          bad.height = 4104;
        end
        4: begin
          what = "width 204";
          bad.width = 204;
        end
        5: begin
          what = "height 76";
          bad.height = 76;
        end
        6: begin
          what = "tile columns 0";
          bad.tile_cols = 0;
        end
        7: begin
          what = "tile columns 5";
          bad.tile_cols = 5;
        end
        8: begin
          what = "QP below the range";
          bad.pic_qp = qp_min - 1;
        end
        9: begin
          what = "QP 52";
          bad.pic_qp = 52;
        end
        10: begin
          what = "luma base off by 8";
          bad.luma_base += 8;
        end
        11: begin
          what = "Cb base off by 4";
          bad.cb_base += 4;
        end
        12: begin
          what = "Cr base off by 1";
          bad.cr_base += 1;
        end
        13: begin
          what = "luma stride off by 8";
          bad.luma_stride += 8;
        end
        14: begin
          what = "chroma stride off by 2";
          bad.chroma_stride += 2;
        end
        15: begin
          what = "luma stride below the row size";
          bad.luma_stride = StrideWidth'((bad.luma_row_bytes() - 1) / 16 * 16);
        end
        16: begin
          what = "chroma stride below the row size";
          bad.chroma_stride = StrideWidth'((bad.chroma_row_bytes() - 1) / 16 * 16);
        end
        default: what = "960 wide with four tile columns";
      endcase

      // Strides stay valid for a changed width, so only the width is wrong
      if (c == 2 || c == 4) begin
        bad.luma_stride   = StrideWidth'(dy_tb_job::round16(bad.luma_row_bytes()));
        bad.chroma_stride = StrideWidth'(dy_tb_job::round16(bad.chroma_row_bytes()));
      end
      check_descriptor_error(bad, what, c < NumDescriptorCases - 1);
    end

    // DESCRIPTOR is still set, and a valid job clears it
    run_job(done, 20);
    apb.check_error_status(32'h0, "after a START that starts a job");
    wait_done(0, done);
    if (!done) return;
    check_end(1'b0);
  endtask

  task check_descriptor_error(dy_tb_job bad, string what, bit clear);
    bit              [31:0] data;
    int unsigned            bursts;
    longint unsigned        beats;
    $display("descriptor: %s, %s", what, bad.describe());
    bursts = axi.bursts;
    beats  = syn.beats + rec.beats;
    apb.program_job(bad);
    apb.start();
    for (int i = 0; i < 8; i++) begin
      repeat (20) @(ctrl.cb);
      apb.read(apb.RegStatus, data);
      if (data[0]) begin
        error({"BUSY high after START with ", what});
        break;
      end
    end
    if (axi.bursts != bursts || syn.beats + rec.beats != beats) begin
      error({"bus or stream traffic after START with ", what});
    end
    if (!ctrl.cb.irq_error) error({"irq_error_o low after START with ", what});
    apb.read(apb.RegIrqStatus, data);
    if (data[1:0] != 2'b10) error($sformatf("IRQ_STATUS %b after START with %s", data[1:0], what));
    apb.check_error_status(apb.ErrorDescriptor, {"after START with ", what});
    apb.write(apb.RegIrqStatus, 32'h3);
    if (!clear) return;
    apb.write(apb.RegErrorStatus, apb.ErrorDescriptor);
    apb.check_error_status(32'h0, {"after clearing DESCRIPTOR, ", what});
  endtask

  // ===========================================================================
  // Register contents while idle
  // ===========================================================================

  localparam int IdleWrites = 240;
  localparam int IdleStartEvery = 12;

  // Register values as written, cut to their fields
  bit [31:0] shadow[bit [11:0]];

  task write_idle(bit [11:0] addr, bit [31:0] value);
    apb.write(addr, value);
    shadow[addr] = value & apb.field_mask(addr);
  endtask

  // Out-of-range and boundary values get as much weight as random ones
  function bit [31:0] idle_value(bit [11:0] addr);
    bit [12:0] width;
    bit [12:0] height;
    int        kind;
    if ($urandom_range(2) == 0) return $urandom;
    case (addr)
      apb.RegPicSize: begin
        kind = $urandom_range(3);
        case (kind)
          0: width = 13'(8 * $urandom_range(513, 1023));
          1: width = 13'(8 * $urandom_range(1, 512));
          2: width = 13'($urandom_range(4097, 8191));
          default: width = 13'($urandom_range(1, 4096));
        endcase
        height = $urandom_range(1) ? 13'(8 * $urandom_range(0, 1023)) : 13'($urandom);
        return {3'b000, height, 3'b000, width};
      end
      apb.RegTileCols: return $urandom_range(7);
      apb.RegPicQp: return $urandom_range(1) ? 32'($urandom_range(127)) : 32'(-$urandom_range(64));
      apb.RegLumaStride, apb.RegChromaStride:
      return $urandom_range(1) ? 32'(16 * $urandom_range(4095)) : 32'($urandom_range(65535));
      apb.RegLumaBaseLo, apb.RegCbBaseLo, apb.RegCrBaseLo, apb.RegQpmapBaseLo:
      return $urandom & 32'hFFFF_FFF0;
      apb.RegTh32, apb.RegTh16, apb.RegTh8:
      return $urandom_range(3) == 0 ? 32'hFFFF_FFFF : $urandom_range(3);
      default: return $urandom & apb.field_mask(addr);
    endcase
  endfunction

  // Descriptor held in the registers, as the model reads it
  function string idle_check();
    dy_model_job held;
    held                    = new();
    held.desc.luma_base     = {shadow[apb.RegLumaBaseHi][7:0], shadow[apb.RegLumaBaseLo]};
    held.desc.cb_base       = {shadow[apb.RegCbBaseHi][7:0], shadow[apb.RegCbBaseLo]};
    held.desc.cr_base       = {shadow[apb.RegCrBaseHi][7:0], shadow[apb.RegCrBaseLo]};
    held.desc.qpmap_base    = {shadow[apb.RegQpmapBaseHi][7:0], shadow[apb.RegQpmapBaseLo]};
    held.desc.luma_stride   = StrideWidth'(shadow[apb.RegLumaStride]);
    held.desc.chroma_stride = StrideWidth'(shadow[apb.RegChromaStride]);
    held.desc.width         = PicDimWidth'(shadow[apb.RegPicSize]);
    held.desc.height        = PicDimWidth'(shadow[apb.RegPicSize] >> 16);
    held.desc.tile_cols     = 3'(shadow[apb.RegTileCols]);
    held.desc.pic_qp        = QpWidth'(shadow[apb.RegPicQp]);
    held.desc.qpmap_en      = shadow[apb.RegQpmapEn][0];
    held.desc.job_tag       = TagWidth'(shadow[apb.RegJobTag]);
    return held.check(int'(bit_depth));
  endfunction

  // A valid descriptor of random geometry, as a base for single faults
  task program_idle_valid();
    dy_tb_job valid;
    int unsigned tiles;
    tiles = $urandom_range(1, 4);
    valid = new(8 * $urandom_range(1, 512), 8 * $urandom_range(1, 512), tiles, bit_depth);
    if (tiles > 1)
      valid.width = 8 * $urandom_range(dy_model_job::MinTileCtus * CtuSize * tiles / 8, 512);
    if (!valid.randomize()) begin
      error("job randomization failed");
      return;
    end
    write_idle(apb.RegLumaBaseLo, valid.luma_base[31:0]);
    write_idle(apb.RegLumaBaseHi, 32'(valid.luma_base[39:32]));
    write_idle(apb.RegCbBaseLo, valid.cb_base[31:0]);
    write_idle(apb.RegCbBaseHi, 32'(valid.cb_base[39:32]));
    write_idle(apb.RegCrBaseLo, valid.cr_base[31:0]);
    write_idle(apb.RegCrBaseHi, 32'(valid.cr_base[39:32]));
    write_idle(apb.RegQpmapBaseLo, valid.qpmap_base[31:0]);
    write_idle(apb.RegQpmapBaseHi, 32'(valid.qpmap_base[39:32]));
    write_idle(apb.RegLumaStride, 32'(valid.luma_stride));
    write_idle(apb.RegChromaStride, 32'(valid.chroma_stride));
    write_idle(apb.RegPicSize, (32'(valid.height) << 16) | 32'(valid.width));
    write_idle(apb.RegTileCols, 32'(tiles));
    write_idle(apb.RegPicQp, 32'(valid.pic_qp) & 32'h7F);
  endtask

  // START on a descriptor the model rejects
  task check_idle_reject(string reason);
    bit [31:0] data;
    int unsigned bursts;
    bursts = axi.bursts;
    apb.start();
    repeat (8) @(ctrl.cb);
    for (int i = 0; i < 8; i++) begin
      apb.busy(data[0]);
      if (!data[0]) break;
      repeat (20) @(ctrl.cb);
    end
    if (data[0]) error({"idle: BUSY still high after START with a rejected ", reason});
    apb.read(apb.RegIrqStatus, data);
    if (data[1:0] != 2'b10)
      error($sformatf("idle: IRQ_STATUS %b after START, %s", data[1:0], reason));
    if (!ctrl.cb.irq_error) error({"idle: irq_error_o low after START, ", reason});
    apb.check_error_status(apb.ErrorDescriptor, {"after START, ", reason});
    if (axi.bursts != bursts || syn.beats != 0 || rec.beats != 0) begin
      error({"idle: bus or stream traffic after START, ", reason});
    end
    apb.write(apb.RegIrqStatus, 32'h3);
    apb.write(apb.RegErrorStatus, apb.ErrorDescriptor);
    apb.check_error_status(32'h0, {"after clearing DESCRIPTOR, ", reason});
  endtask

  task run_idle_registers();
    bit    [11:0] list      [$];
    bit    [11:0] descriptor[$];
    bit    [11:0] addr;
    bit    [31:0] data;
    string        reason;
    string        reasons   [string];
    int           starts;
    int           skipped;
    bit           done;
    apb.rw_registers(list);
    foreach (list[i]) begin
      shadow[list[i]] = 32'h0;
      if (list[i] <= apb.RegJobTag) descriptor.push_back(list[i]);
    end

    // Width 6,765 with four tile columns
    write_idle(apb.RegTileCols, 32'd4);
    write_idle(apb.RegPicSize, 32'h0145_1A6D);
    repeat (10) @(ctrl.cb);

    starts  = 0;
    skipped = 0;
    for (int i = 0; i < IdleWrites; i++) begin
      if (i % IdleStartEvery == IdleStartEvery - 2 && (i / IdleStartEvery) % 2 == 1) begin
        program_idle_valid();
      end
      addr = $urandom_range(3) != 0 ? descriptor[$urandom_range(descriptor.size()-1)] :
          list[$urandom_range(list.size()-1)];
      write_idle(addr, idle_value(addr));
      repeat ($urandom_range(1, 24)) @(ctrl.cb);
      if (i % IdleStartEvery != IdleStartEvery - 1) continue;

      reason = idle_check();
      if (reason == "") begin
        skipped++;
        continue;
      end
      check_idle_reject(reason);
      starts++;
      reasons[reason] = 1;
    end

    // Read-back of every register as left
    foreach (list[i]) begin
      apb.check(list[i], shadow[list[i]], $sformatf("RW register %h after idle writes", list[i]));
    end
    apb.read(apb.RegStatus, data);
    if (data[0]) error("idle: BUSY high after the idle writes");
    reason = "";
    foreach (reasons[r]) reason = {reason, " [", r, "]"};
    $display("idle: %0d rejected STARTs, %0d valid descriptors left without START, reasons%s",
             starts, skipped, reason);
    if (starts < IdleWrites / IdleStartEvery / 2 || reasons.size() < 3) begin
      error("reach: fewer than half the START points or three reasons of rejection were hit");
    end

    run_job(done);
    if (!done) return;
    check_end(1'b0);
  endtask

  // ===========================================================================
  // Stale read beats
  // ===========================================================================

  task wait_stale_drained();
    int unsigned waited;
    waited = 0;
    while (!axi.stale_drained() || axi.pending.size() != 0) begin
      @(ctrl.cb);
      if (++waited > 20000) begin
        error("stale: read beats not taken within 20000 cycles while idle");
        return;
      end
    end
    repeat (8) @(ctrl.cb);
  endtask

  // Idle block after a reset, whatever arrived on the read channel
  task check_idle_after_stale(string what);
    bit [31:0] data;
    apb.read(apb.RegStatus, data);
    if (data[0]) error({"stale: BUSY high ", what});
    apb.read(apb.RegIrqStatus, data);
    if (data[1:0] != 2'b00) error($sformatf("stale: IRQ_STATUS %b %s", data[1:0], what));
    if (ctrl.cb.irq_done || ctrl.cb.irq_error) error({"stale: interrupt high ", what});
    apb.check_error_status(32'h0, what);
    apb.check_error_addr('0, what);
    if (syn.beats != 0 || rec.beats != 0) error({"stale: stream beats ", what});
  endtask

  // Every RID and RRESP, with and without RLAST, around the tag in use
  task send_stale_idle(bit [TagWidth-1:0] tag);
    for (int r = 0; r < 4; r++) begin
      axi.add_stale_beat(tag, 2'(r), 1'b1);
      axi.add_stale_beat(tag, 2'(r), 1'b0);
    end
    for (int id = 0; id < 16; id++) begin
      axi.add_stale_beat(TagWidth'(id), 2'($urandom_range(3)), 1'($urandom_range(1)));
    end
    wait_stale_drained();
  endtask

  // Beats of other tags between the job's own, some with error responses
  task send_stale_in_job();
    dy_tb_job running;
    running = job;
    while (!perf_stop && running == job) begin
      repeat ($urandom_range(50, 300)) @(ctrl.cb);
      if (perf_stop) break;
      axi.add_stale_beat(running.job_tag + TagWidth'($urandom_range(1, 15)), 2'($urandom_range(3)),
                         1'($urandom_range(1)));
      stale_in_job_sent++;
    end
  endtask

  task run_stale_beats();
    bit [TagWidth-1:0] tag;
    bit [TagWidth-1:0] cut_tag;
    bit                done;

    // One beat of RID 0, the reset value of JOB_TAG
    repeat (3) @(ctrl.cb);
    axi.add_stale_beat('0, AxiRespOkay, 1'b1);
    wait_stale_drained();
    check_idle_after_stale("after one stale beat of RID 0");
    send_stale_idle('0);
    check_idle_after_stale("after stale beats of every RID");

    // The same with a tag written but no job started
    tag = TagWidth'($urandom_range(1, 15));
    apb.write(apb.RegJobTag, 32'(tag));
    send_stale_idle(tag);
    check_idle_after_stale("after stale beats with JOB_TAG written");

    // Reset with bursts outstanding. The cut job counts from tag 0, the reset
    // value, so its beats match JOB_TAG until the next job programs it.
    job = new(settings.width, settings.height, settings.tile_cols, bit_depth);
    job.job_tag = '1;
    run_job(done, settings.reset_after + $urandom_range(settings.reset_spread));
    if (done) begin
      error("stale: job finished before the reset");
      return;
    end

    // Bursts are outstanding over only part of each CTU, so the reset waits
    // until several are
    for (int i = 0; i < 40000 && axi.pending.size() < 4 && !ctrl.cb.irq_done; i++) @(ctrl.cb);
    if (axi.pending.size() < 4) error("reach: fewer than four bursts outstanding at the reset");
    $display("stale: reset with %0d bursts outstanding, tag %0d", axi.pending.size(), job.job_tag);
    syn.drop_cut = 1;
    rec.drop_cut = 1;
    reset(2 + $urandom_range(5));
    apb.check(apb.RegStatus, 32'h0, "STATUS in the first cycle after reset");
    syn.beats = 0;
    rec.beats = 0;
    cut_tag = job.job_tag;
    send_stale_idle(cut_tag);
    check_idle_after_stale("after the reset");

    // Next job, with stale beats of its own tag before START and of other
    // tags while it runs
    stale_before_start = 1;
    stale_in_job       = 1;
    run_job(done);
    stale_before_start = 0;
    stale_in_job       = 0;
    if (!done) return;
    check_end(1'b0);
    apb.check_error_status(32'h0, "after a job with stale beats of other tags");
    $display("stale: %0d stale beats in all, %0d of them during the last job", axi.stale_sent,
             stale_in_job_sent);
    if (stale_in_job_sent == 0) error("reach: no stale beat was sent during the job");

    // Idle after a finished job, with the cut job's tag written again
    apb.write(apb.RegIrqStatus, 32'h3);
    apb.write(apb.RegJobTag, 32'(cut_tag));
    syn.beats = 0;
    rec.beats = 0;
    send_stale_idle(cut_tag);
    check_idle_after_stale("after a finished job, with the cut job's tag written again");
  endtask

  // ===========================================================================
  // Jobs back to back
  // ===========================================================================

  task run_back_to_back();
    string sources[5] = '{"ramp", "noise", "patches", "diagonal", "flat"};
    int unsigned sizes[5][3] = '{
        '{200, 72, 1},
        '{520, 24, 2},
        '{1024, 8, 4},
        '{136, 40, 1},
        '{776, 16, 3}
    };
    int qps[5] = '{22, 37, 45, 12, 30};
    bit done;
    for (int j = 0; j < 5; j++) begin
      settings.source    = sources[j];
      settings.synthetic = 1;
      settings.width     = sizes[j][0];
      settings.height    = sizes[j][1];
      settings.tile_cols = sizes[j][2];
      settings.pic_qp    = qps[j];
      settings.qpmap     = j == 3 ? "random" : "off";
      run_job(done);
      if (!done) begin
        error($sformatf("no done interrupt for job %0d", j));
        return;
      end
      check_end(1'b0);
    end
  endtask

  // ===========================================================================
  // Test body
  // ===========================================================================

  task run();
    bit done;
    bit [31:0] data;
    if (!settings.select(bit_depth)) begin
      error({"unknown test ", settings.name});
      return;
    end

    fork
      axi.run();
      syn.run();
      rec.run();
    join_none

    ctrl.cb.rst_n <= 1'b0;
    apb.idle();
    repeat (5) @(ctrl.cb);
    ctrl.cb.rst_n <= 1'b1;
    @(ctrl.cb);

    if (settings.regs_test) begin
      check_registers();
      return;
    end
    case (settings.name)
      "axi_errors": begin
        run_axi_errors();
        return;
      end
      "descriptor_errors": begin
        run_descriptor_errors();
        return;
      end
      "idle_registers": begin
        run_idle_registers();
        return;
      end
      "stale_beats": begin
        run_stale_beats();
        return;
      end
      "back_to_back": begin
        run_back_to_back();
        return;
      end
      default: ;
    endcase
    if (settings.name == "rdcost") begin
      run_rdcost(1'b1);
      return;
    end

    for (int unsigned r = 0; r < settings.reset_midway; r++) begin
      run_job(done, settings.reset_after + $urandom_range(settings.reset_spread));
      if (done) error("job finished before the reset, so the reset was not under traffic");
      $display("reset: %0d bursts outstanding, %0d beats of them sent, job tag %0d",
               axi.pending.size(), axi.pending.size() == 0 ? 0 : axi.pending[0].beat, job.job_tag);
      syn.drop_cut = 1;
      rec.drop_cut = 1;
      reset(2 + $urandom_range(5));

      // First cycle after the reset
      apb.check(apb.RegId, 32'h4459_494D, "ID in the first cycle after reset");
      apb.check(apb.RegStatus, 32'h0, "STATUS after reset");
      syn.beats = 0;
      rec.beats = 0;
    end

    run_job(done);
    if (!done || settings.expect_reject) return;
    check_end(settings.error_beats != 0);
    if (settings.stall_max != 0) begin
      $display("stalls: syntax held off %0d cycles with TVALID high, recon %0d", syn.stalled_valid,
               rec.stalled_valid);
      if (syn.stalled_valid < settings.stall_max || rec.stalled_valid < settings.stall_max) begin
        error("a stream was held off for less than one long stall while it had data to send");
      end
    end
    if (settings.min_pred_busy != 0) check_perf();
    if (settings.counters_test) check_counters();
    if (settings.max_cycles_per_ctu != 0 && job_cycles > longint'(settings.max_cycles_per_ctu) * ctus) begin
      error($sformatf(
            "%0d cycles per CTU, above the target of %0d",
            job_cycles / ctus,
            settings.max_cycles_per_ctu
            ));
    end
    if (settings.error_beats != 0 && axi.errors_injected == 0) begin
      error("no error response was injected");
    end
  endtask

  // ===========================================================================
  // Summed RD cost against the exhaustive search
  // ===========================================================================

  // The design's decisions equal the fast model's when the streams match, so
  // the fast model's summed cost stands for the design's. With the design
  // left out, the same search without pruner modes is printed beside it.
  task run_rdcost(bit with_design);
    string       sources    [4] = '{"testsrc2", "mandelbrot", "smptehdbars", "noise"};
    int unsigned widths     [4] = '{200, 72, 1032, 136};
    int unsigned heights    [4] = '{72, 136, 40, 72};
    int unsigned tiles      [4] = '{1, 1, 4, 1};
    int          qp_list    [4] = '{22, 27, 32, 37};
    longint      fast_sum   [4];
    longint      plain_sum  [4];
    longint      best_sum   [4];
    longint      fast_cost;
    longint      plain_cost;
    longint      best_cost;
    dy_model     exhaustive;
    dy_model     plain;
    bit          done;

    exhaustive        = new(TbCfg);
    exhaustive.search = DyModelExhaustive;
    plain             = new(TbCfg);
    plain.with_pruner = 1'b0;
    foreach (fast_sum[q]) begin
      fast_sum[q]  = 0;
      plain_sum[q] = 0;
      best_sum[q]  = 0;
    end
    if (with_design)
      $display("rdcost: %0d-bit, design bit-exact against the fast model", bit_depth);
    else $display("rdcost: %0d-bit, model only", bit_depth);
    if (model.with_pruner) $display("rdcost: pruner modes on");
    else $display("rdcost: pruner modes off");
    $display("rdcost: %s", rdcost_row("source", "QP", "fast", "no pruner", "exhaustive", "above",
                                      "no pruner"));

    foreach (sources[s]) begin
      settings.source    = sources[s];
      settings.width     = widths[s];
      settings.height    = heights[s];
      settings.tile_cols = tiles[s];
      foreach (qp_list[q]) begin
        settings.pic_qp = qp_list[q];
        if (with_design) begin
          run_job(done);
          if (!done) return;
          check_end(1'b0);
        end else begin
          if (!make_picture() || !make_job(job)) return;
          predict();
        end
        if (model.error != "") begin
          error({"model rejects the descriptor: ", model.error});
          return;
        end
        exhaustive.run(model_picture, model_job);
        plain.run(model_picture, model_job);
        fast_cost  = model.luma_cost + model.chroma_cost;
        plain_cost = plain.luma_cost + plain.chroma_cost;
        best_cost  = exhaustive.luma_cost + exhaustive.chroma_cost;
        fast_sum[q] += fast_cost;
        plain_sum[q] += plain_cost;
        best_sum[q] += best_cost;
        $display("rdcost: %s", rdcost_row(
                 sources[s], $sformatf("%0d", qp_list[q]), $sformatf("%0d", fast_cost),
                 $sformatf("%0d", plain_cost), $sformatf("%0d", best_cost), percent_above(
                 fast_cost, best_cost), percent_above(plain_cost, best_cost)));
      end
    end

    foreach (qp_list[q]) begin
      $display("rdcost: %s", rdcost_row(
               "sum", $sformatf("%0d", qp_list[q]), $sformatf("%0d", fast_sum[q]),
               $sformatf("%0d", plain_sum[q]), $sformatf("%0d", best_sum[q]), percent_above(
               fast_sum[q], best_sum[q]), percent_above(plain_sum[q], best_sum[q])));
      if (fast_sum[q] * 100 > best_sum[q] * 108) begin
        error($sformatf(
              "QP %0d: summed RD cost %0d is more than 8 %% above the exhaustive %0d",
              qp_list[q],
              fast_sum[q],
              best_sum[q]
              ));
      end
    end
  endtask

  function string percent_above(longint cost, longint reference);
    return $sformatf("%0.2f %%", 100.0 * (real'(cost) / real'(reference) - 1.0));
  endfunction

  // Columns padded by hand, because field widths are not applied to every
  // argument type
  function string pad(string text, int width, bit left);
    string spaces = "";
    for (int i = text.len(); i < width; i++) spaces = {spaces, " "};
    return left ? {text, spaces} : {spaces, text};
  endfunction

  function string rdcost_row(string source, string qp, string fast, string plain, string best,
                             string above, string plain_above);
    return {
      pad(source, 12, 1),
      pad(qp, 3, 0),
      pad(fast, 13, 0),
      pad(plain, 13, 0),
      pad(best, 13, 0),
      pad(above, 10, 0),
      pad(plain_above, 10, 0)
    };
  endfunction

  // ===========================================================================
  // Self-test of the sinks and the scoreboard
  // ===========================================================================

  // The model's own beats are played into the sinks. With corrupt set, one
  // in-picture luma sample is flipped, and exactly that beat must be reported.
  task run_replay(virtual dy_tb_axis_src_if syn_vif, virtual dy_tb_axis_src_if rec_vif,
                  bit corrupt);
    dy_tb_replay syn_replay;
    dy_tb_replay rec_replay;
    int unsigned waited;
    if (!settings.select(bit_depth)) begin
      error({"unknown test ", settings.name});
      return;
    end
    if (!make_picture() || !make_job(null)) begin
      error("picture or job could not be made");
      return;
    end
    predict();
    if (model.error != "") begin
      error({"model rejects the descriptor: ", model.error});
      return;
    end
    $display("replay: %s, %s", picture.name, job.describe());
    syn_replay = new(syn_vif);
    rec_replay = new(rec_vif);
    syn_replay.beat = model.syn_beats;
    rec_replay.beat = model.rec_beats;
    if (corrupt) rec_replay.beat[0][2].tdata[0] ^= 1'b1;
    configure_agents();
    ctrl.cb.rst_n <= 1'b0;
    repeat (3) @(ctrl.cb);
    ctrl.cb.rst_n <= 1'b1;
    @(ctrl.cb);
    fork
      syn.run();
      rec.run();
      syn_replay.run();
      rec_replay.run();
    join_none
    waited = 0;
    while (!(syn_replay.empty() && rec_replay.empty()) && waited < 1000000) begin
      @(ctrl.cb);
      waited++;
    end
    repeat (10) @(ctrl.cb);
    if (!syn.idle() || !rec.idle()) error("a stream packet is still open after the replay");
    if (scoreboard.expected_left() != 0) begin
      error($sformatf("%0d expected packets never arrived", scoreboard.expected_left()));
    end
    scoreboard.cross_check();
    if (corrupt) begin
      if (scoreboard.mismatched_beats == 1 && scoreboard.errors == 1) begin
        $display("replay: the flipped sample was reported, as it must be");
        scoreboard.errors = 0;
      end else begin
        error($sformatf(
              "flipped sample gave %0d differing beats and %0d scoreboard errors",
              scoreboard.mismatched_beats,
              scoreboard.errors
              ));
      end
    end
  endtask

  function void report();
    int unsigned total;
    total = total_errors();
    $display("%s", axi.summary());
    $display("streams: syntax %0d beats %0d packets, recon %0d beats %0d packets, %0d cut",
             syn.beats, syn.packets, rec.beats, rec.packets, syn.cut_packets + rec.cut_packets);
    if (scoreboard != null) $display("scoreboard: %s", scoreboard.summary());
    if (ctus != 0 && job_done) begin
      $display("performance: %0d cycles for %0d CTUs, %0d cycles per CTU", job_cycles, ctus,
               job_cycles / ctus);
    end
    foreach (perf_lines[i]) $display("%s", perf_lines[i]);
    if (model_only) begin
      $display("TEST %s MODEL ONLY: %0d errors", settings.name, total);
      return;
    end
    $display("TEST %s %s: %0d errors", settings.name, total == 0 ? "PASSED" : "FAILED", total);
  endfunction

  function int unsigned total_errors();
    return errors + apb.errors + axi.errors + syn.errors + rec.errors
         + (scoreboard == null ? 0 : scoreboard.errors + scoreboard.records.errors) + apb.vif.failures + axi.vif.failures
         + syn.vif.failures + rec.vif.failures;
  endfunction

endclass
