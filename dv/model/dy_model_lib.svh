// =============================================================================
// dy_model_lib.svh : block-level intra coding functions
// =============================================================================

class dy_model_lib;

  // ===========================================================================
  // Tables
  // ===========================================================================

  static int dct32[ModelMaxBlk];
  static int scan_tab[4][3][ModelMaxBlk];
  static bit tables_ready;

  // Magnitude of the 32-point matrix entry at angle index m (cos(pi*m/64))
  static function int dct_magnitude(int m);
    case (m)
      0:       return 64;
      1, 2, 3: return 90;
      4:       return 89;
      5:       return 88;
      6:       return 87;
      7:       return 85;
      8:       return 83;
      9:       return 82;
      10:      return 80;
      11:      return 78;
      12:      return 75;
      13:      return 73;
      14:      return 70;
      15:      return 67;
      16:      return 64;
      17:      return 61;
      18:      return 57;
      19:      return 54;
      20:      return 50;
      21:      return 46;
      22:      return 43;
      23:      return 38;
      24:      return 36;
      25:      return 31;
      26:      return 25;
      27:      return 22;
      28:      return 18;
      29:      return 13;
      30:      return 9;
      31:      return 4;
      default: return 0;
    endcase
  endfunction

  static function int intra_pred_angle(int mode);
    case (mode)
      2:       return 32;
      3:       return 26;
      4:       return 21;
      5:       return 17;
      6:       return 13;
      7:       return 9;
      8:       return 5;
      9:       return 2;
      10:      return 0;
      11:      return -2;
      12:      return -5;
      13:      return -9;
      14:      return -13;
      15:      return -17;
      16:      return -21;
      17:      return -26;
      18:      return -32;
      19:      return -26;
      20:      return -21;
      21:      return -17;
      22:      return -13;
      23:      return -9;
      24:      return -5;
      25:      return -2;
      26:      return 0;
      27:      return 2;
      28:      return 5;
      29:      return 9;
      30:      return 13;
      31:      return 17;
      32:      return 21;
      33:      return 26;
      34:      return 32;
      default: return 0;
    endcase
  endfunction

  static function int inv_angle(int mode);
    case (mode)
      11, 25:  return -4096;
      12, 24:  return -1638;
      13, 23:  return -910;
      14, 22:  return -630;
      15, 21:  return -482;
      16, 20:  return -390;
      17, 19:  return -315;
      18:      return -256;
      default: return 0;
    endcase
  endfunction

  static function void init_tables();
    int m;
    int pos;
    int blk;
    int x;
    int y;
    int stop;

    if (tables_ready) return;

    // 32-point DCT
    for (int k = 0; k < 32; k++) begin
      for (int j = 0; j < 32; j++) begin
        m = ((2 * j + 1) * k) % 128;
        if (m < 32) dct32[k*32+j] = dct_magnitude(m);
        else if (m < 64) dct32[k*32+j] = -dct_magnitude(64 - m);
        else if (m < 96) dct32[k*32+j] = -dct_magnitude(m - 64);
        else dct32[k*32+j] = dct_magnitude(128 - m);
      end
    end

    // Scans of square arrays of side 1 << log2, stored as y * side + x
    for (int log2 = 0; log2 < 4; log2++) begin
      blk = 1 << log2;

      pos = 0;
      x = 0;
      y = 0;
      stop = 0;
      while (stop == 0) begin
        while (y >= 0) begin
          if (x < blk && y < blk) begin
            scan_tab[log2][ScanDiag][pos] = y * blk + x;
            pos++;
          end
          y--;
          x++;
        end
        y = x;
        x = 0;
        if (pos >= blk * blk) stop = 1;
      end

      for (int i = 0; i < blk * blk; i++) begin
        scan_tab[log2][ScanHor][i] = i;
        scan_tab[log2][ScanVer][i] = (i % blk) * blk + i / blk;
      end
    end

    tables_ready = 1;
  endfunction

  // ===========================================================================
  // Arithmetic
  // ===========================================================================

  static function int clip3(int lo, int hi, int value);
    if (value < lo) return lo;
    if (value > hi) return hi;
    return value;
  endfunction

  static function int log2_size(int n);
    case (n)
      4:       return 2;
      8:       return 3;
      16:      return 4;
      32:      return 5;
      64:      return 6;
      default: return 0;
    endcase
  endfunction

  static function int bit_length(int value);
    int length = 0;
    while (value > 0) begin
      length++;
      value = value >> 1;
    end
    return length;
  endfunction

  // Transform matrix entry, k the frequency
  static function int trans_coef(int n, bit dst, int k, int j);
    init_tables();
    if (dst) begin
      case (k * 4 + j)
        0:       return 29;
        1:       return 55;
        2:       return 74;
        3:       return 84;
        4:       return 74;
        5:       return 74;
        6:       return 0;
        7:       return -74;
        8:       return 84;
        9:       return -29;
        10:      return -74;
        11:      return 55;
        12:      return 55;
        13:      return -84;
        14:      return 74;
        default: return -29;
      endcase
    end
    return dct32[(k*(32/n))*32+j];
  endfunction

  // ===========================================================================
  // Most probable modes and candidate list
  // ===========================================================================

  static function void derive_mpm(int mode_a, int mode_b, output int mpm[3]);
    if (mode_a == mode_b) begin
      if (mode_a < 2) begin
        mpm[0] = ModePlanar;
        mpm[1] = ModeDc;
        mpm[2] = ModeVer;
      end else begin
        mpm[0] = mode_a;
        mpm[1] = 2 + ((mode_a + 29) % 32);
        mpm[2] = 2 + ((mode_a - 2 + 1) % 32);
      end
    end else begin
      mpm[0] = mode_a;
      mpm[1] = mode_b;
      if (mode_a != ModePlanar && mode_b != ModePlanar) mpm[2] = ModePlanar;
      else if (mode_a != ModeDc && mode_b != ModeDc) mpm[2] = ModeDc;
      else mpm[2] = ModeVer;
    end
  endfunction

  // Syntax of a chosen mode: flag, mpm_idx and rem_intra_luma_pred_mode
  static function void mode_syntax(int mode, int mpm[3], output bit mpm_flag, output int mpm_idx,
                                   output int rem);
    int below;

    mpm_flag = 0;
    mpm_idx  = 0;
    rem      = 0;
    for (int i = 2; i >= 0; i--) begin
      if (mpm[i] == mode) begin
        mpm_flag = 1;
        mpm_idx  = i;
      end
    end
    if (mpm_flag) return;

    below = 0;
    for (int i = 0; i < 3; i++) if (mpm[i] < mode) below++;
    rem = mode - below;
  endfunction

  static function int mode_bits(int mode, int mpm[3], dy_weights_t weights);
    if (mode == mpm[0]) return int'(weights.mpm0);
    if (mode == mpm[1] || mode == mpm[2]) return int'(weights.mpm12);
    return int'(weights.rem);
  endfunction

  // Neighbor of an angular mode, wrapping between 2 and 34
  static function int adjacent_mode(int mode, int step);
    int next = mode + step;
    if (next < 2) return 34;
    if (next > 34) return 2;
    return next;
  endfunction

  static function void offer_mode(int mode, inout int list[ModelMaxCand], inout int num);
    if (num == ModelMaxCand) return;
    for (int j = 0; j < num; j++) if (list[j] == mode) return;
    list[num] = mode;
    num++;
  endfunction

  // Six distinct candidates: planar, DC, pruner modes, MPMs, adjacent modes, fixed fill
  static function void cand_list(int mpm[3], int pruner_mode[2], bit pruner_valid[2],
                                 output int list[ModelMaxCand], output int num);
    int fixed[5] = '{26, 10, 18, 2, 34};
    int source[3];
    bit source_valid[3];

    num = 0;
    for (int i = 0; i < ModelMaxCand; i++) list[i] = 0;

    // Planar and DC
    offer_mode(ModePlanar, list, num);
    offer_mode(ModeDc, list, num);

    // Pruner modes, each 2 followed by 34
    for (int p = 0; p < 2; p++) begin
      if (!pruner_valid[p]) continue;
      offer_mode(pruner_mode[p], list, num);
      if (pruner_mode[p] == 2) offer_mode(34, list, num);
    end

    // MPMs
    for (int i = 0; i < 3; i++) offer_mode(mpm[i], list, num);

    // Adjacent modes of P0, P1 and MPM 0
    source       = '{pruner_mode[0], pruner_mode[1], mpm[0]};
    source_valid = '{pruner_valid[0], pruner_valid[1], 1'b1};
    for (int i = 0; i < 3; i++) begin
      if (!source_valid[i] || source[i] < 2) continue;
      offer_mode(adjacent_mode(source[i], -1), list, num);
      offer_mode(adjacent_mode(source[i], 1), list, num);
    end

    // Fixed fill
    foreach (fixed[i]) offer_mode(fixed[i], list, num);
  endfunction

  // Indices of the lowest costs, ties to the lower index, ordered by cost
  static function void shortlist(longint cost[ModelMaxCand], int num, int keep,
                                 output int index[ModelMaxCand]);
    bit taken[ModelMaxCand];
    int best;

    for (int i = 0; i < ModelMaxCand; i++) begin
      taken[i] = 0;
      index[i] = 0;
    end
    for (int s = 0; s < keep && s < num; s++) begin
      best = -1;
      for (int i = 0; i < num; i++) begin
        if (taken[i]) continue;
        if (best < 0 || cost[i] < cost[best]) best = i;
      end
      taken[best] = 1;
      index[s] = best;
    end
  endfunction

  // ===========================================================================
  // Reference samples
  // ===========================================================================

  // Substitution of unavailable samples, H.265 order from p[-1][2N-1]
  static function void substitute(int n, int bit_depth, dy_model_refs_t raw, dy_model_avail_t avail,
                                  output dy_model_refs_t refs);
    int order [4*ModelMaxRefSide+1];
    int count;
    int first;

    refs  = raw;
    count = 4 * n + 1;
    for (int k = 0; k < 2 * n; k++) order[k] = 2 * n - 1 - k;
    order[2*n] = ModelRefCorner;
    for (int x = 0; x < 2 * n; x++) order[2*n+1+x] = ModelRefTop + x;

    first = -1;
    for (int k = 0; k < count; k++) begin
      if (avail[order[k]]) begin
        first = k;
        break;
      end
    end

    if (first < 0) begin
      for (int k = 0; k < count; k++) refs[order[k]] = 1 << (bit_depth - 1);
      return;
    end

    if (first > 0) refs[order[0]] = raw[order[first]];
    for (int k = 1; k < count; k++) begin
      if (!avail[order[k]]) refs[order[k]] = refs[order[k-1]];
    end
  endfunction

  // Mode-dependent filter decision of H.265 clause 8.4.4.2.3, luma only
  static function bit filter_flag(int n, int mode);
    int min_dist;
    int threshold;

    if (mode == ModeDc || n == 4) return 0;
    min_dist = abs_int(mode - ModeVer);
    if (abs_int(mode - ModeHor) < min_dist) min_dist = abs_int(mode - ModeHor);
    threshold = (n == 8) ? 7 : (n == 16) ? 1 : 0;
    return min_dist > threshold;
  endfunction

  // [1 2 1] smoothing, or the bilinear filter of a smooth 32x32 set
  static function void smooth_refs(int n, int bit_depth, dy_model_refs_t refs,
                                   output dy_model_refs_t filtered);
    bit bilinear;
    int corner;
    int left_end;
    int top_end;

    filtered = refs;
    corner   = refs[ModelRefCorner];
    left_end = refs[2*n-1];
    top_end  = refs[ModelRefTop+2*n-1];

    bilinear = 0;
    if (n == 32) begin
      bilinear = (abs_int(corner + top_end - 2 * refs[ModelRefTop+n-1]) < (1 << (bit_depth - 5))) &&
          (abs_int(corner + left_end - 2 * refs[n-1]) < (1 << (bit_depth - 5)));
    end

    if (bilinear) begin
      for (int i = 0; i < 63; i++) begin
        filtered[i] = ((63 - i) * corner + (i + 1) * left_end + 32) >> 6;
        filtered[ModelRefTop+i] = ((63 - i) * corner + (i + 1) * top_end + 32) >> 6;
      end
      return;
    end

    filtered[ModelRefCorner] = (refs[0] + 2 * corner + refs[ModelRefTop] + 2) >> 2;
    for (int i = 0; i < 2 * n - 1; i++) begin
      filtered[i] = ((i == 0 ? corner : refs[i-1]) + 2 * refs[i] + refs[i+1] + 2) >> 2;
      filtered[ModelRefTop+i] = ((i == 0 ? corner : refs[ModelRefTop+i-1]) +
                                 2 * refs[ModelRefTop+i] + refs[ModelRefTop+i+1] + 2) >> 2;
    end
  endfunction

  // Luma reference set as the predictor of mode sees it
  static function void filter_refs(int n, int mode, int bit_depth, dy_model_refs_t refs,
                                   output dy_model_refs_t filtered);
    if (filter_flag(n, mode)) smooth_refs(n, bit_depth, refs, filtered);
    else filtered = refs;
  endfunction

  static function int abs_int(int value);
    return value < 0 ? -value : value;
  endfunction

  // ===========================================================================
  // Prediction
  // ===========================================================================

  // Sample (x, y) at pred[y * n + x]. Edge filters apply to luma only.
  static function void predict(int n, int mode, bit edge_filters, int bit_depth,
                               dy_model_refs_t refs, output dy_model_blk_t pred);
    int log2n;
    int dc;
    int angle;
    int inverse;
    int ref_line[3*ModelMaxRefSide+1];
    int base;
    int idx;
    int fact;
    int sample_max;

    log2n = log2_size(n);
    sample_max = (1 << bit_depth) - 1;
    for (int i = 0; i < ModelMaxBlk; i++) pred[i] = 0;

    if (mode == ModePlanar) begin
      for (int y = 0; y < n; y++) begin
        for (int x = 0; x < n; x++) begin
          pred[y*n+x] = ((n - 1 - x) * refs[y] + (x + 1) * refs[ModelRefTop+n] +
                         (n - 1 - y) * refs[ModelRefTop+x] + (y + 1) * refs[n] + n) >> (log2n + 1);
        end
      end
      return;
    end

    if (mode == ModeDc) begin
      dc = n;
      for (int i = 0; i < n; i++) dc += refs[i] + refs[ModelRefTop+i];
      dc = dc >> (log2n + 1);
      for (int i = 0; i < n * n; i++) pred[i] = dc;
      if (edge_filters && n < 32) begin
        pred[0] = (refs[0] + 2 * dc + refs[ModelRefTop] + 2) >> 2;
        for (int x = 1; x < n; x++) pred[x] = (refs[ModelRefTop+x] + 3 * dc + 2) >> 2;
        for (int y = 1; y < n; y++) pred[y*n] = (refs[y] + 3 * dc + 2) >> 2;
      end
      return;
    end

    // Angular: ref_line[base + i] holds ref[i] for i = -n..2n
    angle   = intra_pred_angle(mode);
    inverse = inv_angle(mode);
    base    = n;
    for (int i = 0; i < 3 * ModelMaxRefSide + 1; i++) ref_line[i] = 0;

    if (mode >= 18) begin
      ref_line[base] = refs[ModelRefCorner];
      for (int i = 1; i <= 2 * n; i++) ref_line[base+i] = refs[ModelRefTop+i-1];
      if (angle < 0 && ((n * angle) >>> 5) < -1) begin
        for (int i = (n * angle) >>> 5; i <= -1; i++) begin
          ref_line[base+i] = side_sample(refs, -1 + ((i * inverse + 128) >>> 8));
        end
      end
      for (int y = 0; y < n; y++) begin
        idx  = ((y + 1) * angle) >>> 5;
        fact = ((y + 1) * angle) & 31;
        for (int x = 0; x < n; x++) begin
          if (fact != 0) begin
            pred[y*n+x] = ((32 - fact) * ref_line[base+x+idx+1] + fact * ref_line[base+x+idx+2] + 16) >> 5;
          end else begin
            pred[y*n+x] = ref_line[base+x+idx+1];
          end
        end
      end
      if (mode == ModeVer && edge_filters && n < 32) begin
        for (int y = 0; y < n; y++) begin
          pred[y*n] =
              clip3(0, sample_max, refs[ModelRefTop] + ((refs[y] - refs[ModelRefCorner]) >>> 1));
        end
      end
    end else begin
      ref_line[base] = refs[ModelRefCorner];
      for (int i = 1; i <= 2 * n; i++) ref_line[base+i] = refs[i-1];
      if (angle < 0 && ((n * angle) >>> 5) < -1) begin
        for (int i = (n * angle) >>> 5; i <= -1; i++) begin
          ref_line[base+i] = top_sample(refs, -1 + ((i * inverse + 128) >>> 8));
        end
      end
      for (int x = 0; x < n; x++) begin
        idx  = ((x + 1) * angle) >>> 5;
        fact = ((x + 1) * angle) & 31;
        for (int y = 0; y < n; y++) begin
          if (fact != 0) begin
            pred[y*n+x] = ((32 - fact) * ref_line[base+y+idx+1] + fact * ref_line[base+y+idx+2] + 16) >> 5;
          end else begin
            pred[y*n+x] = ref_line[base+y+idx+1];
          end
        end
      end
      if (mode == ModeHor && edge_filters && n < 32) begin
        for (int x = 0; x < n; x++) begin
          pred[x] =
              clip3(0, sample_max, refs[0] + ((refs[ModelRefTop+x] - refs[ModelRefCorner]) >>> 1));
        end
      end
    end
  endfunction

  // p[-1][y] for y >= -1
  static function int side_sample(dy_model_refs_t refs, int y);
    return (y < 0) ? refs[ModelRefCorner] : refs[y];
  endfunction

  // p[x][-1] for x >= -1
  static function int top_sample(dy_model_refs_t refs, int x);
    return (x < 0) ? refs[ModelRefCorner] : refs[ModelRefTop+x];
  endfunction

  // ===========================================================================
  // SATD
  // ===========================================================================

  static function int hadamard_sign(int i, int j);
    int parity = 0;
    int bits = i & j;
    while (bits != 0) begin
      parity ^= bits & 1;
      bits = bits >> 1;
    end
    return (parity != 0) ? -1 : 1;
  endfunction

  // Sum of |H R H| of the size x size block at (x0, y0) of an n x n residual
  static function int hadamard_sum(int n, dy_model_blk_t resid, int x0, int y0, int size);
    int row_pass[64];
    int sum;
    int acc;

    for (int y = 0; y < size; y++) begin
      for (int u = 0; u < size; u++) begin
        acc = 0;
        for (int x = 0; x < size; x++) acc += hadamard_sign(u, x) * resid[(y0+y)*n+x0+x];
        row_pass[y*size+u] = acc;
      end
    end

    sum = 0;
    for (int v = 0; v < size; v++) begin
      for (int u = 0; u < size; u++) begin
        acc = 0;
        for (int y = 0; y < size; y++) acc += hadamard_sign(v, y) * row_pass[y*size+u];
        sum += abs_int(acc);
      end
    end
    return sum;
  endfunction

  static function int satd(int n, dy_model_blk_t resid);
    int total = 0;

    if (n == 4) return (hadamard_sum(4, resid, 0, 0, 4) + 1) >> 1;
    for (int y = 0; y < n; y += 8) begin
      for (int x = 0; x < n; x += 8) total += (hadamard_sum(n, resid, x, y, 8) + 2) >> 2;
    end
    return total;
  endfunction

  static function longint satd_cost(int satd_value, int lambda_satd, int bits);
    return longint'(satd_value) + ((longint'(lambda_satd) * longint'(bits)) >>> 12);
  endfunction

  // ===========================================================================
  // Transform and quantization
  // ===========================================================================

  // Forward transform, rows first, clipped to 16 bits. coef[v * n + u].
  static function void forward_transform(int n, bit dst, int bit_depth, dy_model_blk_t resid,
                                         output dy_model_blk_t coef);
    int log2n;
    int shift1;
    int shift2;
    int rows[ModelMaxBlk];
    int mat[ModelMaxBlk];
    longint acc;

    log2n  = log2_size(n);
    shift1 = log2n + bit_depth - 9;
    shift2 = log2n + 6;
    for (int k = 0; k < n; k++) for (int j = 0; j < n; j++) mat[k*n+j] = trans_coef(n, dst, k, j);
    for (int i = 0; i < ModelMaxBlk; i++) coef[i] = 0;

    for (int y = 0; y < n; y++) begin
      for (int k = 0; k < n; k++) begin
        acc = 0;
        for (int j = 0; j < n; j++) acc += longint'(mat[k*n+j]) * resid[y*n+j];
        rows[y*n+k] = int'((acc + (longint'(1) << (shift1 - 1))) >>> shift1);
      end
    end

    for (int v = 0; v < n; v++) begin
      for (int u = 0; u < n; u++) begin
        acc = 0;
        for (int y = 0; y < n; y++) acc += longint'(mat[v*n+y]) * rows[y*n+u];
        acc = (acc + (longint'(1) << (shift2 - 1))) >>> shift2;
        if (acc < -32768) acc = -32768;
        if (acc > 32767) acc = 32767;
        coef[v*n+u] = int'(acc);
      end
    end
  endfunction

  static function int quant_scale(int index);
    case (index)
      0:       return 26214;
      1:       return 23302;
      2:       return 20560;
      3:       return 18396;
      4:       return 16384;
      default: return 14564;
    endcase
  endfunction

  static function int level_scale(int index);
    case (index)
      0:       return 40;
      1:       return 45;
      2:       return 51;
      3:       return 57;
      4:       return 64;
      default: return 72;
    endcase
  endfunction

  static function void quantize(int n, int qp_prime, int bit_depth, dy_model_blk_t coef,
                                output dy_model_blk_t level);
    int qbits;
    longint offset;
    longint magnitude;
    int scale;

    qbits  = 29 - bit_depth - log2_size(n) + qp_prime / 6;
    offset = longint'(171) << (qbits - 9);
    scale  = quant_scale(qp_prime % 6);
    for (int i = 0; i < ModelMaxBlk; i++) level[i] = 0;
    for (int i = 0; i < n * n; i++) begin
      magnitude = (longint'(abs_int(coef[i])) * scale + offset) >>> qbits;
      if (magnitude > 32767) magnitude = 32767;
      level[i] = coef[i] < 0 ? -int'(magnitude) : int'(magnitude);
    end
  endfunction

  static function void dequantize(int n, int qp_prime, int bit_depth, dy_model_blk_t level,
                                  output dy_model_blk_t coef);
    int bd_shift;
    longint value;

    bd_shift = bit_depth + log2_size(n) - 5;
    for (int i = 0; i < ModelMaxBlk; i++) coef[i] = 0;
    for (int i = 0; i < n * n; i++) begin
      value = ((longint'(level[i]) * 16 * level_scale(qp_prime % 6)) <<< (qp_prime / 6)) +
          (longint'(1) << (bd_shift - 1));
      value = value >>> bd_shift;
      if (value < -32768) value = -32768;
      if (value > 32767) value = 32767;
      coef[i] = int'(value);
    end
  endfunction

  // Columns first, then rows, as H.265 clause 8.6.4.2
  static function void inverse_transform(int n, bit dst, int bit_depth, dy_model_blk_t coef,
                                         output dy_model_blk_t resid);
    int cols[ModelMaxBlk];
    int mat[ModelMaxBlk];
    int shift2;
    longint acc;

    shift2 = 20 - bit_depth;
    for (int k = 0; k < n; k++) for (int j = 0; j < n; j++) mat[k*n+j] = trans_coef(n, dst, k, j);
    for (int i = 0; i < ModelMaxBlk; i++) resid[i] = 0;

    for (int x = 0; x < n; x++) begin
      for (int y = 0; y < n; y++) begin
        acc = 0;
        for (int v = 0; v < n; v++) acc += longint'(mat[v*n+y]) * coef[v*n+x];
        acc = (acc + 64) >>> 7;
        if (acc < -32768) acc = -32768;
        if (acc > 32767) acc = 32767;
        cols[y*n+x] = int'(acc);
      end
    end

    for (int y = 0; y < n; y++) begin
      for (int x = 0; x < n; x++) begin
        acc = 0;
        for (int u = 0; u < n; u++) acc += longint'(mat[u*n+x]) * cols[y*n+u];
        resid[y*n+x] = int'((acc + (longint'(1) << (shift2 - 1))) >>> shift2);
      end
    end
  endfunction

  // ===========================================================================
  // Scan and rate
  // ===========================================================================

  static function int scan_index(int n, int mode, bit luma);
    if (n == 4 || (n == 8 && luma)) begin
      if (mode >= 6 && mode <= 14) return ScanVer;
      if (mode >= 22 && mode <= 30) return ScanHor;
    end
    return ScanDiag;
  endfunction

  // Raster index (y * n + x) of scan position pos
  static function int scan_pos(int n, int scan, int pos);
    int log2_sub;
    int sub;
    int inner;
    int sub_side;
    int sub_raster;

    init_tables();
    log2_sub   = log2_size(n) - 2;
    sub_side   = n / 4;
    sub        = pos / 16;
    inner      = scan_tab[2][scan][pos%16];
    sub_raster = scan_tab[log2_sub][scan][sub];
    return ((sub_raster / sub_side) * 4 + inner / 4) * n + (sub_raster % sub_side) * 4 + inner % 4;
  endfunction

  static function void to_scan(int n, int scan, dy_model_blk_t level,
                               output dy_model_blk_t scanned);
    for (int i = 0; i < ModelMaxBlk; i++) scanned[i] = 0;
    for (int i = 0; i < n * n; i++) scanned[i] = level[scan_pos(n, scan, i)];
  endfunction

  // TUbits in UQ20.4, saturated
  static function int tu_bits(int n, dy_model_blk_t scanned, dy_weights_t weights,
                              output int nonzero);
    int last;
    int count[4];
    int magnitude;
    longint bits;

    nonzero = 0;
    last = 0;
    count = '{0, 0, 0, 0};
    for (int i = 0; i < n * n; i++) begin
      if (scanned[i] == 0) continue;
      magnitude = abs_int(scanned[i]);
      nonzero++;
      last = i;
      if (magnitude == 1) count[0]++;
      else if (magnitude == 2) count[1]++;
      else if (magnitude < 16) count[2]++;
      else count[3]++;
    end
    if (nonzero == 0) return int'(weights.zero);

    bits = longint'(weights.nonzero) * nonzero + longint'(weights.last) * bit_length(last) +
        longint'(weights.mag1) * count[0] + longint'(weights.mag2) * count[1] +
        longint'(weights.mag3) * count[2] + longint'(weights.mag4) * count[3];
    return saturate_bits(bits);
  endfunction

  static function int saturate_bits(longint bits);
    return bits > ModelBitsMax ? ModelBitsMax : int'(bits);
  endfunction

  static function longint rd_cost(longint sse, int lambda, int bits);
    return sse + ((longint'(lambda) * longint'(bits)) >>> 12);
  endfunction

  // ===========================================================================
  // One TU through transform, quantization and reconstruction
  // ===========================================================================

  static function void reconstruct(int n, int bit_depth, dy_model_blk_t pred, dy_model_blk_t resid,
                                   output dy_model_blk_t recon);
    for (int i = 0; i < ModelMaxBlk; i++) recon[i] = 0;
    for (int i = 0; i < n * n; i++) recon[i] = clip3(0, (1 << bit_depth) - 1, pred[i] + resid[i]);
  endfunction

  static function longint sum_squared_error(int n, dy_model_blk_t orig, dy_model_blk_t recon);
    longint total = 0;
    for (int i = 0; i < n * n; i++) total += longint'((orig[i] - recon[i]) * (orig[i] - recon[i]));
    return total;
  endfunction

  static function void code_block(int n, bit dst, int bit_depth, int qp_prime, int scan,
                                  dy_model_blk_t orig, dy_model_blk_t pred, dy_weights_t weights,
                                  output dy_model_blk_t scanned, output dy_model_blk_t recon,
                                  output longint distortion, output int bits, output int nonzero);
    dy_model_blk_t resid;
    dy_model_blk_t coef;
    dy_model_blk_t level;
    dy_model_blk_t dequant;
    dy_model_blk_t resid_rec;

    for (int i = 0; i < ModelMaxBlk; i++) resid[i] = 0;
    for (int i = 0; i < n * n; i++) resid[i] = orig[i] - pred[i];

    forward_transform(n, dst, bit_depth, resid, coef);
    quantize(n, qp_prime, bit_depth, coef, level);
    dequantize(n, qp_prime, bit_depth, level, dequant);
    inverse_transform(n, dst, bit_depth, dequant, resid_rec);
    to_scan(n, scan, level, scanned);
    bits = tu_bits(n, scanned, weights, nonzero);

    reconstruct(n, bit_depth, pred, resid_rec, recon);
    distortion = sum_squared_error(n, orig, recon);
  endfunction

endclass
