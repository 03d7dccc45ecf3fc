// =============================================================================
// dy_model_dec.svh : stream decoder and decision checker
// =============================================================================

// Rebuilds the picture from syntax beats alone, as an H.265 decoder would,
// and checks the recon beats, the syntax fields and, when the original is
// given, every decision against the rules it was made by.
class dy_model_decoder;

  int                        bit_depth;
  int                        num_rdo;
  int                        max_print;
  int                        error_count;
  dy_model_picture           pic;
  int                        decisions_checked;
  bit                        with_pruner;
  dy_model_pruner            pruner;

  protected dy_model_job     job;
  protected dy_model_picture orig;
  protected int              width;
  protected int              height;
  protected int              qp_bd_offset;
  protected int              tile_of_col       [];
  protected bit              decoded           [];
  protected int              modes             [];
  protected int              stride4;
  protected int              tile;
  protected int              ctu_qp;
  protected int              qp_prime_y;
  protected int              qp_prime_c;
  protected int              lambda;
  protected int              lambda_satd;
  protected dy_model_beat_t  beats             [$ ];
  protected int              cursor;
  // QpY per 8x8 block of the picture
  protected int              cu_qp             [];
  // Syntax CTU header and region fields of every CTU, picture raster
  protected dy_model_beat_t  ctu_headers       [];
  protected int              region_flags      [];

  function new(int depth, int candidates);
    bit_depth    = depth;
    num_rdo      = candidates;
    max_print    = 10;
    qp_bd_offset = 6 * (bit_depth - 8);
    with_pruner  = 1;
    pruner       = new;
  endfunction

  protected function void fail(string text);
    if (error_count < max_print) $display("decoder: %s", text);
    error_count++;
  endfunction

  // ===========================================================================
  // Entry
  // ===========================================================================

  // Decisions are checked only when the original is given
  function void decode(dy_model_job descriptor, dy_model_picture original,
                       dy_model_beat_t syn[NumTiles][$], dy_model_beat_t rec[NumTiles][$]);
    job          = descriptor;
    orig         = original;
    width        = int'(job.desc.width);
    height       = int'(job.desc.height);
    stride4      = width / 4;
    pic          = new(width, height, bit_depth);
    decoded      = new[(width / 4) * (height / 4)];
    modes        = new[(width / 4) * (height / 4)];
    cu_qp        = new[(width / 8) * (height / 8)];
    ctu_headers  = new[job.pic_ctu_cols() * job.pic_ctu_rows()];
    region_flags = new[4 * job.pic_ctu_cols() * job.pic_ctu_rows()];
    foreach (ctu_headers[i]) ctu_headers[i] = '0;
    foreach (region_flags[i]) region_flags[i] = '0;
    foreach (decoded[i]) decoded[i] = 0;
    error_count       = 0;
    decisions_checked = 0;
    if (orig != null && with_pruner) pruner.run(orig);

    tile_of_col = new[job.pic_ctu_cols()];
    for (int t = 0; t < int'(job.desc.tile_cols); t++) begin
      for (int c = job.col_bound(t); c < job.col_bound(t + 1); c++) tile_of_col[c] = t;
    end

    for (int t = 0; t < NumTiles; t++) begin
      tile   = t;
      beats  = syn[t];
      cursor = 0;
      if (t >= int'(job.desc.tile_cols) || job.col_bound(t) == job.col_bound(t + 1)) begin
        if (syn[t].size() != 0 || rec[t].size() != 0) fail($sformatf("tile %0d has beats", t));
        continue;
      end
      decode_tile();
      if (cursor != beats.size())
        fail($sformatf("tile %0d: %0d extra syntax beats", t, beats.size() - cursor));
      check_recon_tile(rec[t]);
    end
  endfunction

  protected function void decode_tile();
    int qp_prev = int'(job.desc.pic_qp);
    for (int row = 0; row < job.pic_ctu_rows(); row++) begin
      for (int col = job.col_bound(tile); col < job.col_bound(tile + 1); col++) begin
        if (!decode_ctu(col, row, qp_prev)) return;
      end
    end
  endfunction

  protected function bit next_beat(output logic [StreamWidth-1:0] data, input bit first);
    if (cursor >= beats.size()) begin
      fail($sformatf("tile %0d: syntax stream ends early", tile));
      data = '0;
      return 0;
    end
    data = beats[cursor].tdata;
    if (beats[cursor].tuser != first)
      fail($sformatf("tile %0d beat %0d: TUSER %b", tile, cursor, beats[cursor].tuser));
    if (beats[cursor].tdest != 2'(tile))
      fail($sformatf("tile %0d beat %0d: TDEST %0d", tile, cursor, beats[cursor].tdest));
    cursor++;
    return 1;
  endfunction

  // ===========================================================================
  // CTU
  // ===========================================================================

  protected function int chroma_qp(int qpi);
    int table_30_43[14] = '{29, 30, 31, 32, 33, 33, 34, 34, 35, 35, 36, 36, 37, 37};
    if (qpi < 30) return qpi;
    if (qpi > 43) return qpi - 6;
    return table_30_43[qpi-30];
  endfunction

  protected function bit decode_ctu(int ctu_x, int ctu_y, inout int qp_prev);
    logic [StreamWidth-1:0] header;
    logic [StreamWidth-1:0] region;
    int region_x;
    int region_y;
    int node_x;
    int node_y;
    int ctu_index;
    int start;
    bit any_coded;
    int last_qp;
    int index;

    start = cursor;
    ctu_index = ctu_y * job.pic_ctu_cols() + ctu_x;
    if (!next_beat(header, 1)) return 0;
    ctu_headers[ctu_index] = beats[start];
    if (header[3:0] != job.desc.job_tag || header[9:4] != 6'(ctu_x) || header[15:10] != 6'(ctu_y) ||
        header[17:16] != 2'(tile) || header[25] != 1'b1 || header[127:26] != '0) begin
      fail($sformatf("ctu (%0d,%0d): header %s", ctu_x, ctu_y, dy_model::describe_ctu_header(header)
           ));
    end

    ctu_qp      = $signed(header[24:18]);
    qp_prime_y  = ctu_qp + qp_bd_offset;
    qp_prime_c  = chroma_qp(ctu_qp < -qp_bd_offset ? -qp_bd_offset : ctu_qp) + qp_bd_offset;
    index       = ctu_qp < 0 ? 0 : ctu_qp;
    lambda      = int'(job.lambda[index]);
    lambda_satd = int'(job.lambda_satd[index]);

    any_coded   = 0;
    last_qp     = qp_prev;
    for (int r = 0; r < 4; r++) begin
      region_x = ctu_x * CtuSize + (r % 2) * RegionSize;
      region_y = ctu_y * CtuSize + (r / 2) * RegionSize;
      if (region_x >= width || region_y >= height) continue;

      // Region beat
      if (!next_beat(region, 0)) return 0;
      if (region[1:0] != 2'(r) || region[127:7] != '0) begin
        fail($sformatf(
             "ctu (%0d,%0d) region %0d: beat %s", ctu_x, ctu_y, r, dy_model::describe_region(region)
             ));
      end
      for (int k = 0; k < 4; k++) begin
        node_x = region_x + (k % 2) * 16;
        node_y = region_y + (k / 2) * 16;
        if (region[3+k] && (!region[2] || node_x >= width || node_y >= height)) begin
          fail($sformatf(
               "ctu (%0d,%0d) region %0d: split flag of 16x16 node %0d set", ctu_x, ctu_y, r, k));
        end
      end
      region_flags[4*ctu_index+r] = int'(region[6:0]);

      void'(decode_node(region_x, region_y, 32, region[6:0], 0, qp_prev, any_coded, last_qp));
    end

    for (int i = start; i < cursor; i++) begin
      if (beats[i].tlast != (i == cursor - 1))
        fail($sformatf("tile %0d beat %0d: TLAST %b", tile, i, beats[i].tlast));
    end
    qp_prev = last_qp;
    return 1;
  endfunction

  // Split flag of a node from its region beat
  protected function bit region_split(logic [6:0] flags, int x, int y, int size);
    if (size == 32) return flags[2];
    return flags[3+((y%32)/16)*2+(x%32)/16];
  endfunction

  // Decodes the node and returns its decided cost as the decisions define it
  protected function longint decode_node(int x, int y, int size, logic [6:0] flags, int depth,
                                         int qp_prev, inout bit any_coded, inout int last_qp);
    bit forced = (x + size > width) || (y + size > height);
    bit split;
    longint unsplit_cost;
    longint children_cost;
    longint limit;
    int unsplit_mode;

    split = (size == 8) ? 0 : region_split(flags, x, y, size);
    if (forced && !split)
      fail($sformatf("node (%0d,%0d) %0d crosses the edge unsplit", x, y, size));
    if (!split) return decode_cu(x, y, size, qp_prev, any_coded, last_qp);

    // Unsplit candidate with the neighbors the node saw when it opened
    unsplit_cost = -1;
    if (!forced && orig != null) unsplit_cost = evaluate_pu(x, y, size, unsplit_mode);

    children_cost = 0;
    for (int k = 0; k < 4; k++) begin
      int child_x = x + (k % 2) * (size / 2);
      int child_y = y + (k / 2) * (size / 2);
      if (child_x >= width || child_y >= height) continue;
      children_cost += decode_node(
          child_x, child_y, size / 2, flags, depth + 1, qp_prev, any_coded, last_qp
      );
    end
    if (forced) return children_cost;

    children_cost += (longint'(lambda) * longint'(job.weights.split)) >>> 12;
    if (orig != null) begin
      limit = longint'((size == 32) ? job.thresh.th32 : job.thresh.th16);
      if (!(children_cost < unsplit_cost)) begin
        fail($sformatf(
             "node (%0d,%0d) %0d split at cost %0d, unsplit %0d",
             x,
             y,
             size,
             children_cost,
             unsplit_cost
             ));
      end
      if (limit != 0 && unsplit_cost < limit) begin
        fail($sformatf("node (%0d,%0d) %0d split below its threshold", x, y, size));
      end
      decisions_checked++;
    end
    return children_cost;
  endfunction

  // ===========================================================================
  // CU
  // ===========================================================================

  protected function longint decode_cu(int x, int y, int size, int qp_prev, inout bit any_coded,
                                       inout int last_qp);
    logic [StreamWidth-1:0] data;
    bit nxn;
    int num_pu;
    int n;
    int mode[4];
    bit cbf[4];
    bit cbf_c[2];
    int ipm;
    int chroma_mode;
    dy_model_blk_t levels[4];
    dy_model_blk_t chroma_levels[2];
    longint cost;
    longint unsplit_cost;
    longint limit;
    int qp_y;
    int unsplit_mode;

    if (!next_beat(data, 0)) return 0;
    nxn = data[8];
    if (data[2:0] != 3'((x % CtuSize) / 8) || data[5:3] != 3'((y % CtuSize) / 8) ||
        data[7:6] != 2'(dy_model_lib::log2_size(
            size
        ) - 3) || (nxn && size != 8) || data[127:88] != '0) begin
      fail($sformatf("cu (%0d,%0d) %0d: beat %s", x, y, size, dy_model::describe_cu(data)));
    end

    num_pu = nxn ? 4 : 1;
    n      = nxn ? 4 : size;
    for (int k = 0; k < 4; k++) begin
      mode[k] = int'(data[24+16*k+:6]);
      cbf[k]  = data[9+k];
      if (k >= num_pu && (cbf[k] || data[24+16*k+:16] != '0))
        fail($sformatf("cu (%0d,%0d): PU %0d fields set", x, y, k));
    end
    cbf_c[0]    = data[13];
    cbf_c[1]    = data[14];
    ipm         = int'(data[17:15]);
    chroma_mode = int'(data[23:18]);

    // Coefficient beats in the order luma TU 0 to 3, Cb, Cr
    for (int k = 0; k < num_pu; k++) begin
      read_levels(n, cbf[k], levels[k]);
    end
    for (int c = 0; c < 2; c++) read_levels((size == 8) ? 4 : size / 2, cbf_c[c], chroma_levels[c]);

    // QpY of the CU
    if (cbf_c[0] || cbf_c[1] || (cbf[0] | cbf[1] | cbf[2] | cbf[3])) any_coded = 1;
    qp_y = any_coded ? ctu_qp : qp_prev;
    last_qp = qp_y;
    for (int j = 0; j < size / 8; j++) begin
      for (int i = 0; i < size / 8; i++) begin
        cu_qp[(y/8+j)*(width/8)+x/8+i] = qp_y;
      end
    end

    // Unsplit 8x8 candidate of an NxN CU, before its PUs are decoded
    unsplit_cost = -1;
    if (nxn && orig != null) unsplit_cost = evaluate_pu(x, y, 8, unsplit_mode);

    cost = 0;
    for (int k = 0; k < num_pu; k++) begin
      cost += decode_luma_pu(
          x + (k % 2) * 4 * (nxn ? 1 : 0),
          y + (k / 2) * 4 * (nxn ? 1 : 0),
          n,
          data[24+16*k+:16],
          cbf[k],
          levels[k]
      );
    end
    if (nxn) cost += (longint'(lambda) * longint'(job.weights.part)) >>> 12;

    if (orig != null) begin
      limit = longint'((size == 32) ? job.thresh.th32 : (size == 16) ? job.thresh.th16 : job.thresh.th8);
      if (nxn) begin
        if (!(cost < unsplit_cost))
          fail($sformatf("cu (%0d,%0d) NxN at cost %0d, 2Nx2N %0d", x, y, cost, unsplit_cost));
        if (limit != 0 && unsplit_cost < limit)
          fail($sformatf("cu (%0d,%0d) NxN below its threshold", x, y));
        decisions_checked++;
      end
    end

    decode_chroma(x, y, size, mode[0], ipm, chroma_mode, chroma_levels);
    return cost;
  endfunction

  // Levels of one TU in scan order, zero when its cbf is 0
  protected function void read_levels(int n, bit cbf, output dy_model_blk_t levels);
    logic [StreamWidth-1:0] data;
    dy_model_blk_t scanned;
    bit any;

    for (int i = 0; i < ModelMaxBlk; i++) begin
      levels[i]  = 0;
      scanned[i] = 0;
    end
    if (!cbf) return;
    any = 0;
    for (int b = 0; b < n * n / 8; b++) begin
      if (!next_beat(data, 0)) return;
      for (int i = 0; i < 8; i++) begin
        scanned[8*b+i] = $signed(data[16*i+:16]);
        if (scanned[8*b+i] != 0) any = 1;
      end
    end
    if (!any)
      fail($sformatf("tile %0d beat %0d: coded TU without a nonzero level", tile, cursor - 1));
    levels = scanned;
  endfunction

  // ===========================================================================
  // Neighbors
  // ===========================================================================

  protected function bit available(int x_cur, int x_nbr, int y_nbr);
    if (x_nbr < 0 || y_nbr < 0 || x_nbr >= width || y_nbr >= height) return 0;
    if (tile_of_col[x_nbr/CtuSize] != tile_of_col[x_cur/CtuSize]) return 0;
    return decoded[(y_nbr/4)*stride4+x_nbr/4];
  endfunction

  protected function void gather(int plane, int x, int y, int n, output dy_model_refs_t refs);
    dy_model_refs_t raw;
    dy_model_avail_t avail;
    int scale = (plane == 0) ? 1 : 2;

    for (int i = 0; i < ModelRefSize; i++) begin
      raw[i]   = 0;
      avail[i] = 0;
    end
    for (int i = 0; i < 2 * n; i++) begin
      avail[i] = available(x * scale, (x - 1) * scale, (y + i) * scale);
      if (avail[i]) raw[i] = pic.get(plane, x - 1, y + i);
      avail[ModelRefTop+i] = available(x * scale, (x + i) * scale, (y - 1) * scale);
      if (avail[ModelRefTop+i]) raw[ModelRefTop+i] = pic.get(plane, x + i, y - 1);
    end
    avail[ModelRefCorner] = available(x * scale, (x - 1) * scale, (y - 1) * scale);
    if (avail[ModelRefCorner]) raw[ModelRefCorner] = pic.get(plane, x - 1, y - 1);
    dy_model_lib::substitute(n, bit_depth, raw, avail, refs);
  endfunction

  protected function void mpm_of(int x, int y, output int mpm[3]);
    int mode_a = ModeDc;
    int mode_b = ModeDc;
    if (available(x, x - 1, y)) mode_a = modes[(y/4)*stride4+(x-1)/4];
    if ((y % CtuSize) != 0 && available(x, x, y - 1)) mode_b = modes[((y-1)/4)*stride4+x/4];
    dy_model_lib::derive_mpm(mode_a, mode_b, mpm);
  endfunction

  // ===========================================================================
  // Luma
  // ===========================================================================

  protected function longint decode_luma_pu(int x, int y, int n, logic [15:0] fields, bit cbf,
                                            dy_model_blk_t scanned);
    int mpm[3];
    int mode = int'(fields[5:0]);
    int parsed;
    int sorted[3];
    int swap;
    dy_model_refs_t refs;
    dy_model_refs_t used;
    dy_model_blk_t pred;
    dy_model_blk_t raster;
    dy_model_blk_t coef;
    dy_model_blk_t resid;
    dy_model_blk_t block;
    int scan;
    int nonzero;
    int bits;
    longint sse;
    longint cost;
    int chosen;

    mpm_of(x, y, mpm);

    // Mode from prev_intra_luma_pred_flag, mpm_idx and rem as H.265 parses them
    if (fields[6]) begin
      parsed = (fields[8:7] < 3) ? mpm[fields[8:7]] : -1;
      if (fields[13:9] != 0) fail($sformatf("pu (%0d,%0d): rem set with the MPM flag", x, y));
    end else begin
      sorted = mpm;
      for (int i = 0; i < 2; i++) begin
        for (int j = 0; j < 2 - i; j++) begin
          if (sorted[j] > sorted[j+1]) begin
            swap        = sorted[j];
            sorted[j]   = sorted[j+1];
            sorted[j+1] = swap;
          end
        end
      end
      parsed = int'(fields[13:9]);
      for (int i = 0; i < 3; i++) if (parsed >= sorted[i]) parsed++;
      if (fields[8:7] != 0) fail($sformatf("pu (%0d,%0d): mpm_idx set without the flag", x, y));
    end
    if (parsed != mode || mode > 34) begin
      fail($sformatf(
           "pu (%0d,%0d) %0d: mode %0d, syntax gives %0d (mpm %0d %0d %0d)",
           x,
           y,
           n,
           mode,
           parsed,
           mpm[0],
           mpm[1],
           mpm[2]
           ));
    end
    if (fields[15:14] != 0) fail($sformatf("pu (%0d,%0d): spare bits set", x, y));

    // Decision of this PU given its final neighbors
    if (orig != null) begin
      chosen = -1;
      void'(evaluate_pu(x, y, n, chosen));
      if (chosen != mode)
        fail($sformatf("pu (%0d,%0d) %0d: mode %0d, the rules give %0d", x, y, n, mode, chosen));
      decisions_checked++;
    end

    // Reconstruction
    gather(0, x, y, n, refs);
    dy_model_lib::filter_refs(n, mode, bit_depth, refs, used);
    dy_model_lib::predict(n, mode, 1, bit_depth, used, pred);
    scan = dy_model_lib::scan_index(n, mode, 1);
    for (int i = 0; i < ModelMaxBlk; i++) raster[i] = 0;
    for (int i = 0; i < n * n; i++) raster[dy_model_lib::scan_pos(n, scan, i)] = scanned[i];
    dy_model_lib::dequantize(n, qp_prime_y, bit_depth, raster, coef);
    dy_model_lib::inverse_transform(n, n == 4, bit_depth, coef, resid);
    sse = 0;
    for (int j = 0; j < n; j++) begin
      for (int i = 0; i < n; i++) begin
        pic.set(0, x + i, y + j, dy_model_lib::clip3(
                0, (1 << bit_depth) - 1, pred[j*n+i] + resid[j*n+i]));
        if (orig != null)
          sse += longint'((orig.get(0, x + i, y + j) - pic.get(0, x + i, y + j)) ** 2);
      end
    end
    for (int j = 0; j < n / 4; j++) begin
      for (int i = 0; i < n / 4; i++) begin
        decoded[(y/4+j)*stride4+x/4+i] = 1;
        modes[(y/4+j)*stride4+x/4+i]   = mode;
      end
    end

    // Cost of the decoded PU
    for (int i = 0; i < ModelMaxBlk; i++) block[i] = 0;
    for (int i = 0; i < n * n; i++) block[i] = scanned[i];
    bits = dy_model_lib::tu_bits(n, block, job.weights, nonzero);
    if ((nonzero != 0) != cbf) fail($sformatf("pu (%0d,%0d): cbf %b", x, y, cbf));
    bits = dy_model_lib::saturate_bits(
        longint'(bits) + dy_model_lib::mode_bits(mode, mpm, job.weights));
    cost = dy_model_lib::rd_cost(sse, lambda, bits);
    return cost;
  endfunction

  // Fast-mode decision of a PU from the current decoded state, returning its
  // J and mode
  protected function longint evaluate_pu(int x, int y, int n, output int chosen);
    int mpm[3];
    int list[ModelMaxCand];
    int num;
    int prune_mode[2] = '{0, 0};
    bit prune_valid[2] = '{0, 0};
    longint satd_cost[ModelMaxCand];
    int order[ModelMaxCand];
    dy_model_refs_t refs;
    dy_model_refs_t used;
    dy_model_blk_t block;
    dy_model_blk_t pred;
    dy_model_blk_t resid;
    dy_model_blk_t scanned;
    dy_model_blk_t recon;
    longint sse;
    int bits;
    int nonzero;
    longint cost;
    longint best;
    int best_index;
    int mode;

    mpm_of(x, y, mpm);
    if (with_pruner) pruner.modes(x / 8 * 8, y / 8 * 8, (n == 4) ? 8 : n, prune_mode, prune_valid);
    dy_model_lib::cand_list(mpm, prune_mode, prune_valid, list, num);
    gather(0, x, y, n, refs);
    for (int i = 0; i < ModelMaxBlk; i++) block[i] = 0;
    for (int j = 0; j < n; j++) begin
      for (int i = 0; i < n; i++) block[j*n+i] = orig.get(0, x + i, y + j);
    end

    for (int i = 0; i < ModelMaxCand; i++) satd_cost[i] = 0;
    for (int i = 0; i < num; i++) begin
      dy_model_lib::filter_refs(n, list[i], bit_depth, refs, used);
      dy_model_lib::predict(n, list[i], 1, bit_depth, used, pred);
      for (int j = 0; j < ModelMaxBlk; j++) resid[j] = block[j] - pred[j];
      satd_cost[i] = dy_model_lib::satd_cost(
          dy_model_lib::satd(
              n, resid
          ),
          lambda_satd,
          dy_model_lib::mode_bits(
              list[i], mpm, job.weights)
      );
    end
    dy_model_lib::shortlist(satd_cost, num, num_rdo, order);

    best = -1;
    best_index = ModelMaxCand;
    for (int s = 0; s < num_rdo && s < num; s++) begin
      mode = list[order[s]];
      dy_model_lib::filter_refs(n, mode, bit_depth, refs, used);
      dy_model_lib::predict(n, mode, 1, bit_depth, used, pred);
      dy_model_lib::code_block(n, n == 4, bit_depth, qp_prime_y, dy_model_lib::scan_index(n, mode, 1
                               ), block, pred, job.weights, scanned, recon, sse, bits, nonzero);
      bits = dy_model_lib::saturate_bits(
          longint'(bits) + dy_model_lib::mode_bits(mode, mpm, job.weights));
      cost = dy_model_lib::rd_cost(sse, lambda, bits);
      if (best < 0 || cost < best || (cost == best && order[s] < best_index)) begin
        best       = cost;
        best_index = order[s];
        chosen     = mode;
      end
    end
    return best;
  endfunction

  // ===========================================================================
  // Chroma
  // ===========================================================================

  protected function void decode_chroma(int x, int y, int size, int dm, int ipm, int chroma_mode,
                                        dy_model_blk_t scanned[2]);
    int n = (size == 8) ? 4 : size / 2;
    int expected;
    int table_mode[4] = '{ModePlanar, ModeVer, ModeHor, ModeDc};
    dy_model_refs_t refs;
    dy_model_blk_t pred;
    dy_model_blk_t raster;
    dy_model_blk_t coef;
    dy_model_blk_t resid;
    int scan;
    longint cost[2];
    longint sse;
    int bits;
    int nonzero;
    dy_model_blk_t block;
    dy_model_blk_t trial_scanned;
    dy_model_blk_t trial_recon;
    longint trial_cost;
    int other;

    expected = (ipm == 4) ? dm : (ipm < 4) ? ((table_mode[ipm] == dm) ? 34 : table_mode[ipm]) : -1;
    if (expected != chroma_mode)
      fail($sformatf("cu (%0d,%0d): chroma ipm %0d mode %0d, DM %0d", x, y, ipm, chroma_mode, dm));

    scan = dy_model_lib::scan_index(n, chroma_mode, 0);
    for (int c = 0; c < 2; c++) begin
      gather(c + 1, x / 2, y / 2, n, refs);
      dy_model_lib::predict(n, chroma_mode, 0, bit_depth, refs, pred);
      for (int i = 0; i < ModelMaxBlk; i++) raster[i] = 0;
      for (int i = 0; i < n * n; i++) raster[dy_model_lib::scan_pos(n, scan, i)] = scanned[c][i];
      dy_model_lib::dequantize(n, qp_prime_c, bit_depth, raster, coef);
      dy_model_lib::inverse_transform(n, 0, bit_depth, coef, resid);

      // Decision against the other candidate of the fast set
      if (orig != null) begin
        for (int i = 0; i < ModelMaxBlk; i++) block[i] = 0;
        for (int j = 0; j < n; j++) begin
          for (int i = 0; i < n; i++) block[j*n+i] = orig.get(c + 1, x / 2 + i, y / 2 + j);
        end
        cost[c] = 0;
        for (int m = 0; m < 2; m++) begin
          int candidate = (m == 0) ? dm : ModePlanar;
          if (m == 1 && dm == ModePlanar) continue;
          dy_model_lib::predict(n, candidate, 0, bit_depth, refs, pred);
          dy_model_lib::code_block(n, 0, bit_depth, qp_prime_c, dy_model_lib::scan_index(
                                   n, candidate, 0), block, pred, job.weights, trial_scanned,
                                   trial_recon, sse, bits, nonzero);
          if (c == 0)
            bits = dy_model_lib::saturate_bits(
                longint'(bits) + ((m == 0) ? job.weights.chroma_dm : job.weights.chroma_other)
            );
          trial_cost = dy_model_lib::rd_cost(sse, lambda, bits);
          if (m == 0) cost[c] += trial_cost;
          else cost[c] -= trial_cost;
        end
        dy_model_lib::predict(n, chroma_mode, 0, bit_depth, refs, pred);
      end

      for (int j = 0; j < n; j++) begin
        for (int i = 0; i < n; i++) begin
          pic.set(c + 1, x / 2 + i, y / 2 + j, dy_model_lib::clip3(
                  0, (1 << bit_depth) - 1, pred[j*n+i] + resid[j*n+i]));
        end
      end
    end

    // cost[] holds J(DM) - J(planar) per component
    if (orig != null && dm != ModePlanar) begin
      other = (cost[0] + cost[1] > 0) ? 0 : 4;
      if (other != ipm)
        fail($sformatf("cu (%0d,%0d): chroma ipm %0d, the rules give %0d", x, y, ipm, other));
      decisions_checked++;
    end
  endfunction

  // ===========================================================================
  // Recon stream
  // ===========================================================================

  protected function void check_recon_tile(dy_model_beat_t rec[$]);
    int index = 0;
    int start;
    int region_x;
    int region_y;
    int per_beat = (bit_depth > 8) ? 8 : 16;
    int lane = (bit_depth > 8) ? 16 : 8;
    int side;
    int plane_x;
    int plane_y;
    int expected;
    int got;
    int qp_field;
    int block_x;
    int block_y;
    logic [StreamWidth-1:0] header;
    logic [StreamWidth-1:0] data;
    logic [6:0] flags;

    for (int row = 0; row < job.pic_ctu_rows(); row++) begin
      for (int col = job.col_bound(tile); col < job.col_bound(tile + 1); col++) begin
        // Syntax header and region beats of the same CTU
        header = ctu_headers[row*job.pic_ctu_cols()+col].tdata;

        start  = index;
        if (index >= rec.size()) begin
          fail($sformatf("tile %0d: recon stream ends early", tile));
          return;
        end
        data = rec[index].tdata;
        if (!rec[index].tuser || data[25:0] != header[25:0] || data[127:26] != '0) begin
          fail($sformatf("ctu (%0d,%0d): recon header %h", col, row, data));
        end
        index++;

        for (int r = 0; r < 4; r++) begin
          region_x = col * CtuSize + (r % 2) * RegionSize;
          region_y = row * CtuSize + (r / 2) * RegionSize;
          if (region_x >= width || region_y >= height) continue;
          if (index >= rec.size()) begin
            fail($sformatf("tile %0d: recon stream ends early", tile));
            return;
          end
          data  = rec[index].tdata;
          flags = 7'(region_flags[4*(row*job.pic_ctu_cols()+col)+r]);
          index++;
          if (data[1:0] != 2'(r) || data[6:0] != flags || data[127:119] != '0) begin
            fail($sformatf(
                 "ctu (%0d,%0d) region %0d: header %s",
                 col,
                 row,
                 r,
                 dy_model::describe_region_header(
                     data
                 )
                 ));
          end
          for (int k = 0; k < 16; k++) begin
            block_x = region_x + 8 * ((k & 1) | ((k >> 1) & 2));
            block_y = region_y + 8 * (((k >> 1) & 1) | ((k >> 2) & 2));
            qp_field = $signed(data[7+7*k+:7]);
            expected = (block_x < width && block_y < height) ? cu_qp[(block_y/8)*(width/8)+block_x/8] : 0;
            if (qp_field != expected) begin
              fail($sformatf(
                   "ctu (%0d,%0d) region %0d block %0d: QpY %0d, expected %0d",
                   col,
                   row,
                   r,
                   k,
                   qp_field,
                   expected
                   ));
            end
          end

          for (int plane = 0; plane < 3; plane++) begin
            side = (plane == 0) ? 32 : 16;
            for (int b = 0; b < side * side / per_beat; b++) begin
              if (index >= rec.size()) begin
                fail($sformatf("tile %0d: recon stream ends early", tile));
                return;
              end
              data = rec[index].tdata;
              index++;
              for (int i = 0; i < per_beat; i++) begin
                plane_x = ((plane == 0) ? region_x : region_x / 2) + (b * per_beat + i) % side;
                plane_y = ((plane == 0) ? region_y : region_y / 2) + (b * per_beat + i) / side;
                expected = (plane_x < pic.plane_width[plane] && plane_y < pic.plane_height[plane]) ?
                           pic.get(plane, plane_x, plane_y) : 0;
                got = (lane == 8) ? int'(data[8*i+:8]) : int'(data[16*i+:16]);
                if (got != expected) begin
                  fail($sformatf(
                       "ctu (%0d,%0d) region %0d plane %0d (%0d,%0d): %0d, decoded %0d",
                       col,
                       row,
                       r,
                       plane,
                       plane_x,
                       plane_y,
                       got,
                       expected
                       ));
                end
              end
            end
          end
        end

        for (int i = start; i < index; i++) begin
          if (rec[i].tlast != (i == index - 1) || rec[i].tuser != (i == start) || rec[i].tdest != 2'(tile)) begin
            fail($sformatf(
                 "tile %0d recon beat %0d: TLAST %b TUSER %b TDEST %0d",
                 tile,
                 i,
                 rec[i].tlast,
                 rec[i].tuser,
                 rec[i].tdest
                 ));
          end
        end
      end
    end
    if (index != rec.size())
      fail($sformatf("tile %0d: %0d extra recon beats", tile, rec.size() - index));
  endfunction

endclass
