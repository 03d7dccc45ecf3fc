// =============================================================================
// dy_tb_scoreboard.svh : per-tile record comparison and structural checks
// =============================================================================

class dy_tb_scoreboard;

  dy_tb_records    records;
  dy_tb_job        job;
  dy_tb_cov        cov;
  int unsigned     qp_bd_offset;

  dy_tb_packet     expected         [2][NumTiles] [$];
  dy_tb_packet     received         [2][NumTiles] [$];
  int unsigned     next_ctu         [2][NumTiles];

  // Statistics
  int unsigned     errors;
  int unsigned     mismatched_beats;
  longint unsigned compared_beats;
  int unsigned     compared_packets;
  int unsigned     max_reports                         = 12;
  int unsigned     reports;
  int              highest_row                         = -1;  // on either stream

  // Luma modes chosen, by log2 PU size minus 2
  int unsigned     mode_hits        [4][      35];

  function new(dy_tb_job job);
    this.job     = job;
    records      = new(job.width, job.height, job.bit_depth);
    qp_bd_offset = 6 * (job.bit_depth - 8);
  endfunction

  function void error(string text);
    errors++;
    if (reports < max_reports) $display("ERROR: %s", $sformatf("scoreboard: %s", text));
    else if (reports == max_reports) $display("scoreboard: further reports suppressed");
    reports++;
  endfunction

  // ===========================================================================
  // Expected records
  // ===========================================================================

  function void set_expected(dy_tb_stream_e stream, int unsigned tile,
                             const ref dy_tb_beat_t beat[$], const ref bit last[$],
                             const ref string note[$]);
    records.split(stream, tile, beat, last, note, expected[stream][tile]);
  endfunction

  function int unsigned expected_left();
    int unsigned count;
    count = 0;
    foreach (expected[s, t]) count += expected[s][t].size();
    return count;
  endfunction

  // ===========================================================================
  // Geometry functions
  // ===========================================================================

  function int ctu_qp(int unsigned ctu_x, int unsigned ctu_y);
    int qp;
    qp = job.pic_qp;
    if (job.qpmap_en) qp += job.qpmap[ctu_y*job.ctu_cols()+ctu_x];
    if (qp < -int'(qp_bd_offset)) qp = -int'(qp_bd_offset);
    if (qp > 51) qp = 51;
    return qp;
  endfunction

  // CTUs of a tile in raster order
  function void tile_ctus(int unsigned tile, ref int unsigned ctu_x[$], ref int unsigned ctu_y[$]);
    ctu_x.delete();
    ctu_y.delete();
    for (int unsigned y = 0; y < job.ctu_rows(); y++) begin
      for (int unsigned x = job.col_bound(tile); x < job.col_bound(tile + 1); x++) begin
        ctu_x.push_back(x);
        ctu_y.push_back(y);
      end
    end
  endfunction

  function bit node_in_picture(int unsigned x, int unsigned y, int unsigned size);
    return x + size <= job.width && y + size <= job.height;
  endfunction

  function bit node_present(int unsigned x, int unsigned y);
    return x < job.width && y < job.height;
  endfunction

  // ===========================================================================
  // Received records
  // ===========================================================================

  function void receive(dy_tb_packet packet);
    dy_tb_packet want;
    records.classify(packet);
    check_header(packet);
    if (packet.stream == StreamSyntax) check_quadtree(packet);
    else check_outside_zero(packet);
    check_switch_points(packet);
    received[packet.stream][packet.tile].push_back(packet);

    if (expected[packet.stream][packet.tile].size() == 0) begin
      error($sformatf(
            "%s tile %0d: packet of CTU (%0d,%0d) beyond the expected records",
            packet.stream.name(),
            packet.tile,
            packet.ctu_x,
            packet.ctu_y
            ));
      return;
    end
    want = expected[packet.stream][packet.tile].pop_front();
    compare(want, packet);
  endfunction

  function void compare(dy_tb_packet want, dy_tb_packet got);
    int unsigned count;
    int unsigned bad;
    string       where;
    compared_packets++;
    where =
        $sformatf("%s tile %0d CTU (%0d,%0d)", got.stream.name(), got.tile, want.ctu_x, want.ctu_y);
    if (want.beat.size() != got.beat.size()) begin
      error(
          $sformatf(
          "%s: %0d beats, expected %0d (TLAST misplaced)", where, got.beat.size(), want.beat.size()
          ));
    end
    count = want.beat.size() < got.beat.size() ? want.beat.size() : got.beat.size();
    bad   = 0;
    for (int unsigned i = 0; i < count; i++) begin
      compared_beats++;
      if (want.beat[i] != got.beat[i]) begin
        mismatched_beats++;
        if (bad == 0) begin
          error($sformatf(
                "%s beat %0d (%s, %s) differs:%s",
                where,
                i,
                want.kind[i].name(),
                want.note[i],
                records.diff(
                    want.kind[i], want.beat[i], got.beat[i]
                )
                ));
        end
        bad++;
      end
    end
    if (bad > 1) error($sformatf("%s: %0d beats differ in all", where, bad));
  endfunction

  // ===========================================================================
  // Structural checks, independent of the model
  // ===========================================================================

  function void check_header(dy_tb_packet packet);
    dy_tb_beat_t head;
    int unsigned ctu_x [$];
    int unsigned ctu_y [$];
    int unsigned index;
    head  = packet.beat[0];
    index = next_ctu[packet.stream][packet.tile]++;
    tile_ctus(packet.tile, ctu_x, ctu_y);
    if (head[3:0] != job.job_tag)
      error($sformatf("%s header tag %0d, job tag %0d", packet.stream.name(), head[3:0], job.job_tag
            ));
    if (head[17:16] != packet.tile)
      error($sformatf(
            "%s header tile %0d on TDEST %0d", packet.stream.name(), head[17:16], packet.tile));
    if (index >= ctu_x.size()) begin
      error($sformatf(
            "%s tile %0d: more CTUs than the tile holds", packet.stream.name(), packet.tile));
      return;
    end
    if (packet.ctu_x != ctu_x[index] || packet.ctu_y != ctu_y[index]) begin
      error($sformatf(
            "%s tile %0d: CTU (%0d,%0d) out of raster order, expected (%0d,%0d)",
            packet.stream.name(),
            packet.tile,
            packet.ctu_x,
            packet.ctu_y,
            ctu_x[index],
            ctu_y[index]
            ));
      return;
    end
    if (int'($signed(head[24:18])) != ctu_qp(packet.ctu_x, packet.ctu_y)) begin
      error($sformatf(
            "%s CTU (%0d,%0d): QP %0d, expected %0d",
            packet.stream.name(),
            packet.ctu_x,
            packet.ctu_y,
            $signed(
                head[24:18]
            ),
            ctu_qp(
                packet.ctu_x, packet.ctu_y
            )
            ));
    end
    if (head[25] != 1'b1) error("header split flag of the 64x64 CTU is 0");
  endfunction

  // Every in-picture 8x8 block is covered once, and the split flags agree
  // with the CU sizes and the picture edges
  function void check_quadtree(dy_tb_packet packet);
    int unsigned covered[8][8];
    int unsigned size   [8][8];
    dy_tb_beat_t cu;
    int unsigned x0;
    int unsigned y0;
    int unsigned x8;
    int unsigned y8;
    bit          flag;
    bit          want;
    x0 = packet.ctu_x * 64;
    y0 = packet.ctu_y * 64;
    foreach (packet.beat[i]) begin
      if (packet.kind[i] != BeatCu) continue;
      cu = packet.beat[i];
      count_modes(cu);
      if (cov != null) cov.sample_cu(cu);
      for (int unsigned y = 0; y < dy_tb_records::cu_size(cu) / 8; y++) begin
        for (int unsigned x = 0; x < dy_tb_records::cu_size(cu) / 8; x++) begin
          x8 = cu[2:0] + x;
          y8 = cu[5:3] + y;
          if (x8 < 8 && y8 < 8) begin
            covered[y8][x8]++;
            size[y8][x8] = dy_tb_records::cu_size(cu);
          end
        end
      end
      if (!node_in_picture(x0 + 8 * cu[2:0], y0 + 8 * cu[5:3], dy_tb_records::cu_size(cu))) begin
        error($sformatf(
              "syntax CTU (%0d,%0d): CU at (%0d,%0d) size %0d leaves the picture",
              packet.ctu_x,
              packet.ctu_y,
              8 * cu[2:0],
              8 * cu[5:3],
              dy_tb_records::cu_size(
                  cu
              )
              ));
      end
      if (cu[7:6] == 2'd3) error("CU of 64x64 in a syntax record");
      if (cu[8] && cu[7:6] != 0) error("NxN partition on a CU larger than 8x8");
      if (cu[17:15] != 3'd0 && cu[17:15] != 3'd4) error("intra_chroma_pred_mode not 0 or 4");
    end
    for (int unsigned y = 0; y < 8; y++) begin
      for (int unsigned x = 0; x < 8; x++) begin
        if (covered[y][x] != (node_present(x0 + 8 * x, y0 + 8 * y) ? 1 : 0)) begin
          error($sformatf(
                "syntax CTU (%0d,%0d): 8x8 block (%0d,%0d) covered %0d times",
                packet.ctu_x,
                packet.ctu_y,
                x,
                y,
                covered[y][x]
                ));
        end
      end
    end

    // Split flags of the 32x32 and 16x16 nodes, from the region beats
    foreach (packet.beat[i]) begin
      int unsigned r;
      if (packet.kind[i] != BeatSynRegion) continue;
      r    = packet.beat[i][1:0];
      x8   = 4 * (r % 2);
      y8   = 4 * (r / 2);
      flag = packet.beat[i][2];
      want = node_present(x0 + 8 * x8, y0 + 8 * y8) && size[y8][x8] < 32;
      if (cov != null)
        cov.sample_region(packet.beat[i], x0 + 8 * x8, y0 + 8 * y8, job.width, job.height);
      if (r != packet.region_of_beat[i]) begin
        error($sformatf(
              "syntax CTU (%0d,%0d): region beat %0d where region %0d was due",
              packet.ctu_x,
              packet.ctu_y,
              r,
              packet.region_of_beat[i]
              ));
      end
      if (flag != want) begin
        error($sformatf(
              "syntax CTU (%0d,%0d): split32[%0d] is %0d, CUs say %0d",
              packet.ctu_x,
              packet.ctu_y,
              r,
              flag,
              want
              ));
      end
      for (int unsigned k = 0; k < 4; k++) begin
        flag = packet.beat[i][3+k];
        want = node_present(x0 + 8 * (x8 + 2 * (k % 2)), y0 + 8 * (y8 + 2 * (k / 2))) &&
            size[y8+2*(k/2)][x8+2*(k%2)] < 16;
        if (flag != want) begin
          error($sformatf(
                "syntax CTU (%0d,%0d): split16[%0d][%0d] is %0d, CUs say %0d",
                packet.ctu_x,
                packet.ctu_y,
                r,
                k,
                flag,
                want
                ));
        end
      end
      if (packet.beat[i][127:7] != '0) error("syntax region beat bits 127:7 not zero");
    end
    if (packet.beat[0][127:26] != '0) error("syntax header bits 127:26 not zero");
  endfunction

  // Reconstructed samples outside the picture are zero
  function void check_outside_zero(dy_tb_packet packet);
    int unsigned spb;
    int unsigned bits;
    int unsigned sample;
    int unsigned x;
    int unsigned y;
    int unsigned scale;
    int unsigned region;
    spb  = records.samples_per_beat();
    bits = StreamWidth / spb;
    foreach (packet.beat[i]) begin
      if (packet.kind[i] == BeatRegion) begin
        region = packet.beat[i][1:0];
        sample = 0;
        continue;
      end
      if (packet.kind[i] != BeatSample) continue;
      for (int unsigned lane = 0; lane < spb; lane++, sample ++) begin
        if (sample < 1024) begin
          x     = sample % 32;
          y     = sample / 32;
          scale = 1;
        end else begin
          x     = (sample - 1024) % 256 % 16;
          y     = (sample - 1024) % 256 / 16;
          scale = 2;
        end
        x = packet.ctu_x * 64 + 32 * (region % 2) + scale * x;
        y = packet.ctu_y * 64 + 32 * (region / 2) + scale * y;
        if (!node_present(
                x, y
            ) && ((packet.beat[i] >> (bits * lane)) & ((1 << bits) - 1)) != 0) begin
          error($sformatf(
                "recon CTU (%0d,%0d) region %0d: sample %0d outside the picture is nonzero",
                packet.ctu_x,
                packet.ctu_y,
                region,
                sample
                ));
          return;
        end
      end
    end
  endfunction

  // Another tile may cut in only where a region ends
  function void check_switch_points(dy_tb_packet packet);
    foreach (packet.switch_at[i]) begin
      int unsigned at;
      at = packet.switch_at[i];
      if (at == 0 || at >= packet.kind.size()) continue;
      if (packet.stream == StreamRecon && packet.kind[at] != BeatRegion) begin
        error($sformatf(
              "recon tile %0d: another tile cut in at beat %0d, inside a region", packet.tile, at));
      end
      if (packet.stream == StreamSyntax && packet.kind[at] != BeatSynRegion) begin
        error($sformatf(
              "syntax tile %0d: another tile cut in at beat %0d, inside a region", packet.tile, at
              ));
      end
    end
  endfunction

  // A CTU of row r + 2 leaves only after every tile's row r has left on both
  // streams
  function void packet_start(dy_tb_stream_e stream, int unsigned tile, int unsigned ctu_y);
    int unsigned   row;
    int unsigned   cols;
    dy_tb_stream_e sent;
    if (int'(ctu_y) > highest_row) highest_row = ctu_y;
    if (ctu_y < 2) return;
    row = ctu_y - 2;
    for (int unsigned t = 0; t < job.tile_cols; t++) begin
      cols = job.col_bound(t + 1) - job.col_bound(t);
      for (int s = 0; s < 2; s++) begin
        sent = dy_tb_stream_e'(s);
        if (received[sent][t].size() < (row + 1) * cols) begin
          error($sformatf(
                "%s tile %0d starts CTU row %0d while tile %0d has sent %0d of the %0d CTUs up to row %0d on the %s stream",
                stream.name(),
                tile,
                ctu_y,
                t,
                received[sent][t].size(),
                (row + 1) * cols,
                row,
                sent.name()
                ));
          return;
        end
      end
    end
  endfunction

  // ===========================================================================
  // Cross-stream checks at the end of a job
  // ===========================================================================

  // The recon headers repeat the syntax header, and the region QpY follows
  // the H.265 QP prediction over the syntax cbf flags
  function void cross_check();
    dy_tb_packet       syn;
    dy_tb_packet       rec;
    int                predicted;
    int                qp;
    int                cu_qpy      [$];
    int                first_coded;
    int                block_qpy   [8] [8];
    dy_tb_beat_t       cu;
    int                cu_index;
    bit          [4:0] syn_split   [4];
    int unsigned       x8;
    int unsigned       y8;
    int                got;
    int                want;
    for (int unsigned t = 0; t < job.tile_cols; t++) begin
      predicted = job.pic_qp;
      if (received[StreamSyntax][t].size() != received[StreamRecon][t].size()) begin
        error($sformatf(
              "tile %0d: %0d syntax and %0d recon records",
              t,
              received[StreamSyntax][t].size(),
              received[StreamRecon][t].size()
              ));
      end
      foreach (received[StreamSyntax][t][n]) begin
        syn = received[StreamSyntax][t][n];
        qp  = int'($signed(syn.beat[0][24:18]));

        // QpY per CU in decoding order
        cu_qpy.delete();
        first_coded = -1;
        foreach (syn.beat[i]) begin
          if (syn.kind[i] != BeatCu) continue;
          if (first_coded < 0 && (syn.beat[i][14:9] != 0)) first_coded = cu_qpy.size();
          cu_qpy.push_back(0);
        end
        foreach (cu_qpy[c]) cu_qpy[c] = (first_coded < 0 || c < first_coded) ? predicted : qp;
        if (cu_qpy.size() > 0) predicted = cu_qpy[cu_qpy.size()-1];

        foreach (block_qpy[y, x]) block_qpy[y][x] = 0;
        cu_index = 0;
        foreach (syn.beat[i]) begin
          if (syn.kind[i] != BeatCu) continue;
          cu = syn.beat[i];
          for (int unsigned y = 0; y < dy_tb_records::cu_size(cu) / 8; y++) begin
            for (int unsigned x = 0; x < dy_tb_records::cu_size(cu) / 8; x++) begin
              if (cu[2:0] + x < 8 && cu[5:3] + y < 8)
                block_qpy[cu[5:3]+y][cu[2:0]+x] = cu_qpy[cu_index];
            end
          end
          cu_index++;
        end

        if (n >= received[StreamRecon][t].size()) continue;
        rec = received[StreamRecon][t][n];
        if (rec.beat[0] != syn.beat[0]) begin
          error($sformatf(
                "tile %0d CTU (%0d,%0d): recon header differs from syntax header:%s",
                t,
                syn.ctu_x,
                syn.ctu_y,
                records.diff(
                    BeatHeader, syn.beat[0], rec.beat[0]
                )
                ));
        end
        foreach (syn_split[r]) syn_split[r] = '0;
        foreach (syn.beat[i]) begin
          if (syn.kind[i] == BeatSynRegion) syn_split[syn.beat[i][1:0]] = syn.beat[i][6:2];
        end
        foreach (rec.beat[i]) begin
          if (rec.kind[i] != BeatRegion) continue;
          if (rec.beat[i][6:2] != syn_split[rec.beat[i][1:0]]) begin
            error($sformatf(
                  "tile %0d CTU (%0d,%0d) region %0d: split flags differ from syntax",
                  t,
                  syn.ctu_x,
                  syn.ctu_y,
                  rec.beat[i][1:0]
                  ));
          end
          for (int unsigned k = 0; k < 16; k++) begin
            x8 = 4 * (rec.beat[i][1:0] % 2) + (k & 1) + 2 * ((k >> 2) & 1);
            y8 = 4 * (rec.beat[i][1:0] / 2) + ((k >> 1) & 1) + 2 * ((k >> 3) & 1);
            got = int'($signed(rec.beat[i][7+7*k+:7]));
            want = node_present(syn.ctu_x * 64 + 8 * x8, syn.ctu_y * 64 + 8 * y8) ?
                block_qpy[y8][x8] : 0;
            if (got != want) begin
              error($sformatf(
                    "tile %0d CTU (%0d,%0d) region %0d block %0d: QpY %0d, predicted QP rule gives %0d",
                    t,
                    syn.ctu_x,
                    syn.ctu_y,
                    rec.beat[i][1:0],
                    k,
                    got,
                    want
                    ));
              break;
            end
          end
        end
      end
    end
  endfunction

  // CTUs whose packets have left on both streams
  function int unsigned ctus_done();
    int unsigned count;
    count = 0;
    for (int t = 0; t < NumTiles; t++) begin
      count += received[StreamSyntax][t].size() < received[StreamRecon][t].size() ?
          received[StreamSyntax][t].size() : received[StreamRecon][t].size();
    end
    return count;
  endfunction

  function void count_modes(dy_tb_beat_t cu);
    int unsigned mode;
    for (int k = 0; k < (cu[8] ? 4 : 1); k++) begin
      mode = cu[24+16*k+:6];
      if (mode < 35) mode_hits[cu[8]?0 : cu[7:6]+1][mode]++;
    end
  endfunction

  // Size and mode pairs chosen at least once, out of 140
  function int unsigned mode_pairs_hit();
    int unsigned count;
    count = 0;
    foreach (mode_hits[s, m]) count += mode_hits[s][m] != 0;
    return count;
  endfunction

  function string summary();
    return $sformatf(
        "%0d packets, %0d beats compared, %0d beats differ, %0d expected packets missing, %0d of 140 PU size and mode pairs chosen",
        compared_packets,
        compared_beats,
        mismatched_beats,
        expected_left(),
        mode_pairs_hit()
    );
  endfunction

endclass
