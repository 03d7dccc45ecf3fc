// =============================================================================
// dy_unit_pruner_tb.sv : mode pruner unit testbench
// =============================================================================

module dy_unit_pruner_tb;

  import dy_pkg::*;
  import dy_model_pkg::*;

`ifdef DY_VARIANT_10B
  localparam dy_cfg_t Cfg = DyCfg10bit;
`else
  localparam dy_cfg_t Cfg = DyCfg8bit;
`endif

  localparam int BitDepth = Cfg.BitDepth;
  localparam int WordWidth = MdWordSamples * BitDepth;
  localparam int MaxSample = (1 << BitDepth) - 1;
  localparam int ReadLatency = 2;
  localparam int Watchdog = 20000;

  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ===========================================================================
  // Design
  // ===========================================================================

  logic                          start;
  logic                          claim_ready;
  logic                          claim_valid;
  dy_tile_t                      claim_tile;
  logic          [          3:0] claim_width8;
  logic          [          3:0] claim_height8;
  logic                          wr_valid;
  logic          [          6:0] wr_addr;
  logic          [WordWidth-1:0] wr_data;
  logic                          filled;
  logic          [ NumTiles-1:0] ctu_ready;
  logic          [ NumTiles-1:0] ctu_done;
  logic                          rd_valid;
  dy_prune_rd_t                  rd;
  dy_prune_rsp_t                 rd_rsp;

  dy_pruner #(
      .Cfg     (Cfg),
      .rd_req_t(dy_prune_rd_t),
      .rd_rsp_t(dy_prune_rsp_t)
  ) u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .start_i        (start),
      .claim_ready_o  (claim_ready),
      .claim_valid_i  (claim_valid),
      .claim_tile_i   (claim_tile),
      .claim_width8_i (claim_width8),
      .claim_height8_i(claim_height8),
      .wr_valid_i     (wr_valid),
      .wr_addr_i      (wr_addr),
      .wr_data_i      (wr_data),
      .filled_i       (filled),
      .ctu_ready_o    (ctu_ready),
      .ctu_done_i     (ctu_done),
      .rd_valid_i     (rd_valid),
      .rd_i           (rd),
      .rd_rsp_o       (rd_rsp)
  );

  // ===========================================================================
  // Job state
  // ===========================================================================

  typedef struct {
    int tile;
    int ctu_x;
    int ctu_y;
    int width8;
    int height8;
  } ctu_t;

  typedef struct {
    longint        due;
    dy_prune_rsp_t expected;
    int            tile;
    int            x;
    int            y;
  } read_t;

  // Stimulus knobs, set per test
  int              claim_gap;  // percent of cycles a due claim waits
  int              write_gap;  // percent of cycles without a word
  int              read_gap;  // percent of cycles without a read
  int              done_wait;  // largest wait before a done pulse
  bit              shuffle_words;

  dy_model_picture pic;
  dy_model_pruner  model;
  ctu_t            ctus                                              [       $];
  int              claim_next;
  int              claimed                                           [       $];
  int              tile_queue                                        [NumTiles] [$];

  // Writer
  int              write_ctu;
  int              words                                             [       $];
  int              fill_wait;

  // Reader, per tile
  int              positions                                         [NumTiles] [$];
  bit              reads_listed                                      [NumTiles];
  int              done_count                                        [NumTiles];
  bit              done_last                                         [NumTiles];
  bit              ready_last                                        [NumTiles];
  read_t           reads                                             [       $];
  dy_prune_rsp_t   last_answer;
  bit              answer_seen;

  longint          tick;
  longint          progress;
  int              ctus_done;
  int              errors;
  longint          checked;
  longint          first_claim;
  longint          last_ready;

  function automatic void fail(string text);
    errors++;
    if (errors <= 20) $display("ERROR: %s", text);
  endfunction

  // ===========================================================================
  // Pictures
  // ===========================================================================

  function automatic bit load_case(string name, int width, int height);
    string suffix = (BitDepth > 8) ? "10b" : "8b";
    string path;
    path = $sformatf("dv/tests/cases/%s_%0dx%0d_%s.yuv", name, width, height, suffix);
    pic  = new(width, height, BitDepth);
    if (!pic.load_yuv(path)) begin
      fail({"cannot read ", path});
      return 0;
    end
    $display("picture %s", path);
    return 1;
  endfunction

  // One pattern per 32x32 region: edges, diagonals, flat and full-scale
  // regions, alternating columns, and ramps against every angle step
  function automatic void directed_picture(int width, int height);
    int pattern;
    int a;
    int b;
    int base;
    int value;
    int scale = 1 << (BitDepth - 8);
    int slope[9] = '{1, 2, 5, 9, 13, 17, 21, 26, 32};

    pic = new(width, height, BitDepth);
    for (int y = 0; y < height; y++) begin
      for (int x = 0; x < width; x++) begin
        int lx = x % 32;
        int ly = y % 32;
        pattern = (y / 32) * ((width + 31) / 32) + x / 32;
        base = 120 * scale;
        case (pattern % 46)
          0:  value = (ly < 16) ? 40 * scale : 200 * scale;
          1:  value = (lx < 16) ? 40 * scale : 200 * scale;
          2:  value = (lx + ly >= 32) ? 200 * scale : 40 * scale;
          3:  value = (lx > ly) ? 200 * scale : 40 * scale;
          4:  value = 77 * scale;
          5:  value = MaxSample;
          6:  value = 0;
          7:  value = (lx % 2) * MaxSample;
          8:  value = ((lx / 2) % 2) * MaxSample;
          9:  value = ((ly / 2) % 2) * MaxSample;
          10: value = ((lx + ly) % 2) * MaxSample;
          11: value = (((lx / 4) + (ly / 4)) % 2) * MaxSample;
          default: begin
            // Ramps of 34 kinds in four quadrants of slope pairs
            int k = pattern % 46 - 12;
            if (k < 9) begin
              a = slope[k];
              b = 32;
            end else if (k < 18) begin
              a = -slope[k-9];
              b = 32;
            end else if (k < 26) begin
              a = 32;
              b = slope[k-18];
            end else begin
              a = 32;
              b = -slope[k-26];
            end
            // Steps of a quarter of a level at 8 bits keep the ramp in range
            value = (BitDepth > 8) ? 512 + a * (lx - 16) / 2 + b * (ly - 16) / 2 :
                128 + (a * (lx - 16) + b * (ly - 16)) / 8;
          end
        endcase
        pic.set(0, x, y, dy_model_lib::clip3(0, MaxSample, value));
      end
    end
    $display("picture directed %0dx%0d", width, height);
  endfunction

  // Noise, flat blocks and ramps mixed per 8x8 block
  function automatic void random_picture(int width, int height);
    int kind;
    int value;
    int amplitude;
    pic = new(width, height, BitDepth);
    for (int by = 0; by < height; by += 8) begin
      for (int bx = 0; bx < width; bx += 8) begin
        kind = $urandom_range(5);
        amplitude = $urandom_range(MaxSample);
        value = $urandom_range(MaxSample);
        for (int y = by; y < by + 8; y++) begin
          for (int x = bx; x < bx + 8; x++) begin
            case (kind)
              0: pic.set(0, x, y, value);
              1: pic.set(0, x, y, $urandom_range(MaxSample));
              2:
              pic.set(0, x, y, dy_model_lib::clip3(
                      0, MaxSample, value + $urandom_range(amplitude / 16) - amplitude / 32));
              3: pic.set(0, x, y, (x * (1 + kind) + y * (value % 7)) % (MaxSample + 1));
              4: pic.set(0, x, y, ((x + y) % 2) * MaxSample);
              default: pic.set(0, x, y, (y * 3 + x * (value % 5)) % (MaxSample + 1));
            endcase
          end
        end
      end
    end
    $display("picture random %0dx%0d", width, height);
  endfunction

  // ===========================================================================
  // CTU list and expected modes
  // ===========================================================================

  // CTUs of each tile in raster order, claimed round-robin over the tiles
  // as the fetch does
  function automatic void plan_job(int tiles);
    int cols = (pic.width + 63) / 64;
    int rows = (pic.height + 63) / 64;
    int next[NumTiles][$];
    ctu_t ctu;
    bit any;

    ctus.delete();
    for (int t = 0; t < tiles; t++) begin
      for (int row = 0; row < rows; row++) begin
        for (int col = t * cols / tiles; col < (t + 1) * cols / tiles; col++) begin
          ctu.tile    = t;
          ctu.ctu_x   = col;
          ctu.ctu_y   = row;
          ctu.width8  = ((pic.width - 64 * col) >= 64) ? 8 : (pic.width - 64 * col) / 8;
          ctu.height8 = ((pic.height - 64 * row) >= 64) ? 8 : (pic.height - 64 * row) / 8;
          next[t].push_back(ctus.size());
          ctus.push_back(ctu);
        end
      end
    end

    // Claim order, kept in the order of the list by permuting indices
    begin
      ctu_t ordered[$];
      do begin
        any = 0;
        for (int t = 0; t < tiles; t++) begin
          if (next[t].size() == 0) continue;
          ordered.push_back(ctus[next[t].pop_front()]);
          any = 1;
        end
      end while (any);
      ctus = ordered;
    end

    model = new;
    model.run(pic);
  endfunction

  function automatic dy_prune_rsp_t expected_modes(int x, int y);
    dy_prune_rsp_t answer = '0;
    int mode[2];
    bit valid[2];
    for (int level = 0; level < NumPruneLevels; level++) begin
      model.modes(x, y, 8 << level, mode, valid);
      answer.blk[level].valid   = {valid[1], valid[0]};
      answer.blk[level].mode[0] = dy_mode_t'(mode[0]);
      answer.blk[level].mode[1] = dy_mode_t'(mode[1]);
    end
    return answer;
  endfunction

  // Modes are compared only where they are valid
  function automatic bit same_modes(dy_prune_rsp_t want, dy_prune_rsp_t got);
    for (int level = 0; level < NumPruneLevels; level++) begin
      if (want.blk[level].valid != got.blk[level].valid) return 0;
      for (int k = 0; k < 2; k++) begin
        if (want.blk[level].valid[k] && want.blk[level].mode[k] != got.blk[level].mode[k]) return 0;
      end
    end
    return 1;
  endfunction

  function automatic string describe(dy_prune_rsp_t answer);
    string text = "";
    string names[3] = '{"8x8", "16x16", "32x32"};
    for (int level = 0; level < NumPruneLevels; level++) begin
      text = {
        text,
        $sformatf(
            " %s %0d/%b %0d/%b",
            names[level],
            answer.blk[level].mode[0],
            answer.blk[level].valid[0],
            answer.blk[level].mode[1],
            answer.blk[level].valid[1]
        )
      };
    end
    return text;
  endfunction

  // ===========================================================================
  // Cycle step
  // ===========================================================================

  function automatic logic [WordWidth-1:0] word_of(ctu_t ctu, int address);
    logic [WordWidth-1:0] data = '0;
    int x0 = 64 * ctu.ctu_x + 8 * (address % 8);
    int y0 = 64 * ctu.ctu_y + 4 * (address / 8);
    for (int s = 0; s < MdWordSamples; s++) begin
      data[s*BitDepth+:BitDepth] = BitDepth'(pic.get(0, x0 + s % 8, y0 + s / 8));
    end
    return data;
  endfunction

  function automatic void start_writing(int index);
    int swap;
    int pick;
    write_ctu = index;
    words.delete();
    for (int group = 0; group < 2 * ctus[index].height8; group++) begin
      for (int column = 0; column < ctus[index].width8; column++)
      words.push_back(8 * group + column);
    end
    if (shuffle_words) begin
      for (int i = words.size() - 1; i > 0; i--) begin
        pick        = $urandom_range(i);
        swap        = words[i];
        words[i]    = words[pick];
        words[pick] = swap;
      end
    end
    fill_wait = -1;
  endfunction

  // Outputs are sampled as they were before the edge, and inputs change
  // after it
  task automatic step();
    int                  candidates[$];
    int                  tile;
    int                  pick;
    ctu_t                ctu;
    logic [NumTiles-1:0] done_next;

    tick++;

    // Claim
    if (claim_valid && claim_ready) begin
      if (first_claim < 0) first_claim = tick;
      claimed.push_back(claim_next);
      tile_queue[ctus[claim_next].tile].push_back(claim_next);
      claim_next++;
      progress = tick;
    end
    if (claim_next < ctus.size() && (claim_valid || $urandom_range(99) >= claim_gap)) begin
      ctu = ctus[claim_next];
      claim_valid   <= 1'b1;
      claim_tile    <= dy_tile_t'(ctu.tile);
      claim_width8  <= 4'(ctu.width8);
      claim_height8 <= 4'(ctu.height8);
    end else begin
      claim_valid <= 1'b0;
    end

    // Words of the oldest claim, then its fill pulse
    wr_valid <= 1'b0;
    filled   <= 1'b0;
    if (write_ctu < 0 && claimed.size() > 0) start_writing(claimed.pop_front());
    if (write_ctu >= 0) begin
      if (words.size() > 0 && $urandom_range(99) >= write_gap) begin
        wr_valid <= 1'b1;
        wr_addr  <= 7'(words[0]);
        wr_data  <= word_of(ctus[write_ctu], words[0]);
        void'(words.pop_front());
        progress = tick;
        if (words.size() == 0) fill_wait = $urandom_range(3);
      end else if (words.size() == 0) begin
        if (fill_wait > 0) fill_wait--;
      end
      if (words.size() == 0 && fill_wait == 0) begin
        filled <= 1'b1;
        write_ctu = -1;
      end
    end

    // Ready may rise at any time but falls only on a done pulse
    for (int t = 0; t < NumTiles; t++) begin
      if (done_last[t]) begin
        done_last[t]  = 0;
        ready_last[t] = 0;
        continue;
      end
      if (ready_last[t] && !ctu_ready[t])
        fail($sformatf("tile %0d: ctu_ready fell without done", t));
      if (ctu_ready[t] && tile_queue[t].size() == 0)
        fail($sformatf("tile %0d: ctu_ready with no CTU claimed", t));
      if (ctu_ready[t] && !ready_last[t]) last_ready = tick;
      ready_last[t] = ctu_ready[t] && tile_queue[t].size() > 0;
      if (ready_last[t] && !reads_listed[t]) begin
        ctu = ctus[tile_queue[t][0]];
        for (int y4 = 0; y4 < 2 * ctu.height8; y4++) begin
          for (int x4 = 0; x4 < 2 * ctu.width8; x4++) positions[t].push_back(16 * y4 + x4);
        end
        for (int i = positions[t].size() - 1; i > 0; i--) begin
          pick               = $urandom_range(i);
          tile               = positions[t][i];
          positions[t][i]    = positions[t][pick];
          positions[t][pick] = tile;
        end
        reads_listed[t] = 1;
        done_count[t]   = -1;
      end
    end

    // One read per cycle, from a ready tile with positions left
    rd_valid <= 1'b0;
    done_next = '0;
    for (int t = 0; t < NumTiles; t++) begin
      if (ready_last[t] && positions[t].size() > 0) candidates.push_back(t);
    end
    if (candidates.size() > 0 && $urandom_range(99) >= read_gap) begin
      read_t request;
      tile = candidates[$urandom_range(candidates.size()-1)];
      ctu = ctus[tile_queue[tile][0]];
      request.tile = tile;
      request.x = 64 * ctu.ctu_x + 4 * (positions[tile][0] % 16);
      request.y = 64 * ctu.ctu_y + 4 * (positions[tile][0] / 16);
      request.expected = expected_modes(request.x, request.y);
      request.due = tick + ReadLatency + 1;
      rd_valid <= 1'b1;
      rd <= '{
          tile: dy_tile_t'(tile),
          x4: dy_pos_t'(positions[tile][0] % 16),
          y4: dy_pos_t'(positions[tile][0] / 16)
      };
      void'(positions[tile].pop_front());
      reads.push_back(request);
      if (positions[tile].size() == 0) done_count[tile] = $urandom_range(done_wait);
    end

    // Done once every position was read, possibly with the last read
    for (int t = 0; t < NumTiles; t++) begin
      if (!ready_last[t] || !reads_listed[t] || positions[t].size() > 0 || done_count[t] < 0)
        continue;
      if (done_count[t] > 0) begin
        done_count[t]--;
        continue;
      end
      done_next[t] = 1'b1;
      done_last[t] = 1;
      reads_listed[t] = 0;
      void'(tile_queue[t].pop_front());
      ctus_done++;
      progress = tick;
    end
    ctu_done <= done_next;

    // Answers two cycles after the request, held until the next one
    if (reads.size() > 0 && reads[0].due == tick) begin
      checked++;
      if (!same_modes(reads[0].expected, rd_rsp)) begin
        fail($sformatf(
             "tile %0d position (%0d,%0d):%s, expected%s",
             reads[0].tile,
             reads[0].x,
             reads[0].y,
             describe(
                 rd_rsp
             ),
             describe(
                 reads[0].expected
             )
             ));
      end
      last_answer = rd_rsp;
      answer_seen = 1;
      void'(reads.pop_front());
    end else if (answer_seen && rd_rsp != last_answer) begin
      fail("rd_rsp_o changed between answers");
      last_answer = rd_rsp;
    end
  endtask

  // ===========================================================================
  // Jobs
  // ===========================================================================

  task automatic reset_state();
    claimed.delete();
    reads.delete();
    for (int t = 0; t < NumTiles; t++) begin
      tile_queue[t].delete();
      positions[t].delete();
      reads_listed[t] = 0;
      done_count[t]   = -1;
      done_last[t]    = 0;
      ready_last[t]   = 0;
    end
    claim_next  = 0;
    write_ctu   = -1;
    fill_wait   = -1;
    ctus_done   = 0;
    answer_seen = 0;
    first_claim = -1;
    claim_valid <= 1'b0;
    wr_valid    <= 1'b0;
    filled      <= 1'b0;
    rd_valid    <= 1'b0;
    ctu_done    <= '0;
  endtask

  // Runs the picture as one job. With stop_after set, returns once that
  // many CTUs are done.
  task automatic run_job(int tiles, int stop_after = 0);
    plan_job(tiles);
    reset_state();
    @(posedge clk);
    start <= 1'b1;
    @(posedge clk);
    start <= 1'b0;
    progress = tick;
    while (ctus_done < ctus.size() || reads.size() > 0) begin
      @(posedge clk);
      step();
      if (stop_after != 0 && ctus_done >= stop_after) break;
      if (tick - progress > Watchdog) begin
        fail($sformatf(
             "watchdog: %0d of %0d CTUs claimed, %0d done, no progress for %0d cycles",
             claim_next,
             ctus.size(),
             ctus_done,
             Watchdog
             ));
        break;
      end
    end

    // The last pulses last one cycle
    @(posedge clk);
    claim_valid <= 1'b0;
    wr_valid    <= 1'b0;
    filled      <= 1'b0;
    rd_valid    <= 1'b0;
    ctu_done    <= '0;
    if (stop_after == 0 && first_claim >= 0) begin
      $display("job of %0d CTUs in %0d tiles: %0d cycles from the first claim to the last ready",
               ctus.size(), tiles, last_ready - first_claim);
    end
  endtask

  task automatic quiesce();
    claim_valid <= 1'b0;
    wr_valid    <= 1'b0;
    filled      <= 1'b0;
    rd_valid    <= 1'b0;
    ctu_done    <= '0;
    repeat (ReadLatency + 2) @(posedge clk);
  endtask

  function automatic void knobs(int claim, int write, int read, int done, bit shuffle);
    claim_gap     = claim;
    write_gap     = write;
    read_gap      = read;
    done_wait     = done;
    shuffle_words = shuffle;
  endfunction

  // ===========================================================================
  // Tests
  // ===========================================================================

  task automatic run_cases();
    string names[10] = '{
        "testsrc2",
        "mandelbrot",
        "smptehdbars",
        "noise",
        "edges",
        "edges",
        "flatmix",
        "saturated_full",
        "saturated_alternate",
        "saturated"
    };
    int widths[10] = '{200, 72, 1032, 136, 104, 72, 168, 72, 136, 64};
    int heights[10] = '{72, 136, 40, 72, 56, 112, 72, 40, 72, 64};
    int tiles[10] = '{1, 1, 4, 2, 1, 1, 2, 1, 2, 1};
    foreach (names[i]) begin
      if (names[i] == "saturated" && BitDepth == 8) continue;
      if (!load_case(names[i], widths[i], heights[i])) continue;
      run_job(tiles[i]);
    end
  endtask

  initial begin
    string test;
    int    seed;
    if (!$value$plusargs("TEST=%s", test)) test = "cases";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors        = 0;
    checked       = 0;
    tick          = 0;
    last_ready    = 0;
    start         = 1'b0;
    claim_valid   = 1'b0;
    claim_tile    = '0;
    claim_width8  = '0;
    claim_height8 = '0;
    wr_valid      = 1'b0;
    wr_addr       = '0;
    wr_data       = '0;
    filled        = 1'b0;
    ctu_done      = '0;
    rd_valid      = 1'b0;
    rd            = '0;
    rst_n         = 1'b1;
    #1 rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);

    case (test)
      // Case pictures with light gaps
      "cases": begin
        knobs(10, 10, 20, 4, 1'b0);
        run_cases();
      end

      // One pattern per region, in one and in four tiles
      "directed": begin
        knobs(0, 0, 0, 0, 1'b0);
        directed_picture(232, 176);
        run_job(1);
        knobs(20, 20, 30, 8, 1'b1);
        directed_picture(520, 72);
        run_job(4);
      end

      // Random sizes, content, tiles and gaps
      "random": begin
        for (int job = 0; job < 6; job++) begin
          knobs($urandom_range(50), $urandom_range(50), $urandom_range(60), $urandom_range(40),
                1'($urandom_range(1)));
          random_picture(8 * $urandom_range(40, 1), 8 * $urandom_range(24, 1));
          run_job($urandom_range(4, 1));
        end
      end

      // Slow consumers hold both banks of every tile, so claims back up
      "stall": begin
        knobs(0, 0, 70, 300, 1'b1);
        if (load_case("smptehdbars", 1032, 40)) run_job(4);
        knobs(0, 60, 0, 0, 1'b1);
        if (load_case("noise", 136, 72)) run_job(3);
      end

      // Start empties both stores with CTUs still held, then a whole job
      "restart": begin
        knobs(0, 0, 50, 20, 1'b0);
        if (load_case("testsrc2", 200, 72)) run_job(2, 3);
        quiesce();
        start <= 1'b1;
        @(posedge clk);
        start <= 1'b0;
        repeat (2) @(posedge clk);
        if (ctu_ready != '0) fail($sformatf("ctu_ready %b after start", ctu_ready));
        knobs(10, 10, 10, 4, 1'b1);
        if (load_case("mandelbrot", 72, 136)) run_job(1);
      end

      // Reset under traffic, a first access right after it, then a whole job
      "reset": begin
        knobs(5, 5, 20, 4, 1'b1);
        if (load_case("noise", 136, 72)) run_job(2, 2);
        rst_n <= 1'b0;
        reset_state();
        repeat (3) @(posedge clk);
        rst_n <= 1'b1;
        @(posedge clk);
        if (ctu_ready != '0) fail($sformatf("ctu_ready %b after reset", ctu_ready));
        knobs(5, 5, 20, 4, 1'b1);
        if (load_case("testsrc2", 200, 72)) run_job(3);
      end

      default: fail({"unknown test ", test});
    endcase

    $display("%0d reads checked", checked);
    if (checked == 0) fail("no read was checked");
    $display("TEST %s %s: %0d errors", test, errors == 0 ? "PASSED" : "FAILED", errors);
    if (errors != 0) $fatal(1, "test %s failed", test);
    $finish;
  end

endmodule
