// =============================================================================
// dy_model_enc.svh : picture-level encoder model and record packing
// =============================================================================

class dy_model;

  dy_cfg_t                   cfg;
  int                        bit_depth;
  int                        num_rdo;
  dy_model_search_e          search;
  bit                        keep_notes;
  bit                        with_pruner;
  dy_model_pruner            pruner;

  // ===========================================================================
  // Results of the last run
  // ===========================================================================

  string                     error;
  dy_model_picture           recon;
  dy_model_beat_t            syn_beats      [NumTiles][ $];
  dy_model_beat_t            rec_beats      [NumTiles][ $];
  string                     syn_notes      [NumTiles][ $];
  string                     rec_notes      [NumTiles][ $];
  dy_model_ctu               ctus           [NumTiles][ $];
  longint                    luma_cost;
  longint                    chroma_cost;
  // By log2 PU size minus 2
  int                        luma_mode_count[       4][35];

  // ===========================================================================
  // Job state
  // ===========================================================================

  protected dy_model_picture orig;
  protected dy_model_job     job;
  protected int              width;
  protected int              height;
  protected int              qp_bd_offset;
  protected int              tile_of_col    [      ];
  protected int              mode_map       [      ];
  protected int              map_stride;
  protected int              ctu_qp;
  protected int              qp_prime_y;
  protected int              qp_prime_c;
  protected int              lambda;
  protected int              lambda_satd;

  function new(dy_cfg_t variant);
    cfg          = variant;
    bit_depth    = int'(cfg.BitDepth);
    num_rdo      = int'(cfg.NumRdoCand);
    qp_bd_offset = 6 * (bit_depth - 8);
    search       = DyModelFast;
    keep_notes   = 1;
    with_pruner  = 1;
    pruner       = new;
  endfunction

  // Pruner modes of the block at (x, y) of size n (8 for a 4x4 PU's block)
  virtual function void pruner_modes(int x, int y, int n, output int mode[2], output bit valid[2]);
    mode  = '{0, 0};
    valid = '{0, 0};
    if (with_pruner) pruner.modes(x, y, n, mode, valid);
  endfunction

  // ===========================================================================
  // Picture walk
  // ===========================================================================

  function void run(dy_model_picture pic, dy_model_job descriptor);
    int tiles;
    int qp_prev;
    dy_model_ctu ctu;

    for (int t = 0; t < NumTiles; t++) begin
      syn_beats[t].delete();
      rec_beats[t].delete();
      syn_notes[t].delete();
      rec_notes[t].delete();
      ctus[t].delete();
    end
    foreach (luma_mode_count[i, j]) luma_mode_count[i][j] = 0;
    luma_cost   = 0;
    chroma_cost = 0;

    job         = descriptor;
    orig        = pic;
    error       = job.check(bit_depth);
    if (error == "" && (pic.width != int'(job.desc.width) || pic.height != int'(job.desc.height) ||
                        pic.bit_depth != bit_depth)) begin
      error = "picture does not match the descriptor";
    end
    if (error != "") return;

    width      = pic.width;
    height     = pic.height;
    recon      = new(width, height, bit_depth);
    map_stride = width / 4;
    mode_map   = new[(width / 4) * (height / 4)];
    foreach (mode_map[i]) mode_map[i] = ModeDc;
    if (with_pruner && search == DyModelFast) pruner.run(pic);

    tiles = int'(job.desc.tile_cols);
    tile_of_col = new[job.pic_ctu_cols()];
    for (int t = 0; t < tiles; t++) begin
      for (int c = job.col_bound(t); c < job.col_bound(t + 1); c++) tile_of_col[c] = t;
    end

    // Tiles share no neighbors, so they are coded one after another
    for (int t = 0; t < tiles; t++) begin
      qp_prev = int'(job.desc.pic_qp);
      for (int row = 0; row < job.pic_ctu_rows(); row++) begin
        for (int col = job.col_bound(t); col < job.col_bound(t + 1); col++) begin
          ctu = code_ctu(t, col, row, qp_prev);
          qp_prev = ctu.cus[ctu.cus.size()-1].qp_y;
          ctus[t].push_back(ctu);
          luma_cost += ctu.luma_cost;
          chroma_cost += ctu.chroma_cost;
          pack_syntax(ctu);
          pack_recon(ctu);
          drop_levels(ctu);
        end
      end
    end
  endfunction

  // ===========================================================================
  // CTU
  // ===========================================================================

  protected function int chroma_qp(int qpi);
    if (qpi < 30) return qpi;
    if (qpi > 43) return qpi - 6;
    case (qpi)
      30:      return 29;
      31:      return 30;
      32:      return 31;
      33:      return 32;
      34, 35:  return 33;
      36, 37:  return 34;
      38, 39:  return 35;
      40, 41:  return 36;
      default: return 37;
    endcase
  endfunction

  protected function dy_model_ctu code_ctu(int tile, int ctu_x, int ctu_y, int qp_prev);
    dy_model_ctu ctu = new;
    dy_model_cu region_cus[$];
    int region_x;
    int region_y;
    int first_coded;
    int index;

    ctu.tile = tile;
    ctu.ctu_x = ctu_x;
    ctu.ctu_y = ctu_y;
    ctu.qp_pred = qp_prev;
    ctu_qp =
        dy_model_lib::clip3(-qp_bd_offset, 51, int'(job.desc.pic_qp) + job.delta_qp(ctu_x, ctu_y));
    ctu.qp = ctu_qp;
    qp_prime_y = ctu_qp + qp_bd_offset;
    qp_prime_c = chroma_qp(dy_model_lib::clip3(-qp_bd_offset, 57, ctu_qp)) + qp_bd_offset;
    index = dy_model_lib::clip3(0, NumQpEntries - 1, ctu_qp);
    lambda = int'(job.lambda[index]);
    lambda_satd = int'(job.lambda_satd[index]);

    for (int r = 0; r < 4; r++) begin
      region_x = ctu_x * CtuSize + (r % 2) * RegionSize;
      region_y = ctu_y * CtuSize + (r / 2) * RegionSize;
      ctu.region_present[r] = region_x < width && region_y < height;
      if (!ctu.region_present[r]) continue;

      region_cus.delete();
      ctu.luma_cost += eval_node(region_x, region_y, RegionSize, region_cus);

      // Chroma follows the decided quadtree in decoding order
      foreach (region_cus[i]) begin
        code_chroma(region_cus[i]);
        ctu.chroma_cost += region_cus[i].chroma_cost;
        ctu.cus.push_back(region_cus[i]);
      end
    end

    // Split flags from the final CUs
    for (int r = 0; r < 4; r++) begin
      ctu.split32[r] = 0;
      for (int k = 0; k < 4; k++) ctu.split16[4*r+k] = 0;
      if (!ctu.region_present[r]) continue;
      region_x = ctu_x * CtuSize + (r % 2) * RegionSize;
      region_y = ctu_y * CtuSize + (r / 2) * RegionSize;
      foreach (ctu.cus[i]) begin
        if (!covers(ctu.cus[i], region_x, region_y, 32)) continue;
        if (ctu.cus[i].size < 32) ctu.split32[r] = 1;
        for (int k = 0; k < 4; k++) begin
          if (ctu.cus[i].size < 16 && covers(
                  ctu.cus[i], region_x + (k % 2) * 16, region_y + (k / 2) * 16, 16
              )) begin
            ctu.split16[4*r+k] = 1;
          end
        end
      end
    end

    // Decoder QpY: the predicted QP up to the first coded CU
    first_coded = ctu.cus.size();
    foreach (ctu.cus[i]) begin
      if (ctu.cus[i].coded()) begin
        first_coded = i;
        break;
      end
    end
    foreach (ctu.cus[i]) ctu.cus[i].qp_y = (i < first_coded) ? qp_prev : ctu_qp;

    foreach (ctu.cus[i]) begin
      for (int k = 0; k < ctu.cus[i].num_pu(); k++) begin
        luma_mode_count[dy_model_lib::log2_size(ctu.cus[i].pu[k].size)-2][ctu.cus[i].pu[k].mode]++;
      end
    end
    return ctu;
  endfunction

  // Levels live on in the syntax beats only, to keep large pictures small
  protected function void drop_levels(dy_model_ctu ctu);
    foreach (ctu.cus[i]) begin
      for (int k = 0; k < ctu.cus[i].num_pu(); k++) ctu.cus[i].pu[k].scanned.delete();
      for (int c = 0; c < 2; c++) ctu.cus[i].chroma[c].scanned.delete();
    end
  endfunction

  protected function bit covers(dy_model_cu cu, int x, int y, int size);
    return cu.x >= x && cu.x < x + size && cu.y >= y && cu.y < y + size;
  endfunction

  // ===========================================================================
  // Quadtree
  // ===========================================================================

  protected function longint threshold(int size);
    if (search == DyModelExhaustive) return 0;
    case (size)
      32:      return longint'(job.thresh.th32);
      16:      return longint'(job.thresh.th16);
      default: return longint'(job.thresh.th8);
    endcase
  endfunction

  protected function longint flag_cost(int weight);
    return (longint'(lambda) * longint'(weight)) >>> 12;
  endfunction

  // Decided cost of the node. Its final CUs are appended to cus, and the
  // working reconstruction and modes hold the winner on return.
  protected function longint eval_node(int x, int y, int size, ref dy_model_cu cus[$]);
    bit               forced;
    dy_model_result_t unsplit;
    dy_model_result_t part       [4];
    dy_model_cu       children   [$];
    longint           split_cost;
    longint           limit;
    int               child_x;
    int               child_y;

    forced = (x + size > width) || (y + size > height);

    if (!forced) begin
      eval_luma_pu(x, y, size, unsplit);
      limit = threshold(size);
      if (limit != 0 && unsplit.cost < limit) begin
        commit_luma(unsplit, x, y);
        cus.push_back(make_cu(x, y, size, 0, unsplit, part));
        return unsplit.cost;
      end
    end

    if (size == 8) begin
      split_cost = 0;
      for (int k = 0; k < 4; k++) begin
        child_x = x + (k % 2) * 4;
        child_y = y + (k / 2) * 4;
        eval_luma_pu(child_x, child_y, 4, part[k]);
        commit_luma(part[k], child_x, child_y);
        split_cost += part[k].cost;
      end
      split_cost += flag_cost(int'(job.weights.part));
      if (split_cost < unsplit.cost) begin
        cus.push_back(make_cu(x, y, 8, 1, unsplit, part));
        cus[cus.size()-1].luma_cost = split_cost;
        return split_cost;
      end
    end else begin
      split_cost = 0;
      for (int k = 0; k < 4; k++) begin
        child_x = x + (k % 2) * (size / 2);
        child_y = y + (k / 2) * (size / 2);
        if (child_x >= width || child_y >= height) continue;
        split_cost += eval_node(child_x, child_y, size / 2, children);
      end
      if (!forced) split_cost += flag_cost(int'(job.weights.split));
      if (forced || split_cost < unsplit.cost) begin
        foreach (children[i]) cus.push_back(children[i]);
        return split_cost;
      end
    end

    // The unsplit candidate wins, so its samples and mode replace the children's
    commit_luma(unsplit, x, y);
    cus.push_back(make_cu(x, y, size, 0, unsplit, part));
    return unsplit.cost;
  endfunction

  protected function dy_model_cu make_cu(int x, int y, int size, bit nxn, dy_model_result_t whole,
                                         dy_model_result_t part[4]);
    dy_model_cu cu = new;
    cu.x    = x;
    cu.y    = y;
    cu.size = size;
    cu.nxn  = nxn;
    if (nxn) begin
      for (int k = 0; k < 4; k++) cu.pu[k] = dy_model_block::of_result(part[k]);
    end else begin
      cu.pu[0] = dy_model_block::of_result(whole);
      cu.luma_cost = whole.cost;
    end
    return cu;
  endfunction

  protected function void commit_luma(dy_model_result_t pu, int x, int y);
    for (int j = 0; j < pu.size; j++) begin
      for (int i = 0; i < pu.size; i++) recon.set(0, x + i, y + j, pu.recon[j*pu.size+i]);
    end
    for (int j = 0; j < pu.size / 4; j++) begin
      for (int i = 0; i < pu.size / 4; i++) mode_map[(y/4+j)*map_stride+x/4+i] = pu.mode;
    end
  endfunction

  // ===========================================================================
  // Neighbors
  // ===========================================================================

  protected function int zorder(int x4, int y4);
    int z = 0;
    for (int b = 0; b < 4; b++) begin
      z |= (((x4 >> b) & 1) << (2 * b)) | (((y4 >> b) & 1) << (2 * b + 1));
    end
    return z;
  endfunction

  // H.265 z-scan availability in luma coordinates, with tiles
  protected function bit available(int x_cur, int y_cur, int x_nbr, int y_nbr);
    if (x_nbr < 0 || y_nbr < 0 || x_nbr >= width || y_nbr >= height) return 0;
    if (tile_of_col[x_nbr/CtuSize] != tile_of_col[x_cur/CtuSize]) return 0;
    if (y_nbr / CtuSize != y_cur / CtuSize) return y_nbr / CtuSize < y_cur / CtuSize;
    if (x_nbr / CtuSize != x_cur / CtuSize) return x_nbr / CtuSize < x_cur / CtuSize;
    return zorder(
        (x_nbr % CtuSize) / 4, (y_nbr % CtuSize) / 4
    ) < zorder(
        (x_cur % CtuSize) / 4, (y_cur % CtuSize) / 4
    );
  endfunction

  // Raw reference samples of the n x n block at (x, y) of a plane
  protected function void gather_refs(int plane, int x, int y, int n, output dy_model_refs_t raw,
                                      output dy_model_avail_t avail);
    int scale = (plane == 0) ? 1 : 2;
    int x_nbr;
    int y_nbr;

    for (int i = 0; i < ModelRefSize; i++) begin
      raw[i]   = 0;
      avail[i] = 0;
    end
    for (int i = 0; i < ModelRefSize; i++) begin
      if (i < ModelRefCorner) begin
        if (i >= 2 * n) continue;
        x_nbr = x - 1;
        y_nbr = y + i;
      end else if (i == ModelRefCorner) begin
        x_nbr = x - 1;
        y_nbr = y - 1;
      end else begin
        if (i - ModelRefTop >= 2 * n) continue;
        x_nbr = x + i - ModelRefTop;
        y_nbr = y - 1;
      end
      avail[i] = available(x * scale, y * scale, x_nbr * scale, y_nbr * scale);
      if (avail[i]) raw[i] = recon.get(plane, x_nbr, y_nbr);
    end
  endfunction

  protected function void get_orig(int plane, int x, int y, int n, output dy_model_blk_t block);
    for (int i = 0; i < ModelMaxBlk; i++) block[i] = 0;
    for (int j = 0; j < n; j++) begin
      for (int i = 0; i < n; i++) block[j*n+i] = orig.get(plane, x + i, y + j);
    end
  endfunction

  protected function int neighbor_mode(int x_cur, int y_cur, int x_nbr, int y_nbr);
    if (!available(x_cur, y_cur, x_nbr, y_nbr)) return ModeDc;
    return mode_map[(y_nbr/4)*map_stride+x_nbr/4];
  endfunction

  // ===========================================================================
  // Luma PU
  // ===========================================================================

  protected function void eval_luma_pu(int x, int y, int n, output dy_model_result_t best);
    dy_model_refs_t   raw;
    dy_model_refs_t   refs;
    dy_model_refs_t   smoothed;
    dy_model_avail_t  avail;
    dy_model_blk_t    block;
    dy_model_blk_t    pred;
    dy_model_blk_t    resid;
    int               mpm        [           3];
    int               mode_a;
    int               mode_b;
    int               prune_mode [           2];
    bit               prune_valid[           2];
    int               list       [ModelMaxCand];
    int               num;
    longint           cost       [ModelMaxCand];
    int               order      [ModelMaxCand];
    int               best_index;
    dy_model_result_t trial;

    gather_refs(0, x, y, n, raw, avail);
    dy_model_lib::substitute(n, bit_depth, raw, avail, refs);
    dy_model_lib::smooth_refs(n, bit_depth, refs, smoothed);
    get_orig(0, x, y, n, block);

    mode_a = neighbor_mode(x, y, x - 1, y);
    mode_b = ((y - 1) < (y / CtuSize) * CtuSize) ? int'(ModeDc) : neighbor_mode(x, y, x, y - 1);
    dy_model_lib::derive_mpm(mode_a, mode_b, mpm);

    // All 35 modes through RDO
    if (search == DyModelExhaustive) begin
      for (int mode = 0; mode < 35; mode++) begin
        rdo_luma(n, mode, mpm, dy_model_lib::filter_flag(n, mode) ? smoothed : refs, block, trial);
        if (mode == 0 || trial.cost < best.cost) best = trial;
      end
      return;
    end

    // Candidate list and SATD shortlist
    pruner_modes(x / 8 * 8, y / 8 * 8, (n == 4) ? 8 : n, prune_mode, prune_valid);
    dy_model_lib::cand_list(mpm, prune_mode, prune_valid, list, num);
    for (int i = 0; i < ModelMaxCand; i++) cost[i] = 0;
    for (int i = 0; i < num; i++) begin
      dy_model_lib::predict(n, list[i], 1, bit_depth, dy_model_lib::filter_flag(n, list[i]
                            ) ? smoothed : refs, pred);
      for (int j = 0; j < ModelMaxBlk; j++) resid[j] = block[j] - pred[j];
      cost[i] = dy_model_lib::satd_cost(
          dy_model_lib::satd(
              n, resid
          ),
          lambda_satd,
          dy_model_lib::mode_bits(
              list[i], mpm, job.weights)
      );
    end
    dy_model_lib::shortlist(cost, num, num_rdo, order);

    // RDO of the shortlist, ties to the lower list index
    best_index = ModelMaxCand;
    for (int s = 0; s < num_rdo && s < num; s++) begin
      rdo_luma(n, list[order[s]], mpm, dy_model_lib::filter_flag(n, list[order[s]]
               ) ? smoothed : refs, block, trial);
      if (s == 0 || trial.cost < best.cost || (trial.cost == best.cost && order[s] < best_index)) begin
        best       = trial;
        best_index = order[s];
      end
    end
  endfunction

  protected function void rdo_luma(int n, int mode, int mpm[3], dy_model_refs_t refs,
                                   dy_model_blk_t block, output dy_model_result_t result);
    dy_model_blk_t pred;
    int tu_bits;

    result.size = n;
    result.mode = mode;
    result.mpm  = mpm;
    dy_model_lib::mode_syntax(mode, mpm, result.mpm_flag, result.mpm_idx, result.rem);
    dy_model_lib::predict(n, mode, 1, bit_depth, refs, pred);
    result.scan = dy_model_lib::scan_index(n, mode, 1);
    dy_model_lib::code_block(n, n == 4, bit_depth, qp_prime_y, result.scan, block, pred,
                             job.weights, result.scanned, result.recon, result.sse, tu_bits,
                             result.nonzero);
    result.bits = dy_model_lib::saturate_bits(
        longint'(tu_bits) + dy_model_lib::mode_bits(mode, mpm, job.weights));
    result.cost = dy_model_lib::rd_cost(result.sse, lambda, result.bits);
  endfunction

  // ===========================================================================
  // Chroma of a final CU
  // ===========================================================================

  protected function void code_chroma(dy_model_cu cu);
    int               n = (cu.size == 8) ? 4 : cu.size / 2;
    int               x = cu.x / 2;
    int               y = cu.y / 2;
    int               dm = cu.pu[0].mode;
    int               num;
    int               ipm                                  [5];
    int               mode                                 [5];
    dy_model_refs_t   raw                                  [2];
    dy_model_refs_t   refs                                 [2];
    dy_model_avail_t  avail;
    dy_model_blk_t    block                                [2];
    dy_model_blk_t    pred;
    dy_model_result_t trial                                [2];
    dy_model_result_t best                                 [2];
    longint           cost;
    longint           best_cost;
    int               extra;
    int               tu_bits;

    for (int c = 0; c < 2; c++) begin
      gather_refs(c + 1, x, y, n, raw[c], avail);
      dy_model_lib::substitute(n, bit_depth, raw[c], avail, refs[c]);
      get_orig(c + 1, x, y, n, block[c]);
    end

    // DM first, so that it keeps equal costs
    ipm[0]  = 4;
    mode[0] = dm;
    num     = 1;
    if (search == DyModelExhaustive) begin
      for (int i = 0; i < 4; i++) begin
        ipm[num]  = i;
        mode[num] = chroma_mode_of(i, dm);
        num++;
      end
    end else if (dm != ModePlanar) begin
      ipm[num]  = 0;
      mode[num] = ModePlanar;
      num++;
    end

    best_cost = 0;
    for (int i = 0; i < num; i++) begin
      cost = 0;
      for (int c = 0; c < 2; c++) begin
        trial[c].size = n;
        trial[c].mode = mode[i];
        trial[c].scan = dy_model_lib::scan_index(n, mode[i], 0);
        dy_model_lib::predict(n, mode[i], 0, bit_depth, refs[c], pred);
        dy_model_lib::code_block(n, 0, bit_depth, qp_prime_c, trial[c].scan, block[c], pred,
                                 job.weights, trial[c].scanned, trial[c].recon, trial[c].sse,
                                 tu_bits, trial[c].nonzero);
        extra = (c == 1) ? 0 : (ipm[i] == 4) ? int'(job.weights.chroma_dm) :
                                               int'(job.weights.chroma_other);
        trial[c].bits = dy_model_lib::saturate_bits(longint'(tu_bits) + extra);
        trial[c].cost = dy_model_lib::rd_cost(trial[c].sse, lambda, trial[c].bits);
        cost += trial[c].cost;
      end
      if (i == 0 || cost < best_cost) begin
        best_cost      = cost;
        best           = trial;
        cu.chroma_ipm  = ipm[i];
        cu.chroma_mode = mode[i];
      end
    end
    cu.chroma_cost = best_cost;

    for (int c = 0; c < 2; c++) begin
      cu.chroma[c] = dy_model_block::of_result(best[c]);
      for (int j = 0; j < n; j++) begin
        for (int i = 0; i < n; i++) recon.set(c + 1, x + i, y + j, best[c].recon[j*n+i]);
      end
    end
  endfunction

  // intra_chroma_pred_mode 0 to 3, H.265 clause 8.4.3
  static function int chroma_mode_of(int ipm, int dm);
    int mode;
    case (ipm)
      0:       mode = ModePlanar;
      1:       mode = ModeVer;
      2:       mode = ModeHor;
      3:       mode = ModeDc;
      default: return dm;
    endcase
    return (mode == dm) ? 34 : mode;
  endfunction

  // ===========================================================================
  // Syntax record
  // ===========================================================================

  protected function void push_beat(bit syntax, int tile, logic [StreamWidth-1:0] data,
                                    string note);
    dy_model_beat_t beat;
    beat.tdata = data;
    beat.tlast = 0;
    beat.tuser = 0;
    beat.tdest = 2'(tile);
    if (syntax) begin
      if (syn_beats[tile].size() == 0 || syn_beats[tile][syn_beats[tile].size()-1].tlast)
        beat.tuser = 1;
      syn_beats[tile].push_back(beat);
      if (keep_notes) syn_notes[tile].push_back(note);
    end else begin
      if (rec_beats[tile].size() == 0 || rec_beats[tile][rec_beats[tile].size()-1].tlast)
        beat.tuser = 1;
      rec_beats[tile].push_back(beat);
      if (keep_notes) rec_notes[tile].push_back(note);
    end
  endfunction

  protected function logic [StreamWidth-1:0] ctu_header(dy_model_ctu ctu);
    logic [StreamWidth-1:0] data = '0;
    data[3:0]   = job.desc.job_tag;
    data[9:4]   = 6'(ctu.ctu_x);
    data[15:10] = 6'(ctu.ctu_y);
    data[17:16] = 2'(ctu.tile);
    data[24:18] = 7'(ctu.qp);
    data[25]    = 1'b1;
    return data;
  endfunction

  // Index and split flags of a region, shared by both records
  protected function logic [6:0] region_fields(dy_model_ctu ctu, int region);
    logic [6:0] fields;
    fields[1:0] = 2'(region);
    fields[2]   = ctu.split32[region];
    for (int k = 0; k < 4; k++) fields[3+k] = ctu.split16[4*region+k];
    return fields;
  endfunction

  protected function int region_of(dy_model_cu cu);
    return ((cu.y % CtuSize) / RegionSize) * 2 + (cu.x % CtuSize) / RegionSize;
  endfunction

  protected function logic [StreamWidth-1:0] cu_beat(dy_model_cu cu);
    logic [StreamWidth-1:0] data = '0;
    data[2:0] = 3'((cu.x % CtuSize) / 8);
    data[5:3] = 3'((cu.y % CtuSize) / 8);
    data[7:6] = 2'(dy_model_lib::log2_size(cu.size) - 3);
    data[8]   = cu.nxn;
    for (int k = 0; k < 4; k++) data[9+k] = cu.cbf_luma(k);
    data[13]    = cu.chroma[0].nonzero != 0;
    data[14]    = cu.chroma[1].nonzero != 0;
    data[17:15] = 3'(cu.chroma_ipm);
    data[23:18] = 6'(cu.chroma_mode);
    for (int k = 0; k < cu.num_pu(); k++) begin
      data[24+16*k+:6] = 6'(cu.pu[k].mode);
      data[24+16*k+6] = cu.pu[k].mpm_flag;
      data[24+16*k+7+:2] = 2'(cu.pu[k].mpm_idx);
      data[24+16*k+9+:5] = 5'(cu.pu[k].rem);
    end
    return data;
  endfunction

  protected function void push_levels(int tile, dy_model_block block, string name);
    logic [StreamWidth-1:0] data;
    int count = block.size * block.size;
    for (int b = 0; b < count / 8; b++) begin
      data = '0;
      for (int i = 0; i < 8; i++) data[16*i+:16] = 16'(block.scanned[8*b+i]);
      push_beat(1, tile, data, $sformatf("%s beat %0d", name, b));
    end
  endfunction

  protected function void pack_syntax(dy_model_ctu ctu);
    logic [StreamWidth-1:0] data;
    string where;
    int last;

    where = $sformatf("ctu (%0d,%0d)", ctu.ctu_x, ctu.ctu_y);
    push_beat(1, ctu.tile, ctu_header(ctu), {where, " syntax header"});
    for (int r = 0; r < 4; r++) begin
      if (!ctu.region_present[r]) continue;
      data = '0;
      data[6:0] = region_fields(ctu, r);
      push_beat(1, ctu.tile, data, $sformatf("%s region %0d flags", where, r));

      foreach (ctu.cus[i]) begin
        dy_model_cu cu = ctu.cus[i];
        string cu_name;
        if (region_of(cu) != r) continue;
        cu_name = $sformatf("%s cu (%0d,%0d) %0dx%0d", where, cu.x, cu.y, cu.size, cu.size);
        push_beat(1, ctu.tile, cu_beat(cu), {cu_name, " cu beat"});
        for (int k = 0; k < cu.num_pu(); k++) begin
          if (cu.cbf_luma(k))
            push_levels(ctu.tile, cu.pu[k], $sformatf("%s luma tu %0d", cu_name, k));
        end
        if (cu.chroma[0].nonzero != 0) push_levels(ctu.tile, cu.chroma[0], {cu_name, " cb"});
        if (cu.chroma[1].nonzero != 0) push_levels(ctu.tile, cu.chroma[1], {cu_name, " cr"});
      end
    end
    last = syn_beats[ctu.tile].size() - 1;
    syn_beats[ctu.tile][last].tlast = 1;
  endfunction

  // ===========================================================================
  // Recon record
  // ===========================================================================

  protected function void pack_recon(dy_model_ctu ctu);
    logic [StreamWidth-1:0] data;
    string where;
    int qp_grid[64];
    int region_x;
    int region_y;
    int block_x;
    int block_y;
    int per_beat = (bit_depth > 8) ? 8 : 16;
    int lane = (bit_depth > 8) ? 16 : 8;
    int side;
    int plane_x;
    int plane_y;
    int value;
    int last;

    where = $sformatf("ctu (%0d,%0d)", ctu.ctu_x, ctu.ctu_y);
    data  = ctu_header(ctu);
    push_beat(0, ctu.tile, data, {where, " recon header"});

    // QpY of every 8x8 block of the CTU, raster
    foreach (qp_grid[i]) qp_grid[i] = 0;
    foreach (ctu.cus[i]) begin
      dy_model_cu cu = ctu.cus[i];
      for (int j = 0; j < cu.size / 8; j++) begin
        for (int k = 0; k < cu.size / 8; k++) begin
          qp_grid[((cu.y%CtuSize)/8+j)*8+(cu.x%CtuSize)/8+k] = cu.qp_y;
        end
      end
    end

    for (int r = 0; r < 4; r++) begin
      if (!ctu.region_present[r]) continue;
      region_x = ctu.ctu_x * CtuSize + (r % 2) * RegionSize;
      region_y = ctu.ctu_y * CtuSize + (r / 2) * RegionSize;

      data = '0;
      data[6:0] = region_fields(ctu, r);
      for (int k = 0; k < 16; k++) begin
        block_x = (k & 1) | ((k >> 1) & 2);
        block_y = ((k >> 1) & 1) | ((k >> 2) & 2);
        if (region_x + 8 * block_x < width && region_y + 8 * block_y < height) begin
          data[7+7*k+:7] = 7'(qp_grid[((r/2)*4+block_y)*8+(r%2)*4+block_x]);
        end
      end
      push_beat(0, ctu.tile, data, $sformatf("%s region %0d header", where, r));

      for (int plane = 0; plane < 3; plane++) begin
        side = (plane == 0) ? 32 : 16;
        for (int b = 0; b < side * side / per_beat; b++) begin
          data = '0;
          for (int i = 0; i < per_beat; i++) begin
            plane_x = ((plane == 0) ? region_x : region_x / 2) + (b * per_beat + i) % side;
            plane_y = ((plane == 0) ? region_y : region_y / 2) + (b * per_beat + i) / side;
            value   = 0;
            if (plane_x < recon.plane_width[plane] && plane_y < recon.plane_height[plane]) begin
              value = recon.get(plane, plane_x, plane_y);
            end
            if (lane == 8) data[8*i+:8] = 8'(value);
            else data[16*i+:16] = 16'(value);
          end
          push_beat(0, ctu.tile, data, $sformatf(
                    "%s region %0d %s beat %0d",
                    where,
                    r,
                    plane == 0 ? "luma" : plane == 1 ? "cb" : "cr",
                    b
                    ));
        end
      end
    end
    last = rec_beats[ctu.tile].size() - 1;
    rec_beats[ctu.tile][last].tlast = 1;
  endfunction

  // Syntax beats in the dump format of dy_hevc_stream.py, for the model's
  // beats or those of the design
  static function bit save_syntax(string file_name, dy_model_job descriptor, int sample_depth,
                                  dy_model_beat_t beats[NumTiles][$]);
    int fd;
    int pic_qp = int'(descriptor.desc.pic_qp);

    fd = $fopen(file_name, "w");
    if (fd == 0) return 0;
    $fwrite(fd, "%0d %0d %0d %0d %0d\n", descriptor.desc.width, descriptor.desc.height,
            sample_depth, descriptor.desc.tile_cols, pic_qp);
    for (int t = 0; t < NumTiles; t++) begin
      foreach (beats[t][i]) begin
        $fwrite(fd, "%0d %h %0d %0d\n", t, beats[t][i].tdata, beats[t][i].tuser, beats[t][i].tlast);
      end
    end
    $fclose(fd);
    return 1;
  endfunction

  // ===========================================================================
  // Beat decoding for mismatch reports
  // ===========================================================================

  // Sign-extended field of a beat
  static function int signed_field(logic [StreamWidth-1:0] data, int low, int size);
    int value = 0;
    for (int i = 0; i < size; i++) value |= int'(data[low+i]) << i;
    if (data[low+size-1]) value -= 1 << size;
    return value;
  endfunction

  static function string describe_ctu_header(logic [StreamWidth-1:0] data);
    return $sformatf(
        "tag %0d ctu (%0d,%0d) tile %0d qp %0d split64 %b rest %0h",
        data[3:0],
        data[9:4],
        data[15:10],
        data[17:16],
        signed_field(
            data, 18, 7
        ),
        data[25],
        data[127:26]
    );
  endfunction

  static function string describe_region(logic [StreamWidth-1:0] data);
    return $sformatf("region %0d split32 %b split16 %b rest %0h", data[1:0], data[2], data[6:3],
                     data[127:7]);
  endfunction

  static function string describe_cu(logic [StreamWidth-1:0] data);
    string text;
    text = $sformatf(
        "cu (%0d,%0d) size %0d nxn %b cbf_luma %b cbf_cb %b cbf_cr %b ipm %0d chroma %0d",
        8 * data[2:0],
        8 * data[5:3],
        8 << data[7:6],
        data[8],
        data[12:9],
        data[13],
        data[14],
        data[17:15],
        data[23:18]
    );
    for (int k = 0; k < 4; k++) begin
      text = {
        text,
        $sformatf(
            " pu%0d mode %0d flag %b idx %0d rem %0d",
            k,
            data[24+16*k+:6],
            data[24+16*k+6],
            data[24+16*k+7+:2],
            data[24+16*k+9+:5]
        )
      };
    end
    return {text, $sformatf(" rest %0h", data[127:88])};
  endfunction

  static function string describe_levels(logic [StreamWidth-1:0] data);
    string text = "levels";
    for (int i = 0; i < 8; i++) text = {text, $sformatf(" %0d", signed_field(data, 16 * i, 16))};
    return text;
  endfunction

  static function string describe_region_header(logic [StreamWidth-1:0] data);
    string text;
    text = $sformatf("region %0d split32 %b split16 %b qpy", data[1:0], data[2], data[6:3]);
    for (int k = 0; k < 16; k++) text = {text, $sformatf(" %0d", signed_field(data, 7 + 7 * k, 7))};
    return {text, $sformatf(" rest %0h", data[127:119])};
  endfunction

  static function string describe_samples(logic [StreamWidth-1:0] data, int sample_depth);
    string text = "samples";
    if (sample_depth > 8) begin
      for (int i = 0; i < 8; i++) text = {text, $sformatf(" %0d", data[16*i+:16])};
    end else begin
      for (int i = 0; i < 16; i++) text = {text, $sformatf(" %0d", data[8*i+:8])};
    end
    return text;
  endfunction

  // Fields of recon beat i of a tile, by its place in the model's packet
  function string describe_recon(int tile, int i, logic [StreamWidth-1:0] data);
    string note = (i < rec_notes[tile].size()) ? rec_notes[tile][i] : "";
    if (rec_beats[tile].size() > i && rec_beats[tile][i].tuser) return describe_ctu_header(data);
    if (note.len() >= 6 && note.substr(note.len() - 6, note.len() - 1) == "header") begin
      return describe_region_header(data);
    end
    return describe_samples(data, bit_depth);
  endfunction

  // Fields of syntax beat i of a tile, by its place in the model's packet
  function string describe_syntax(int tile, int i, logic [StreamWidth-1:0] data);
    string note = (i < syn_notes[tile].size()) ? syn_notes[tile][i] : "";
    if (syn_beats[tile].size() > i && syn_beats[tile][i].tuser) return describe_ctu_header(data);
    if (note.len() >= 5 && note.substr(note.len() - 5, note.len() - 1) == "flags")
      return describe_region(data);
    if (note.len() >= 7 && note.substr(note.len() - 7, note.len() - 1) == "cu beat")
      return describe_cu(data);
    return describe_levels(data);
  endfunction

endclass
