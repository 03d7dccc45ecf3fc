// =============================================================================
// dy_unit_rdo_tb.sv : RDO datapath unit testbench
// =============================================================================

module dy_unit_rdo_tb;

  import dy_pkg::*;
  import dy_model_pkg::*;

`ifdef DY_VARIANT_10B
  localparam dy_cfg_t Cfg = DyCfg10bit;
`else
  localparam dy_cfg_t Cfg = DyCfg8bit;
`endif

  localparam int BitDepth = Cfg.BitDepth;
  localparam int QpBdOffset = 6 * (BitDepth - 8);
  localparam int OrigLatency = 2;
  localparam int Watchdog = 20000;
  localparam int Dr10Margin = 8;
  localparam int Dr10BeatLimit = 12;  // lone 4x4, request to data beat
  localparam int Dr10Limit = 14;  // lone 4x4, request to response

  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ===========================================================================
  // Design
  // ===========================================================================

  dy_weights_t            weights;
  logic                   pred_wr_valid;
  dy_pred_wr_t            pred_wr;
  logic                   req_valid;
  logic                   req_ready;
  dy_rdo_req_t            req;
  logic                   side_valid;
  dy_rdo_req_t            side_req;
  logic             [1:0] port_valid;
  logic             [1:0] port_ready;
  dy_rdo_req_t      [1:0] port_req;
  logic             [1:0] orig_req_valid;
  dy_rdo_orig_req_t [1:0] orig_req;
  dy_rdo_orig_rsp_t [1:0] orig_rsp;
  logic             [1:0] data_valid;
  dy_rdo_data_t     [1:0] data;
  logic             [1:0] rsp_valid;
  dy_rdo_rsp_t      [1:0] rsp;

  dy_rdo #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .weights_i       (weights),
      .pred_wr_valid_i (pred_wr_valid),
      .pred_wr_i       (pred_wr),
      .req_valid_i     (port_valid),
      .req_ready_o     (port_ready),
      .req_i           (port_req),
      .orig_req_valid_o(orig_req_valid),
      .orig_req_o      (orig_req),
      .orig_rsp_i      (orig_rsp),
      .data_valid_o    (data_valid),
      .data_o          (data),
      .rsp_valid_o     (rsp_valid),
      .rsp_o           (rsp)
  );

  // Requests go to the port of their lane. The side request drives the large
  // port alone, so that dr20 can hold it there while a 4x4 uses the small port.
  always_comb begin
    port_valid[0] = req_valid && !is_large(req);
    port_valid[1] = (req_valid && is_large(req)) || side_valid;
    port_req[0]   = req;
    port_req[1]   = side_valid ? side_req : req;
    req_ready     = is_large(req) ? port_ready[1] && !side_valid : port_ready[0];
  end

  // ===========================================================================
  // RDO original store, fixed latency 2
  // ===========================================================================

  // Current CTU of each tile, luma 64x64 and chroma 32x32
  int                     orig_luma      [   NumTiles] [64*64];
  int                     orig_chroma    [   NumTiles] [    2] [32*32];
  dy_rdo_orig_req_t [1:0] orig_pipe      [OrigLatency];
  logic             [1:0] orig_pipe_valid[OrigLatency];
  int                     errors;
  bit                     verbose;

  always_ff @(posedge clk) begin
    orig_pipe[0]       <= orig_req;
    orig_pipe_valid[0] <= orig_req_valid;
    for (int i = 1; i < OrigLatency; i++) begin
      orig_pipe[i]       <= orig_pipe[i-1];
      orig_pipe_valid[i] <= orig_pipe_valid[i-1];
    end
  end

  function automatic dy_rdo_orig_rsp_t orig_block(dy_rdo_orig_req_t request);
    dy_rdo_orig_rsp_t answer;
    int x0;
    int y0;
    x0 = 4 * int'(request.x4);
    y0 = 4 * int'(request.y4);
    for (int i = 0; i < LaneSamples; i++) begin
      if (request.plane == PlaneY) begin
        answer.samples[i] = SampleWidth'(orig_luma[request.tile][(y0+i/4)*64+x0+i%4]);
      end else begin
        answer.samples[i] = SampleWidth'(orig_chroma[request.tile][request.plane == PlaneCb ? 0 : 1]
                                                    [((y0+i/4)%32)*32+(x0+i%4)%32]);
      end
    end
    return answer;
  endfunction

  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      orig_rsp[lane] = orig_pipe_valid[OrigLatency-1][lane] ?
          orig_block(orig_pipe[OrigLatency-1][lane]) : '0;
    end
  end

  // ===========================================================================
  // Expected results
  // ===========================================================================

  typedef struct {
    dy_rdo_req_t     request;
    int              n;
    dy_model_blk_t   scanned;
    dy_model_blk_t   recon;
    longint          sse;
    int              bits;
    longint          cost;
    bit              cbf;
    longint unsigned issued;
    longint unsigned last_beat;
    bit              recon_seen[64];
    int              beats_seen;
  } expect_t;

  expect_t pending[$];
  longint unsigned cycle;
  longint unsigned last_progress;
  int checked;
  int lane_latency[2][$];  // small and large lanes
  int beat_latency[2][$];  // to the last data beat
  longint unsigned lane_first[2];  // first and last beat of a window
  longint unsigned lane_last[2];
  int lane_beats[2];

  always_ff @(posedge clk) cycle <= cycle + 1;

  function automatic bit same_tag(dy_rdo_req_t a, dy_tile_t tile, dy_plane_e plane,
                                  dy_level_t level, dy_pos_t x4, dy_pos_t y4, logic cand,
                                  dy_epoch_t epoch);
    return a.tile == tile && a.plane == plane && a.level == level && a.x4 == x4 && a.y4 == y4
        && a.rdo_cand == cand && a.epoch == epoch;
  endfunction

  function automatic int find(dy_tile_t tile, dy_plane_e plane, dy_level_t level, dy_pos_t x4,
                              dy_pos_t y4, logic cand, dy_epoch_t epoch);
    foreach (pending[i]) begin
      if (same_tag(pending[i].request, tile, plane, level, x4, y4, cand, epoch)) return i;
    end
    return -1;
  endfunction

  function automatic void fail(string text);
    errors++;
    if (errors <= 200) $display("ERROR: %s", text);
  endfunction

  // Data beats: recon samples 16*beat to 16*beat+15 in raster order and
  // levels at scan positions 16*beat to 16*beat+15, both in one beat
  function automatic void take_data(int lane, dy_rdo_data_t beat);
    int index;
    int position;
    begin
      last_progress = cycle;
      if (lane_beats[lane] == 0) lane_first[lane] = cycle;
      lane_last[lane] = cycle;
      lane_beats[lane]++;
      index = find(beat.tile, beat.plane, beat.level, beat.x4, beat.y4, beat.rdo_cand, beat.epoch);
      if (index < 0) begin
        fail($sformatf(
             "data beat with no matching request (tile %0d plane %0d level %0d at %0d,%0d)",
             beat.tile,
             beat.plane,
             beat.level,
             beat.x4,
             beat.y4
             ));
      end else if (is_large(pending[index].request) != (lane == 1)) begin
        fail($sformatf("%0dx%0d beat on the wrong lane port", pending[index].n, pending[index].n));
      end else if (int'(beat.beat) * 16 >= pending[index].n * pending[index].n) begin
        fail($sformatf(
             "data beat %0d beyond a %0dx%0d TU", beat.beat, pending[index].n, pending[index].n));
      end else begin
        for (int i = 0; i < LaneSamples; i++) begin
          position = 16 * int'(beat.beat) + i;
          if ($signed(beat.coef[i]) != pending[index].scanned[position]) begin
            fail($sformatf(
                 "%0d: tile %0d at (%0d,%0d) %0dx%0d QP' %0d: level at scan position %0d is %0d, expected %0d",
                 cycle,
                 beat.tile,
                 4 * beat.x4,
                 4 * beat.y4,
                 pending[index].n,
                 pending[index].n,
                 pending[index].request.qp_prime,
                 position,
                 int'($signed(
                     beat.coef[i]
                 )),
                 pending[index].scanned[position]
                 ));
            break;
          end
          if (int'(beat.recon[i]) != pending[index].recon[position]) begin
            fail($sformatf(
                 "%0d: tile %0d at (%0d,%0d) %0dx%0d QP' %0d: recon sample %0d is %0d, expected %0d",
                 cycle,
                 beat.tile,
                 4 * beat.x4,
                 4 * beat.y4,
                 pending[index].n,
                 pending[index].n,
                 pending[index].request.qp_prime,
                 position,
                 beat.recon[i],
                 pending[index].recon[position]
                 ));
            break;
          end
        end
        if (pending[index].recon_seen[beat.beat]) begin
          fail($sformatf("%0dx%0d: beat %0d twice", pending[index].n, pending[index].n, beat.beat));
        end
        pending[index].recon_seen[beat.beat] = 1;
        pending[index].beats_seen++;
        pending[index].last_beat = cycle;
      end
    end
  endfunction

  function automatic void take_rsp(int lane, dy_rdo_rsp_t rsp);
    int      index;
    expect_t entry;
    int      beats;
    begin
      last_progress = cycle;
      index = find(rsp.tile, rsp.plane, rsp.level, rsp.x4, rsp.y4, rsp.rdo_cand, rsp.epoch);
      if (index < 0) begin
        fail("response with no matching request");
      end else begin
        entry = pending[index];
        pending.delete(index);
        checked++;
        if (is_large(entry.request) != (lane == 1)) fail("response on the wrong lane port");
        beats = entry.n * entry.n / 16;
        if (rsp.sse != dy_sse_t'(entry.sse) || rsp.bits != dy_bits_t'(entry.bits)
            || rsp.cost != dy_cost_t'(entry.cost) || rsp.cbf != entry.cbf) begin
          fail($sformatf(
               {
                 "%0dx%0d plane %0d QP' %0d mode %0d: SSE %0d bits %0d J %0d cbf %0d, ",
                 "expected %0d %0d %0d %0d"
               },
               entry.n,
               entry.n,
               entry.request.plane,
               entry.request.qp_prime,
               entry.request.mode,
               rsp.sse,
               rsp.bits,
               rsp.cost,
               rsp.cbf,
               entry.sse,
               entry.bits,
               entry.cost,
               entry.cbf
               ));
        end
        for (int b = 0; b < beats; b++) begin
          if (!entry.recon_seen[b]) begin
            fail($sformatf("%0dx%0d: beat %0d missing before the response", entry.n, entry.n, b));
            break;
          end
        end
        if (entry.beats_seen > beats) fail("more beats than the TU holds");
        lane_latency[lane].push_back(int'(cycle - entry.issued));
        beat_latency[lane].push_back(int'(entry.last_beat - entry.issued));
      end
    end
  endfunction

  // Beats before the responses of the same cycle
  always @(posedge clk) begin
    for (int lane = 0; lane < 2; lane++) begin
      if (rst_n && data_valid[lane]) take_data(lane, data[lane]);
    end
    for (int lane = 0; lane < 2; lane++) begin
      if (rst_n && rsp_valid[lane]) take_rsp(lane, rsp[lane]);
    end
  end

  function automatic bit is_large(dy_rdo_req_t request);
    return request.plane == PlaneY ? request.level >= Level16 : request.level >= Level8;
  endfunction

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  dy_model_blk_t pred_block;

  // Luma 4x4 list entries 2k and 2k + 1 of each tile share one write beat,
  // so the last prediction of both is kept here. With hold_quad set, the
  // beat is left for write_quads.
  int quad_pred[NumTiles][MaxCand/2][PredSamples];
  bit hold_quad;

  // One write beat for each given tile and pair, back to back
  task automatic write_quads(int tiles[$], int pairs[$]);
    foreach (tiles[k]) begin
      pred_wr_valid <= 1'b1;
      pred_wr.tile  <= dy_tile_t'(tiles[k]);
      pred_wr.plane <= PlaneY;
      pred_wr.level <= Level4;
      pred_wr.cand  <= dy_cand_idx_t'(2 * pairs[k]);
      pred_wr.beat  <= '0;
      pred_wr.pair  <= 1'b1;
      pred_wr.kind  <= PassRmd;
      for (int i = 0; i < PredSamples; i++) begin
        pred_wr.samples[i] <= SampleWidth'(quad_pred[tiles[k]][pairs[k]][i]);
      end
      @(posedge clk);
    end
    pred_wr_valid <= 1'b0;
    @(posedge clk);
  endtask

  // Prediction into the buffer slot, 32 samples a beat in raster order
  task automatic write_pred(dy_tile_t tile, dy_plane_e plane, dy_level_t level, int n,
                            dy_cand_idx_t slot);
    int beats;
    if (plane == PlaneY && n == 4) begin
      for (int i = 0; i < 16; i++) quad_pred[tile][slot/2][16*(slot%2)+i] = pred_block[i];
      if (!hold_quad) write_quads('{int'(tile)}, '{int'(slot / 2)});
      return;
    end
    beats = (n * n + PredSamples - 1) / PredSamples;
    for (int b = 0; b < beats; b++) begin
      pred_wr_valid <= 1'b1;
      pred_wr.tile  <= tile;
      pred_wr.plane <= plane;
      pred_wr.level <= level;
      pred_wr.cand  <= slot;
      pred_wr.beat  <= 5'(b);
      pred_wr.pair  <= 1'b0;
      pred_wr.kind  <= plane != PlaneY ? PassChroma : n >= 16 ? PassRdo : PassRmd;
      for (int i = 0; i < PredSamples; i++) begin
        pred_wr.samples[i] <= SampleWidth'(pred_block[(b*PredSamples+i)%(n*n)]);
      end
      @(posedge clk);
    end
    // Valid drops for a cycle, because Verilator may not keep the order of
    // this write and the first one of the next call in the same time step
    pred_wr_valid <= 1'b0;
    @(posedge clk);
  endtask

  // Orig and pred of one TU, with amplitude chosen to reach every magnitude
  // class, and saturated samples now and then
  task automatic fill_block(dy_tile_t tile, dy_plane_e plane, int n, int x0, int y0, int amplitude,
                            output dy_model_blk_t orig);
    int top;
    int base;
    top  = (1 << BitDepth) - 1;
    base = $urandom_range(top);
    for (int i = 0; i < ModelMaxBlk; i++) begin
      orig[i]       = 0;
      pred_block[i] = 0;
    end
    for (int y = 0; y < n; y++) begin
      for (int x = 0; x < n; x++) begin
        if (amplitude < 0) begin
          orig[y*n+x]       = ((x + y) % 2) ? top : 0;
          pred_block[y*n+x] = ((x + y) % 2) ? 0 : top;
        end else begin
          orig[y*n+x] =
              dy_model_lib::clip3(0, top, base + $urandom_range(2 * amplitude) - amplitude);
          pred_block[y*n+x] =
              dy_model_lib::clip3(0, top, base + $urandom_range(2 * amplitude) - amplitude);
        end
        if (plane == PlaneY) orig_luma[tile][(y0+y)*64+x0+x] = orig[y*n+x];
        else orig_chroma[tile][plane==PlaneCb?0 : 1][(y0+y)*32+x0+x] = orig[y*n+x];
      end
    end
  endtask

  // A request must not reuse a buffer slot or original area still in use.
  // The large-TU lane holds one prediction per slot for all tiles and
  // planes, so a slot is taken per lane here.
  function automatic bit conflicts(dy_tile_t tile, dy_plane_e plane, dy_level_t level, int n,
                                   int x0, int y0, logic cand);
    dy_rdo_req_t probe;
    probe       = '0;
    probe.plane = plane;
    probe.level = level;
    foreach (pending[i]) begin
      if (is_large(
              pending[i].request
          ) == is_large(
              probe
          ) && pending[i].request.pred_slot == dy_cand_idx_t'(cand)) begin
        return 1;
      end
      if (pending[i].request.tile == tile && pending[i].request.plane == plane
          && 4 * int'(pending[i].request.x4) < x0 + n && x0 < 4 * int'(pending[i].request.x4) + pending[i].n
          && 4 * int'(pending[i].request.y4) < y0 + n && y0 < 4 * int'(pending[i].request.y4) + pending[i].n) begin
        return 1;
      end
    end
    return 0;
  endfunction

  // Prediction, original and expected results of one TU at (x0, y0)
  task automatic prepare(dy_tile_t tile, dy_plane_e plane, int n, int x0, int y0, int qp_prime,
                         int amplitude, dy_cand_idx_t slot, logic cand, dy_epoch_t epoch,
                         output expect_t entry);
    dy_model_blk_t orig;
    dy_level_t     level;
    int            mode;
    int            nonzero;
    int            tu_bits;
    int            mode_bits;
    int            lambda;

    level     = dy_level_t'(dy_model_lib::log2_size(n) - 2);
    mode      = $urandom_range(34);
    mode_bits = $urandom_range(200);
    lambda    = $urandom_range(1 << 20);
    fill_block(tile, plane, n, x0, y0, amplitude, orig);
    write_pred(tile, plane, level, n, slot);

    entry.request           = '0;
    entry.request.tile      = tile;
    entry.request.plane     = plane;
    entry.request.level     = level;
    entry.request.x4        = dy_pos_t'(x0 / 4);
    entry.request.y4        = dy_pos_t'(y0 / 4);
    entry.request.pred_slot = slot;
    entry.request.rdo_cand  = cand;
    entry.request.mode      = dy_mode_t'(mode);
    entry.request.qp_prime  = dy_qp_prime_t'(qp_prime);
    entry.request.lambda    = dy_lambda_t'(lambda);
    entry.request.mode_bits = dy_bits_t'(mode_bits);
    entry.request.epoch     = epoch;
    entry.n                 = n;
    dy_model_lib::code_block(n, plane == PlaneY && n == 4, BitDepth, qp_prime,
                             dy_model_lib::scan_index(n, mode, plane == PlaneY), orig, pred_block,
                             weights, entry.scanned, entry.recon, entry.sse, tu_bits, nonzero);
    entry.bits = dy_model_lib::saturate_bits(longint'(tu_bits) + mode_bits);
    entry.cost = dy_model_lib::rd_cost(entry.sse, lambda, entry.bits);
    entry.cbf  = nonzero != 0;
    foreach (entry.recon_seen[i]) entry.recon_seen[i] = 0;
    entry.beats_seen = 0;
    entry.last_beat  = 0;
  endtask

  // Request of a prepared TU. Returns after it is accepted, with valid still
  // high, so that requests can follow back to back.
  task automatic send(expect_t entry, output longint unsigned accepted);
    req_valid <= 1'b1;
    req       <= entry.request;
    do @(posedge clk); while (!req_ready);
    accepted     = cycle;
    entry.issued = cycle;
    if (verbose) begin
      $display("%0d: request tile %0d plane %0d %0dx%0d at (%0d,%0d) QP' %0d slot %0d epoch %0d",
               cycle, entry.request.tile, entry.request.plane, entry.n, entry.n,
               4 * entry.request.x4, 4 * entry.request.y4, entry.request.qp_prime,
               entry.request.pred_slot, entry.request.epoch);
    end
    pending.push_back(entry);
  endtask

  // One request at a random place, waiting for any TU that holds its slot
  // or area
  task automatic issue(dy_tile_t tile, dy_plane_e plane, int n, int qp_prime, int amplitude,
                       logic cand, dy_epoch_t epoch, output longint unsigned accepted);
    expect_t   entry;
    dy_level_t level;
    int        side;
    int        x0;
    int        y0;

    level = dy_level_t'(dy_model_lib::log2_size(n) - 2);
    side  = plane == PlaneY ? 64 : 32;
    x0    = n * $urandom_range(side / n - 1);
    y0    = n * $urandom_range(side / n - 1);
    if (conflicts(tile, plane, level, n, x0, y0, cand)) drain();
    prepare(tile, plane, n, x0, y0, qp_prime, amplitude, dy_cand_idx_t'(cand), cand, epoch, entry);
    send(entry, accepted);
    req_valid <= 1'b0;
  endtask

  task automatic drain();
    longint unsigned start;
    start = cycle;
    last_progress = cycle;
    while (pending.size() != 0 && cycle - last_progress < Watchdog) @(posedge clk);
    if (pending.size() != 0) begin
      fail($sformatf(
           "watchdog: %0d requests without a response after %0d cycles", pending.size(), Watchdog));
      pending.delete();
    end
  endtask

  // ===========================================================================
  // Tests
  // ===========================================================================

  // Every TU size over the QP range of the variant
  task automatic sweep(bit serial);
    int sizes[7][2] = '{
        '{PlaneY, 4},
        '{PlaneY, 8},
        '{PlaneY, 16},
        '{PlaneY, 32},
        '{PlaneCb, 4},
        '{PlaneCr, 8},
        '{PlaneCb, 16}
    };
    longint unsigned accepted;
    int amplitude;
    for (int qp_prime = 0; qp_prime <= 51 + QpBdOffset; qp_prime++) begin
      foreach (sizes[s]) begin
        case ($urandom_range(
            3
        ))
          0:       amplitude = -1;
          1:       amplitude = 4 << (BitDepth - 8);
          default: amplitude = $urandom_range(1 << BitDepth);
        endcase
        issue(dy_tile_t'($urandom_range(3)), dy_plane_e'(sizes[s][0]), sizes[s][1], qp_prime,
              amplitude, rdo_slot(dy_plane_e'(sizes[s][0]), sizes[s][1]),
              dy_epoch_t'($urandom_range(3)), accepted);
        if (serial || pending.size() > 6) drain();
      end
    end
    drain();
  endtask

  // Luma 16x16 and 32x32 own one prediction slot per RDO candidate only
  function automatic logic rdo_slot(dy_plane_e plane, int n);
    if (plane == PlaneY && n >= 16) return 1'($urandom_range(Cfg.NumRdoCand - 1));
    return 1'($urandom_range(1));
  endfunction

  // A 4x4 behind a 32x32 returns within a few cycles of a 4x4 alone, and
  // ahead of the 32x32
  task automatic dr10();
    longint unsigned accepted;
    int alone;
    int behind;
    int large_latency;
    for (int round = 0; round < 8; round++) begin
      lane_latency[0].delete();
      lane_latency[1].delete();
      beat_latency[0].delete();
      issue(dy_tile_t'(round % 4), PlaneY, 4, 30, 40, 1'b0, 2'd0, accepted);
      drain();
      alone = lane_latency[0][0];
      $display("dr10: 4x4 alone, last beat after %0d cycles, response after %0d cycles",
               beat_latency[0][0], alone);
      if (beat_latency[0][0] > Dr10BeatLimit || alone > Dr10Limit) begin
        fail($sformatf("4x4 alone took %0d cycles to its beat and %0d to its response, limits %0d and %0d",
                       beat_latency[0][0], alone, Dr10BeatLimit, Dr10Limit));
      end

      lane_latency[0].delete();
      issue(dy_tile_t'((round + 1) % 4), PlaneY, 32, 30, 200, 1'b0, 2'd1, accepted);
      issue(dy_tile_t'(round % 4), PlaneY, 4, 30, 40, 1'b1, 2'd2, accepted);
      drain();
      behind = lane_latency[0].size() > 0 ? lane_latency[0][0] : -1;
      large_latency = lane_latency[1].size() > 0 ? lane_latency[1][0] : -1;
      $display("dr10: 4x4 alone %0d cycles, behind a 32x32 %0d cycles, 32x32 %0d cycles", alone,
               behind, large_latency);
      if (behind < 0 || behind > alone + Dr10Margin) begin
        fail($sformatf("4x4 behind a 32x32 took %0d cycles, alone %0d", behind, alone));
      end
    end
  endtask

  // The large port is held with a full queue while a 4x4 arrives at the
  // small port, which must take it in its first cycle. The handshakes are
  // counted on the clock edge, apart from the stimulus.
  int unsigned small_waits;
  int unsigned small_taken;
  int unsigned small_beside_held;

  always @(posedge clk) begin
    if (rst_n && port_valid[0]) begin
      if (!port_ready[0]) begin
        small_waits <= small_waits + 1;
      end else begin
        small_taken <= small_taken + 1;
        if (port_valid[1] && !port_ready[1]) small_beside_held <= small_beside_held + 1;
      end
    end
  end

  task automatic dr20();
    expect_t     large_tus [$];
    expect_t     entry;
    expect_t     quad;
    int          qp_prime;
    int          sent;
    int unsigned waits;
    int unsigned taken;
    int unsigned beside;
    for (int round = 0; round < 4; round++) begin
      large_tus.delete();
      qp_prime = $urandom_range(51 + QpBdOffset);
      for (int t = 0; t < 4; t++) begin
        prepare(dy_tile_t'(t), PlaneY, 32, 32, 32, qp_prime, 200, '0, 1'b0, dy_epoch_t'(round),
                entry);
        large_tus.push_back(entry);
      end
      prepare(dy_tile_t'(round % 4), PlaneY, 4, 4 * round, 0, qp_prime, 40, '0, 1'b0,
              dy_epoch_t'(round), quad);

      // Luma 32x32 TUs on the large port back to back until one waits
      sent = 0;
      side_valid <= 1'b1;
      side_req   <= large_tus[0].request;
      @(posedge clk);
      while (port_ready[1] && sent < 3) begin
        large_tus[sent].issued = cycle;
        pending.push_back(large_tus[sent]);
        sent++;
        side_req <= large_tus[sent].request;
        @(posedge clk);
      end
      if (port_ready[1]) begin
        side_valid <= 1'b0;
        fail("the large lane took four 32x32 TUs without a wait");
        large_tus[sent].issued = cycle;
        pending.push_back(large_tus[sent]);
        drain();
        continue;
      end

      // A 4x4 while the large request waits
      lane_latency[0].delete();
      waits  = small_waits;
      taken  = small_taken;
      beside = small_beside_held;
      req_valid <= 1'b1;
      req       <= quad.request;
      do @(posedge clk); while (!req_ready);
      quad.issued = cycle;
      pending.push_back(quad);
      req_valid <= 1'b0;
      @(posedge clk);
      $display("dr20: %0d large TUs taken, 4x4 waited %0d cycles, taken beside a held request %0d",
               sent, small_waits - waits, small_beside_held - beside);
      if (small_taken - taken != 1 || small_waits != waits) begin
        fail($sformatf("4x4 waited %0d cycles at the small port", small_waits - waits));
      end
      if (small_beside_held - beside != 1) begin
        fail("the large port was not held when the 4x4 was taken");
      end

      // Release the waiting 32x32
      while (!port_ready[1]) @(posedge clk);
      large_tus[sent].issued = cycle;
      pending.push_back(large_tus[sent]);
      side_valid <= 1'b0;
      drain();
      if (lane_latency[0].size() != 1 || lane_latency[0][0] > Dr10Limit) begin
        fail("the 4x4 beside the held large request missed its lone latency");
      end
    end
  endtask

  // Both lanes at once, each fed back to back from predictions written
  // ahead: four luma 32x32 TUs in the large lane (256 beats) and, once its
  // first beat is out, 32 luma 8x8 TUs in the small lane (128 beats). Each
  // lane must deliver one beat (16 recon samples and 16 levels) in every
  // cycle from its first beat to its last, and the small lane's beats must
  // all fall while the large lane delivers.
  task automatic full_rate();
    expect_t         large_tus[$];
    expect_t         small_tus[$];
    expect_t         entry;
    longint unsigned accepted;
    int              qp_prime;
    int              expected [2] = '{128, 256};
    for (int round = 0; round < 4; round++) begin
      large_tus.delete();
      small_tus.delete();
      qp_prime = $urandom_range(51 + QpBdOffset);
      for (int t = 0; t < 4; t++) begin
        prepare(dy_tile_t'(t), PlaneY, 32, 32, 0, qp_prime, 200, '0, 1'b0, dy_epoch_t'(round),
                entry);
        large_tus.push_back(entry);
      end
      for (int k = 0; k < 32; k++) begin
        prepare(dy_tile_t'(k % 4), PlaneY, 8, 8 * ((k / 4) % 4), 8 * (k / 16), qp_prime, 60,
                dy_cand_idx_t'(k / 4), 1'(k / 4), dy_epoch_t'(round), entry);
        small_tus.push_back(entry);
      end
      lane_beats = '{0, 0};
      foreach (large_tus[i]) send(large_tus[i], accepted);
      req_valid <= 1'b0;
      wait (lane_beats[1] != 0);
      foreach (small_tus[i]) send(small_tus[i], accepted);
      req_valid <= 1'b0;
      drain();
      for (int lane = 0; lane < 2; lane++) begin
        $display("full_rate: lane %0d, %0d beats from cycle %0d to %0d", lane, lane_beats[lane],
                 lane_first[lane], lane_last[lane]);
        if (lane_beats[lane] != expected[lane]
            || lane_last[lane] - lane_first[lane] + 1 != expected[lane]) begin
          fail($sformatf(
               "lane %0d delivered %0d beats in %0d cycles",
               lane,
               lane_beats[lane],
               lane_last[lane] - lane_first[lane] + 1
               ));
        end
      end
      if (lane_first[0] < lane_first[1] || lane_last[0] > lane_last[1]) begin
        fail("the small lane did not deliver while the large lane did");
      end
    end
  endtask

  // The large lane starts a smaller TU right behind a larger one: luma 16x16
  // and chroma 8x8 behind a luma 32x32, chroma 8x8 behind a luma 16x16
  task automatic behind();
    expect_t         batch    [$];
    expect_t         entry;
    longint unsigned accepted;
    int              qp_prime;
    for (int round = 0; round < 8; round++) begin
      batch.delete();
      qp_prime = $urandom_range(51 + QpBdOffset);
      prepare(dy_tile_t'(round % 4), PlaneY, 32, 0, 32, qp_prime, 200, '0, 1'b0, 2'd0, entry);
      batch.push_back(entry);
      prepare(dy_tile_t'(round % 4), PlaneY, 16, 32, 0, qp_prime, 200,
              dy_cand_idx_t'(Cfg.NumRdoCand - 1), 1'b1, 2'd1, entry);
      batch.push_back(entry);
      prepare(dy_tile_t'((round + 1) % 4), PlaneCb, 8, 8, 0, qp_prime, 100, '0, 1'b0, 2'd2, entry);
      batch.push_back(entry);
      prepare(dy_tile_t'((round + 2) % 4), PlaneY, 32, 32, 32, qp_prime, 200, '0, 1'b0, 2'd3,
              entry);
      batch.push_back(entry);
      prepare(dy_tile_t'((round + 2) % 4), PlaneCr, 8, 0, 8, qp_prime, 100, 3'd1, 1'b1, 2'd0,
              entry);
      batch.push_back(entry);
      foreach (batch[i]) send(batch[i], accepted);
      req_valid <= 1'b0;
      drain();
    end
  endtask

  // Both list entries of a 4x4 pass in one write beat, for one PU per tile,
  // the four beats back to back. Each entry is then read by its own request
  // at its own place and checked against the model.
  task automatic quad_pair();
    expect_t         batch    [$];
    expect_t         entry;
    longint unsigned accepted;
    int              qp_prime;
    int              tiles    [$];
    int              pairs    [$];
    int              x0;
    int              y0;
    for (int round = 0; round < 32; round++) begin
      batch.delete();
      tiles.delete();
      pairs.delete();
      qp_prime  = $urandom_range(51 + QpBdOffset);
      hold_quad = 1'b1;
      for (int t = 0; t < NumTiles; t++) begin
        tiles.push_back(t);
        pairs.push_back($urandom_range(MaxCand / 2 - 1));
        x0 = 8 * $urandom_range(7);
        y0 = 4 * $urandom_range(15);
        for (int h = 0; h < 2; h++) begin
          prepare(dy_tile_t'(t), PlaneY, 4, x0 + 4 * h, y0, qp_prime, $urandom_range(1 << BitDepth),
                  dy_cand_idx_t'(2 * pairs[t] + h), 1'(h), dy_epoch_t'(round), entry);
          batch.push_back(entry);
        end
      end
      hold_quad = 1'b0;
      write_quads(tiles, pairs);
      foreach (batch[i]) send(batch[i], accepted);
      req_valid <= 1'b0;
      drain();
    end
  endtask

  // Luma 4x4 TUs of every tile and list entry, and chroma 4x4 TUs of every
  // tile, plane and candidate, requested on consecutive cycles. The small
  // lane must deliver at least one 4x4 every two cycles.
  task automatic quad_burst();
    expect_t         batch    [$];
    expect_t         entry;
    longint unsigned accepted;
    longint unsigned first_accept;
    int              qp_prime;
    int              tiles    [$];
    int              pairs    [$];
    int              span;
    for (int round = 0; round < 8; round++) begin
      batch.delete();
      tiles.delete();
      pairs.delete();
      qp_prime  = $urandom_range(51 + QpBdOffset);
      hold_quad = 1'b1;
      for (int t = 0; t < NumTiles; t++) begin
        for (int pair = 0; pair < MaxCand / 2; pair++) begin
          tiles.push_back(t);
          pairs.push_back(pair);
          for (int h = 0; h < 2; h++) begin
            prepare(dy_tile_t'(t), PlaneY, 4, 8 * pair + 4 * h, 4 * (round % 16), qp_prime,
                    $urandom_range(1 << BitDepth), dy_cand_idx_t'(2 * pair + h), 1'(h),
                    dy_epoch_t'(round), entry);
            batch.push_back(entry);
          end
        end
        for (int c = 0; c < 4; c++) begin
          prepare(dy_tile_t'(t), c < 2 ? PlaneCb : PlaneCr, 4, 4 * c, 4 * (round % 8), qp_prime,
                  $urandom_range(1 << BitDepth), dy_cand_idx_t'(c % 2), 1'(c % 2),
                  dy_epoch_t'(round), entry);
          batch.push_back(entry);
        end
      end
      hold_quad = 1'b0;
      write_quads(tiles, pairs);
      batch.shuffle();
      lane_beats = '{0, 0};
      foreach (batch[i]) begin
        send(batch[i], accepted);
        if (i == 0) first_accept = accepted;
      end
      req_valid <= 1'b0;
      drain();
      span = int'(lane_last[0] - lane_first[0]) + 1;
      $display("quad_burst: %0d TUs requested over %0d cycles, %0d beats over %0d cycles",
               batch.size(), int'(accepted - first_accept) + 1, lane_beats[0], span);
      if (lane_beats[0] != batch.size() || span > 2 * batch.size() - 1) begin
        fail($sformatf("%0d 4x4 TUs gave %0d beats over %0d cycles", batch.size(), lane_beats[0],
                       span));
      end
    end
  endtask

  // One mixed batch for the small lane: per tile two luma 4x4 of one list
  // pair, two luma 8x8 and two chroma 4x4, in random order
  task automatic small_batch(int round, int first_tile, int num_tiles, output expect_t batch[$]);
    expect_t entry;
    int      qp_prime;
    int      tiles    [$];
    int      pairs    [$];
    int      pair;
    int      cand8;
    int      cand_c;
    batch.delete();
    hold_quad = 1'b1;
    for (int t = first_tile; t < first_tile + num_tiles; t++) begin
      qp_prime = $urandom_range(51 + QpBdOffset);
      pair     = $urandom_range(MaxCand / 2 - 1);
      cand8    = $urandom_range(MaxCand - 2);
      cand_c   = $urandom_range(1);
      tiles.push_back(t);
      pairs.push_back(pair);
      for (int h = 0; h < 2; h++) begin
        prepare(dy_tile_t'(t), PlaneY, 4, 8 * $urandom_range(7) + 4 * h, 4 * h, qp_prime,
                $urandom_range(1 << BitDepth), dy_cand_idx_t'(2 * pair + h), 1'(h),
                dy_epoch_t'(round), entry);
        batch.push_back(entry);
        prepare(dy_tile_t'(t), PlaneY, 8, 8 * $urandom_range(7), 16 + 8 * h, qp_prime,
                $urandom_range(1 << BitDepth), dy_cand_idx_t'(cand8 + h), 1'(h),
                dy_epoch_t'(round), entry);
        batch.push_back(entry);
        prepare(dy_tile_t'(t), h == 0 ? PlaneCb : PlaneCr, 4, 4 * $urandom_range(7),
                4 * $urandom_range(7), qp_prime, $urandom_range(1 << BitDepth),
                dy_cand_idx_t'(cand_c), 1'(cand_c), dy_epoch_t'(round), entry);
        batch.push_back(entry);
      end
    end
    hold_quad = 1'b0;
    write_quads(tiles, pairs);
    batch.shuffle();
  endtask

  // 4x4 TUs of both planes interleaved with luma 8x8 TUs in the small lane.
  // Even rounds request them back to back. Odd rounds request the 8x8 TUs
  // first and every TU after a random pause, so that 4x4 TUs issue while
  // 8x8 beats and responses are due at the ports.
  task automatic small_mix();
    expect_t         batch    [$];
    longint unsigned accepted;
    for (int round = 0; round < 48; round++) begin
      small_batch(round, 0, NumTiles, batch);
      if (round % 2 == 1) batch.rsort(tu) with (tu.n);
      foreach (batch[i]) begin
        send(batch[i], accepted);
        // Requests after a pause start one time unit past the edge, because
        // the simulator may resume the request's own wait on the pause's edge
        if (round % 2 == 1) begin
          req_valid <= 1'b0;
          repeat ($urandom_range(6)) @(posedge clk);
          #1;
        end
      end
      req_valid <= 1'b0;
      drain();
    end
  endtask

  // Reset while a mixed batch of two tiles is in flight, then a batch of the
  // other two tiles, prepared ahead and requested from the first cycle after
  // reset. Nothing of the first batch may come out after the reset.
  task automatic reset_mid();
    expect_t         batch    [$];
    expect_t         after    [$];
    longint unsigned accepted;
    int              first;
    for (int round = 0; round < 16; round++) begin
      first = 2 * (round % 2);
      small_batch(round, 2 - first, 2, after);
      small_batch(round, first, 2, batch);
      foreach (batch[i]) send(batch[i], accepted);
      req_valid <= 1'b0;
      repeat ($urandom_range(24)) @(posedge clk);
      $display("reset_mid: reset with %0d TUs in flight", pending.size());
      rst_n <= 1'b0;
      repeat (3) @(posedge clk);
      pending.delete();
      rst_n <= 1'b1;
      foreach (after[i]) send(after[i], accepted);
      req_valid <= 1'b0;
      drain();
    end
  endtask

  initial begin
    string test;
    int    seed;
    if (!$value$plusargs("TEST=%s", test)) test = "sweep";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    verbose = $test$plusargs("VERBOSE");
    errors = 0;
    checked = 0;
    cycle = 0;
    rst_n = 1'b1;
    req_valid = 1'b0;
    req = '0;
    side_valid = 1'b0;
    side_req = '0;
    pred_wr_valid = 1'b0;
    pred_wr = '0;
    hold_quad = 1'b0;
    foreach (quad_pred[t, k, i]) quad_pred[t][k][i] = 0;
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
    if (test == "sweep_heavy") weights = '{default: 12'hFFF};
    #1 rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    case (test)
      "sweep", "sweep_heavy": sweep(1'b0);
      "sweep_serial":         sweep(1'b1);
      "dr10":                 dr10();
      "full_rate":            full_rate();
      "dr20":                 dr20();
      "behind":               behind();
      "quad_pair":            quad_pair();
      "quad_burst":           quad_burst();
      "small_mix":            small_mix();
      "reset_mid":            reset_mid();
      default:                fail({"unknown test ", test});
    endcase

    $display("%0d responses checked", checked);
    if (checked == 0) fail("no response was checked");
    $display("TEST %s %s: %0d errors", test, errors == 0 ? "PASSED" : "FAILED", errors);
    if (errors != 0) $fatal(1, "test %s failed", test);
    $finish;
  end

endmodule
