// =============================================================================
// dy_model_selftest.sv : standalone checks of the reference model
// =============================================================================

module dy_model_selftest;

  import dy_pkg::*;
  import dy_model_pkg::*;

  // Offers modes 18 and 2 for every block
  class dy_model_fixed_pruner extends dy_model;
    function new(dy_cfg_t variant);
      super.new(variant);
    endfunction

    virtual function void pruner_modes(int x, int y, int n, output int mode[2],
                                       output bit valid[2]);
      mode  = '{18, 2};
      valid = '{1, 1};
    endfunction
  endclass

  int    failures = 0;
  int    checks   = 0;
  string cases_dir;
  string stream_dir;

  function automatic void check(bit condition, string text);
    checks++;
    if (condition) return;
    failures++;
    $display("FAIL: %s", text);
  endfunction

  // ===========================================================================
  // Transform matrices
  // ===========================================================================

  function automatic void check_matrices();
    int dot;
    int row1[16] = '{90, 90, 88, 85, 82, 78, 73, 67, 61, 54, 46, 38, 31, 22, 13, 4};
    int row2[ 8] = '{90, 87, 80, 70, 57, 43, 25, 9};

    for (int j = 0; j < 32; j++) begin
      check(dy_model_lib::trans_coef(32, 0, 0, j) == 64, "DCT row 0");
      check(dy_model_lib::trans_coef(32, 0, 1, j) == ((j < 16) ? row1[j] : -row1[31-j]), $sformatf(
            "DCT32 row 1 column %0d", j));
      check(dy_model_lib::trans_coef(32, 0, 2, j
            ) == ((j < 8) ? row2[j] : (j < 16) ? -row2[15-j] : (j < 24) ? -row2[j-16] : row2[31-j]),
            $sformatf("DCT32 row 2 column %0d", j));
    end
    check(dy_model_lib::trans_coef(4, 0, 1, 0) == 83 && dy_model_lib::trans_coef(4, 0, 1, 1
          ) == 36 && dy_model_lib::trans_coef(4, 0, 1, 2) == -36 && dy_model_lib::trans_coef(
          4, 0, 3, 0) == 36 && dy_model_lib::trans_coef(4, 0, 3, 1) == -83, "DCT4");
    check(dy_model_lib::trans_coef(8, 0, 1, 0) == 89 && dy_model_lib::trans_coef(8, 0, 1, 3
          ) == 18 && dy_model_lib::trans_coef(8, 0, 1, 4) == -18 && dy_model_lib::trans_coef(
          8, 0, 7, 3) == -89 && dy_model_lib::trans_coef(8, 0, 7, 7) == -18, "DCT8");
    check(dy_model_lib::trans_coef(4, 1, 2, 1) == -29 && dy_model_lib::trans_coef(4, 1, 3, 1
          ) == -84, "DST4");

    // Rows are nearly orthogonal with norm 4096 * N
    for (int n = 4; n <= 32; n *= 2) begin
      for (int k = 0; k < n; k++) begin
        for (int l = 0; l < n; l++) begin
          dot = 0;
          for (int j = 0; j < n; j++) begin
            dot += dy_model_lib::trans_coef(n, 0, k, j) * dy_model_lib::trans_coef(n, 0, l, j);
          end
          if (k == l)
            check(dot > 4096 * n - 4096 * n / 100 && dot < 4096 * n + 4096 * n / 100, $sformatf(
                  "DCT%0d row %0d norm %0d", n, k, dot));
          else
            check(dot < 4096 * n / 100 && dot > -4096 * n / 100, $sformatf(
                  "DCT%0d rows %0d %0d dot %0d", n, k, l, dot));
        end
      end
    end
  endfunction

  // ===========================================================================
  // Forward and inverse transforms
  // ===========================================================================

  function automatic void check_transforms();
    dy_model_blk_t resid;
    dy_model_blk_t coef;
    dy_model_blk_t level;
    dy_model_blk_t dequant;
    dy_model_blk_t back;
    int shift1;
    int shift2;
    int rows;
    int expected;
    int worst;
    int diff;
    longint squares;
    int unsigned state = 32'h9e37_79b9;

    foreach (resid[i]) resid[i] = 0;

    // Constant residual gives a lone DC coefficient
    for (int bit_depth = 8; bit_depth <= 10; bit_depth += 2) begin
      for (int n = 4; n <= 32; n *= 2) begin
        for (int i = 0; i < n * n; i++) resid[i] = -37;
        dy_model_lib::forward_transform(n, 0, bit_depth, resid, coef);
        shift1 = dy_model_lib::log2_size(n) + bit_depth - 9;
        shift2 = dy_model_lib::log2_size(n) + 6;
        rows = (64 * n * -37 + (1 << (shift1 - 1))) >>> shift1;
        expected = (64 * n * rows + (1 << (shift2 - 1))) >>> shift2;
        check(coef[0] == expected, $sformatf(
              "DC of constant %0dx%0d at %0d bits: %0d, expected %0d",
              n,
              n,
              bit_depth,
              coef[0],
              expected
              ));
        for (int i = 1; i < n * n; i++) begin
          check(coef[i] == 0, $sformatf("AC of constant %0dx%0d at %0d", n, n, i));
        end
      end
    end

    // Horizontal ramp: energy only in the first row, u is horizontal
    for (int y = 0; y < 8; y++) for (int x = 0; x < 8; x++) resid[y*8+x] = 10 * x - 35;
    dy_model_lib::forward_transform(8, 0, 8, resid, coef);
    check(coef[1] < 0, "ramp gives a negative first horizontal coefficient");
    for (int v = 1; v < 8; v++) begin
      for (int u = 0; u < 8; u++)
      check(coef[v*8+u] == 0, $sformatf("ramp coefficient (%0d,%0d)", u, v));
    end

    // Round trip through quantization at Qp' 4, where the step is one. The
    // residual stays small because the integer matrices are only nearly
    // orthogonal, so the round-trip error grows with the amplitude.
    for (int bit_depth = 8; bit_depth <= 10; bit_depth += 2) begin
      for (int n = 4; n <= 32; n *= 2) begin
        for (int dst = 0; dst <= ((n == 4) ? 1 : 0); dst++) begin
          for (int i = 0; i < n * n; i++) begin
            state ^= state << 13;
            state ^= state >> 17;
            state ^= state << 5;
            resid[i] = int'(state % (1 << (bit_depth - 2))) - (1 << (bit_depth - 3));
          end
          dy_model_lib::forward_transform(n, dst[0], bit_depth, resid, coef);
          dy_model_lib::quantize(n, 4, bit_depth, coef, level);
          dy_model_lib::dequantize(n, 4, bit_depth, level, dequant);
          dy_model_lib::inverse_transform(n, dst[0], bit_depth, dequant, back);
          worst   = 0;
          squares = 0;
          for (int i = 0; i < n * n; i++) begin
            diff = back[i] - resid[i];
            if (diff < 0) diff = -diff;
            if (diff > worst) worst = diff;
            squares += diff * diff;
          end
          check(worst <= 3 && squares <= n * n, $sformatf(
                "round trip %0dx%0d dst %0d at %0d bits: worst %0d, squares %0d",
                n,
                n,
                dst,
                bit_depth,
                worst,
                squares
                ));
        end
      end
    end

    // Quantizer and dequantizer values worked by hand
    foreach (coef[i]) coef[i] = 0;
    coef[0] = 1000;
    coef[1] = -1000;
    dy_model_lib::quantize(8, 22, 8, coef, level);
    check(level[0] == 8 && level[1] == -8, $sformatf(
          "quantize 1000 at Qp' 22: %0d %0d", level[0], level[1]));
    dy_model_lib::dequantize(8, 22, 8, level, dequant);
    check(dequant[0] == 1024 && dequant[1] == -1024, $sformatf(
          "dequantize 8 at Qp' 22: %0d", dequant[0]));
    coef[0] = 32767;
    dy_model_lib::quantize(32, 0, 10, coef, level);
    check(level[0] == 32767, $sformatf("level clip: %0d", level[0]));
    level[0] = 32767;
    dy_model_lib::dequantize(4, 63, 8, level, dequant);
    check(dequant[0] == 32767, $sformatf("dequantized clip: %0d", dequant[0]));
  endfunction

  // ===========================================================================
  // Prediction and references
  // ===========================================================================

  function automatic void check_prediction();
    dy_model_refs_t refs;
    dy_model_refs_t raw;
    dy_model_refs_t filtered;
    dy_model_avail_t avail;
    dy_model_blk_t pred;
    bit all_equal;
    int expected;

    // Equal references predict that value in every mode and size
    foreach (refs[i]) refs[i] = 300;
    for (int n = 4; n <= 32; n *= 2) begin
      for (int mode = 0; mode < 35; mode++) begin
        dy_model_lib::filter_refs(n, mode, 10, refs, filtered);
        dy_model_lib::predict(n, mode, 1, 10, filtered, pred);
        all_equal = 1;
        for (int i = 0; i < n * n; i++) if (pred[i] != 300) all_equal = 0;
        check(all_equal, $sformatf("flat prediction %0dx%0d mode %0d", n, n, mode));
      end
    end

    // Left 100, top 50
    foreach (refs[i]) refs[i] = (i < ModelRefCorner) ? 100 : 50;
    refs[ModelRefCorner] = 70;
    dy_model_lib::predict(8, ModeDc, 1, 8, refs, pred);
    check(pred[9] == 75 && pred[0] == 75 && pred[3] == 69 && pred[8*5] == 81, $sformatf(
          "DC with edge filter: %0d %0d %0d %0d", pred[9], pred[0], pred[3], pred[40]));
    dy_model_lib::predict(8, ModeDc, 0, 8, refs, pred);
    check(pred[0] == 75 && pred[3] == 75, "DC without edge filter");
    dy_model_lib::predict(32, ModeDc, 1, 8, refs, pred);
    check(pred[0] == 75, "DC 32x32 has no edge filter");
    dy_model_lib::predict(8, ModeVer, 1, 8, refs, pred);
    check(pred[1] == 50 && pred[8*3] == 50 + ((100 - 70) >>> 1), $sformatf(
          "vertical with edge filter: %0d", pred[24]));
    dy_model_lib::predict(8, ModeHor, 1, 8, refs, pred);
    check(pred[8] == 100 && pred[3] == 100 + ((50 - 70) >>> 1), $sformatf(
          "horizontal with edge filter: %0d", pred[3]));

    // Distinct samples for the pure directions
    for (int i = 0; i < 2 * ModelMaxRefSide; i++) begin
      refs[i] = 200 + i;
      refs[ModelRefTop+i] = 500 + i;
    end
    refs[ModelRefCorner] = 100;
    for (int n = 4; n <= 32; n *= 2) begin
      bit ok2 = 1;
      bit ok18 = 1;
      bit ok34 = 1;
      bit ok26 = 1;
      bit ok10 = 1;
      dy_model_lib::predict(n, 2, 0, 10, refs, pred);
      for (int y = 0; y < n; y++) begin
        for (int x = 0; x < n; x++) if (pred[y*n+x] != 200 + x + y + 1) ok2 = 0;
      end
      dy_model_lib::predict(n, 34, 0, 10, refs, pred);
      for (int y = 0; y < n; y++) begin
        for (int x = 0; x < n; x++) if (pred[y*n+x] != 500 + x + y + 1) ok34 = 0;
      end
      dy_model_lib::predict(n, 18, 0, 10, refs, pred);
      for (int y = 0; y < n; y++) begin
        for (int x = 0; x < n; x++) begin
          expected = (x == y) ? 100 : (x > y) ? 500 + x - y - 1 : 200 + y - x - 1;
          if (pred[y*n+x] != expected) ok18 = 0;
        end
      end
      dy_model_lib::predict(n, 26, 0, 10, refs, pred);
      for (int y = 0; y < n; y++) for (int x = 0; x < n; x++) if (pred[y*n+x] != 500 + x) ok26 = 0;
      dy_model_lib::predict(n, 10, 0, 10, refs, pred);
      for (int y = 0; y < n; y++) for (int x = 0; x < n; x++) if (pred[y*n+x] != 200 + y) ok10 = 0;
      check(ok2 && ok18 && ok34 && ok26 && ok10, $sformatf(
            "pure directions %0dx%0d: %b%b%b%b%b", n, n, ok2, ok18, ok34, ok26, ok10));
    end

    // Planar between two constant sides
    foreach (refs[i]) refs[i] = (i < ModelRefCorner) ? 40 : 80;
    dy_model_lib::predict(4, ModePlanar, 1, 8, refs, pred);
    check(
        pred[0] == (3 * 40 + 1 * 80 + 3 * 80 + 1 * 40 + 4) >> 3 && pred[15] == (0 * 40 + 4 * 80 + 0 * 80 + 4 * 40 + 4) >> 3,
        $sformatf("planar 4x4: %0d %0d", pred[0], pred[15]));

    // Substitution
    foreach (raw[i]) raw[i] = 7;
    foreach (avail[i]) avail[i] = 0;
    dy_model_lib::substitute(8, 10, raw, avail, refs);
    all_equal = 1;
    for (int i = 0; i < 16; i++) if (refs[i] != 512 || refs[ModelRefTop+i] != 512) all_equal = 0;
    check(all_equal && refs[ModelRefCorner] == 512, "nothing available gives mid grey");

    for (int i = 0; i < 16; i++) begin
      raw[i] = 10 + i;
      raw[ModelRefTop+i] = 60 + i;
    end
    for (int i = 0; i < 8; i++) avail[i] = 1;
    dy_model_lib::substitute(8, 8, raw, avail, refs);
    all_equal = 1;
    for (int i = 8; i < 16; i++) if (refs[i] != 17) all_equal = 0;
    for (int i = 0; i < 16; i++) if (refs[ModelRefTop+i] != 10) all_equal = 0;
    check(all_equal && refs[ModelRefCorner] == 10 && refs[3] == 13, "left half available");

    foreach (avail[i]) avail[i] = 0;
    for (int i = 0; i < 16; i++) avail[ModelRefTop+i] = 1;
    dy_model_lib::substitute(8, 8, raw, avail, refs);
    all_equal = 1;
    for (int i = 0; i < 16; i++) if (refs[i] != 60) all_equal = 0;
    check(all_equal && refs[ModelRefCorner] == 60 && refs[ModelRefTop+5] == 65,
          "top only available");

    // Filters: strong smoothing of linear sides, [1 2 1] otherwise
    for (int i = 0; i < 64; i++) begin
      refs[i] = 101 + i;
      refs[ModelRefTop+i] = 99 - i;
    end
    refs[ModelRefCorner] = 100;
    refs[3] = 140;
    dy_model_lib::filter_refs(32, ModePlanar, 8, refs, filtered);
    check(filtered[3] == 104 && filtered[ModelRefTop+10] == 89 && filtered[63] == 164, $sformatf(
          "strong smoothing: %0d %0d", filtered[3], filtered[ModelRefTop+10]));
    refs[31] = 150;
    dy_model_lib::filter_refs(32, ModePlanar, 8, refs, filtered);
    check(
        filtered[3] == (103 + 2 * 140 + 105 + 2) >> 2 && filtered[ModelRefCorner] == (101 + 200 + 99 + 2) >> 2,
        $sformatf("[1 2 1] at 32x32: %0d", filtered[3]));
    dy_model_lib::filter_refs(16, 26, 8, refs, filtered);
    check(filtered[3] == 140, "vertical 16x16 unfiltered");
    dy_model_lib::filter_refs(16, 25, 8, refs, filtered);
    check(filtered[3] == 140, "mode 25 at 16x16 unfiltered");
    dy_model_lib::filter_refs(16, 24, 8, refs, filtered);
    check(filtered[3] != 140, "mode 24 at 16x16 filtered");
    dy_model_lib::filter_refs(8, 17, 8, refs, filtered);
    check(filtered[3] == 140, "mode 17 at 8x8 unfiltered");
    dy_model_lib::filter_refs(8, 2, 8, refs, filtered);
    check(filtered[3] != 140, "mode 2 at 8x8 filtered");
    dy_model_lib::filter_refs(4, ModePlanar, 8, refs, filtered);
    check(filtered[3] == 140, "4x4 unfiltered");
  endfunction

  // ===========================================================================
  // Modes, scans, SATD and rate
  // ===========================================================================

  function automatic void check_list(int mpm[3], int pruner[2], bit pruner_valid[2],
                                     int expected[ModelMaxCand], string text);
    int list[ModelMaxCand];
    int num;

    dy_model_lib::cand_list(mpm, pruner, pruner_valid, list, num);
    check(num == ModelMaxCand && list == expected, $sformatf("%s: %p", text, list));
  endfunction

  function automatic void check_modes();
    int mpm[3];
    bit flag;
    int index;
    int rem;
    longint cost[ModelMaxCand];
    int order[ModelMaxCand];

    dy_model_lib::derive_mpm(0, 0, mpm);
    check(mpm[0] == 0 && mpm[1] == 1 && mpm[2] == 26, "MPM planar planar");
    dy_model_lib::derive_mpm(10, 10, mpm);
    check(mpm[0] == 10 && mpm[1] == 9 && mpm[2] == 11, "MPM 10 10");
    dy_model_lib::derive_mpm(2, 2, mpm);
    check(mpm[0] == 2 && mpm[1] == 33 && mpm[2] == 3, "MPM 2 2");
    dy_model_lib::derive_mpm(34, 34, mpm);
    check(mpm[0] == 34 && mpm[1] == 33 && mpm[2] == 3, "MPM 34 34");
    dy_model_lib::derive_mpm(10, 0, mpm);
    check(mpm[0] == 10 && mpm[1] == 0 && mpm[2] == 1, "MPM 10 0");
    dy_model_lib::derive_mpm(1, 26, mpm);
    check(mpm[0] == 1 && mpm[1] == 26 && mpm[2] == 0, "MPM 1 26");
    dy_model_lib::derive_mpm(0, 1, mpm);
    check(mpm[0] == 0 && mpm[1] == 1 && mpm[2] == 26, "MPM 0 1");

    dy_model_lib::derive_mpm(10, 10, mpm);
    check_list(mpm, '{0, 0}, '{0, 0}, '{0, 1, 10, 9, 11, 26}, "list of 10 10");
    check_list(mpm, '{18, 1}, '{1, 1}, '{0, 1, 18, 10, 9, 11}, "list with pruner modes");
    check_list(mpm, '{2, 7}, '{1, 1}, '{0, 1, 2, 34, 7, 10}, "34 after pruner mode 2");
    dy_model_lib::derive_mpm(1, 0, mpm);
    check_list(mpm, '{0, 0}, '{0, 0}, '{0, 1, 26, 10, 18, 2}, "list of 1 0, fixed fill");
    dy_model_lib::derive_mpm(0, 0, mpm);
    check_list(mpm, '{2, 0}, '{1, 0}, '{0, 1, 2, 34, 26, 3}, "P0 of 2 alone");
    check_list(mpm, '{33, 2}, '{1, 1}, '{0, 1, 33, 2, 34, 26}, "34 after pruner mode 2 as P1");
    check_list(mpm, '{5, 0}, '{1, 0}, '{0, 1, 5, 26, 4, 6}, "adjacent modes of P0");
    dy_model_lib::derive_mpm(34, 34, mpm);
    check_list(mpm, '{0, 0}, '{0, 0}, '{0, 1, 34, 33, 3, 2}, "adjacent of 34 wraps to 2");
    dy_model_lib::derive_mpm(2, 2, mpm);
    check_list(mpm, '{0, 0}, '{0, 0}, '{0, 1, 2, 33, 3, 34}, "adjacent of 2 wraps to 34");
    dy_model_lib::derive_mpm(10, 26, mpm);
    check_list(mpm, '{10, 26}, '{1, 1}, '{0, 1, 10, 26, 9, 11}, "pruner modes equal to MPMs");

    dy_model_lib::derive_mpm(10, 10, mpm);
    dy_model_lib::mode_syntax(11, mpm, flag, index, rem);
    check(flag && index == 2 && rem == 0, "syntax of MPM 2");
    dy_model_lib::mode_syntax(12, mpm, flag, index, rem);
    check(!flag && rem == 9, "syntax of 12");
    dy_model_lib::mode_syntax(34, mpm, flag, index, rem);
    check(!flag && rem == 31, "syntax of 34");
    dy_model_lib::mode_syntax(0, mpm, flag, index, rem);
    check(!flag && rem == 0, "syntax of 0");

    cost = '{50, 20, 20, 10, 90, 0};
    dy_model_lib::shortlist(cost, 5, 2, order);
    check(order[0] == 3 && order[1] == 1, "shortlist ties to the lower index");
  endfunction

  function automatic void check_scans();
    int diag4[  16] = '{0, 4, 1, 8, 5, 2, 12, 9, 6, 3, 13, 10, 7, 14, 11, 15};
    int pos;
    bit seen [1024];
    bit ok;

    for (int i = 0; i < 16; i++) begin
      check(dy_model_lib::scan_pos(4, ScanDiag, i) == diag4[i], $sformatf(
            "diagonal 4x4 position %0d", i));
    end
    for (int i = 0; i < 16; i++) begin
      check(dy_model_lib::scan_pos(4, ScanHor, i) == i, "horizontal 4x4");
    end
    check(dy_model_lib::scan_pos(4, ScanVer, 1) == 4 && dy_model_lib::scan_pos(4, ScanVer, 4) == 1,
          "vertical 4x4");
    check(dy_model_lib::scan_pos(8, ScanHor, 16) == 4 && dy_model_lib::scan_pos(8, ScanHor, 4) == 8,
          "horizontal 8x8 sub-blocks");
    check(dy_model_lib::scan_pos(8, ScanVer, 16) == 32 && dy_model_lib::scan_pos(8, ScanVer, 1
          ) == 8, "vertical 8x8 sub-blocks");
    check(dy_model_lib::scan_pos(8, ScanDiag, 16) == 32 && dy_model_lib::scan_pos(8, ScanDiag, 32
          ) == 4, "diagonal 8x8 sub-blocks");
    check(dy_model_lib::scan_pos(32, ScanDiag, 1023) == 1023, "diagonal 32x32 ends at the corner");

    for (int n = 4; n <= 32; n *= 2) begin
      for (int scan = 0; scan < 3; scan++) begin
        foreach (seen[i]) seen[i] = 0;
        ok = 1;
        for (int i = 0; i < n * n; i++) begin
          pos = dy_model_lib::scan_pos(n, scan, i);
          if (pos < 0 || pos >= n * n || seen[pos]) ok = 0;
          else seen[pos] = 1;
        end
        check(ok, $sformatf("scan %0d of %0dx%0d is a permutation", scan, n, n));
      end
    end

    check(dy_model_lib::scan_index(4, 6, 1) == ScanVer && dy_model_lib::scan_index(8, 14, 1
          ) == ScanVer && dy_model_lib::scan_index(8, 22, 1) == ScanHor && dy_model_lib::scan_index(
          4, 30, 0) == ScanHor && dy_model_lib::scan_index(8, 10, 0
          ) == ScanDiag && dy_model_lib::scan_index(16, 10, 1
          ) == ScanDiag && dy_model_lib::scan_index(4, 15, 1
          ) == ScanDiag && dy_model_lib::scan_index(4, 5, 1) == ScanDiag, "scanIdx");
  endfunction

  function automatic void check_costs();
    dy_model_blk_t resid;
    dy_model_blk_t scanned;
    dy_weights_t weights;
    int nonzero;
    int bits;

    foreach (resid[i]) resid[i] = 0;
    for (int i = 0; i < 16; i++) resid[i] = 5;
    check(dy_model_lib::satd(4, resid) == 40, "SATD of constant 4x4");
    for (int i = 0; i < 64; i++) resid[i] = -3;
    check(dy_model_lib::satd(8, resid) == 48, "SATD of constant 8x8");
    foreach (resid[i]) resid[i] = 0;
    resid[5] = 7;
    check(dy_model_lib::satd(4, resid) == 56, "SATD of an impulse");
    for (int i = 0; i < 256; i++) resid[i] = (i % 3) - 1;
    check(dy_model_lib::satd(16, resid) == dy_model_lib::satd(16, resid), "SATD repeatable");
    check(dy_model_lib::satd_cost(100, 256 * 3, 16 * 6) == 100 + 18, "SATD cost");

    weights = '0;
    weights.zero    = 12'd5;
    weights.nonzero = 12'd16;
    weights.last    = 12'd8;
    weights.mag1    = 12'd1;
    weights.mag2    = 12'd2;
    weights.mag3    = 12'd3;
    weights.mag4    = 12'd4;
    foreach (scanned[i]) scanned[i] = 0;
    bits = dy_model_lib::tu_bits(4, scanned, weights, nonzero);
    check(bits == 5 && nonzero == 0, "empty TU costs W_ZERO");
    scanned[0] = 1;
    scanned[2] = -2;
    scanned[5] = 3;
    scanned[9] = -16;
    scanned[12] = 15;
    bits = dy_model_lib::tu_bits(4, scanned, weights, nonzero);
    check(nonzero == 5 && bits == 16 * 5 + 8 * 4 + 1 + 2 + 3 * 2 + 4, $sformatf("TU bits %0d", bits
          ));
    foreach (scanned[i]) scanned[i] = 0;
    scanned[0] = 1;
    bits = dy_model_lib::tu_bits(4, scanned, weights, nonzero);
    check(bits == 16 + 1, "last position 0 has no bits");
    weights.nonzero = 12'hfff;
    for (int i = 0; i < 1024; i++) scanned[i] = 40;
    weights.mag4 = 12'hfff;
    weights.last = 12'hfff;
    bits = dy_model_lib::tu_bits(32, scanned, weights, nonzero);
    check(bits == 4095 * (1024 + 10 + 1024), $sformatf("largest TU bits %0d", bits));
    check(dy_model_lib::saturate_bits(longint'(1) << 30) == (1 << 24) - 1, "bits saturate");
    check(dy_model_lib::rd_cost(1000, 256 * 10, 16 * 3) == 1000 + 30, "J");
  endfunction

  // ===========================================================================
  // Mode pruner
  // ===========================================================================

  // Pruner modes of the 8x8 block at (0, 0) of a w x h picture at 10 bits,
  // with luma from the pattern
  function automatic void prune_pattern(string pattern, int a, int b, int w, int h,
                                        output int mode[2], output bit valid[2]);
    dy_model_picture pic = new(w, h, 10);
    dy_model_pruner pruner = new;
    int value;

    for (int y = 0; y < h; y++) begin
      for (int x = 0; x < w; x++) begin
        case (pattern)
          "horizontal edge": value = (y < 4) ? 100 : 600;
          "vertical edge":   value = (x < 4) ? 100 : 600;
          "diagonal 2":      value = (x + y >= 8) ? 600 : 100;
          "diagonal 18":     value = (x > y) ? 600 : 100;
          "ramp":            value = 500 + a * x + b * y;
          "full scale":      value = 1023;
          "columns":         value = (x % 2) * 1023;
          "column pairs":    value = ((x / 2) % 2) * 1023;
          default:           value = 512;
        endcase
        pic.set(0, x, y, value);
      end
    end
    pruner.run(pic);
    pruner.modes(0, 0, 8, mode, valid);
  endfunction

  function automatic void expect_prune(string pattern, int a, int b, int expected, string text);
    int mode [2];
    bit valid[2];

    prune_pattern(pattern, a, b, 8, 8, mode, valid);
    if (expected < 0)
      check(!valid[0] && !valid[1], $sformatf(
            "pruner %s: modes %0d/%b %0d/%b, expected none",
            text,
            mode[0],
            valid[0],
            mode[1],
            valid[1]
            ));
    else
      check(valid[0] && mode[0] == expected && !valid[1], $sformatf(
            "pruner %s: modes %0d/%b %0d/%b, expected %0d alone",
            text,
            mode[0],
            valid[0],
            mode[1],
            valid[1],
            expected
            ));
  endfunction

  function automatic void check_pruner();
    // Ramps against each angle step: the cross slope runs over 1 and the
    // steps, the main slope is 32, so the count of steps passed is k
    int slope[9] = '{1, 2, 5, 9, 13, 17, 21, 26, 32};
    int steep_same[9] = '{10, 9, 8, 7, 6, 5, 4, 3, 2};
    int steep_opposite[9] = '{10, 11, 12, 13, 14, 15, 16, 17, 18};
    int flat_same[8] = '{26, 27, 28, 29, 30, 31, 32, 33};
    int flat_opposite[8] = '{26, 25, 24, 23, 22, 21, 20, 19};
    int hist[dy_model_pruner::NumBins];
    int bin;
    int weight;
    int mode[2];
    bit valid[2];
    dy_model_picture pic;
    dy_model_pruner pruner;
    bit ok;
    int expected;

    // Bins of single gradients
    dy_model_pruner::bin_of(0, 5, bin, weight);
    check(bin == 10 && weight == 5, $sformatf("bin of (0,5): %0d weight %0d", bin, weight));
    dy_model_pruner::bin_of(0, -5, bin, weight);
    check(bin == 10, $sformatf("bin of (0,-5): %0d", bin));
    dy_model_pruner::bin_of(7, 0, bin, weight);
    check(bin == 26 && weight == 7, $sformatf("bin of (7,0): %0d", bin));
    dy_model_pruner::bin_of(-7, 0, bin, weight);
    check(bin == 26, $sformatf("bin of (-7,0): %0d", bin));
    dy_model_pruner::bin_of(3, 3, bin, weight);
    check(bin == 2 && weight == 6, $sformatf("bin of (3,3): %0d", bin));
    dy_model_pruner::bin_of(-3, -3, bin, weight);
    check(bin == 2, $sformatf("bin of (-3,-3): %0d", bin));
    dy_model_pruner::bin_of(3, -3, bin, weight);
    check(bin == 18, $sformatf("bin of (3,-3): %0d", bin));
    dy_model_pruner::bin_of(0, 0, bin, weight);
    check(weight == 0, "zero gradient has no weight");
    dy_model_pruner::bin_of(2, 32, bin, weight);
    check(bin == 9, $sformatf("bin of (2,32), step 2 met exactly: %0d", bin));
    dy_model_pruner::bin_of(1, 32, bin, weight);
    check(bin == 10, $sformatf("bin of (1,32): %0d", bin));
    dy_model_pruner::bin_of(-32, 31, bin, weight);
    check(bin == 19, $sformatf("bin of (-32,31): %0d", bin));
    dy_model_pruner::bin_of(8184, 8184, bin, weight);
    check(bin == 2 && weight == 16368, $sformatf("bin of the largest 10-bit gradient: %0d", bin));

    // Top two, equal weights to the lower mode
    foreach (hist[i]) hist[i] = 0;
    dy_model_pruner::top_two(hist, mode, valid);
    check(!valid[0] && !valid[1], "empty histogram has no mode");
    hist[9] = 10;
    hist[7] = 10;
    hist[5] = 10;
    hist[3] = 4;
    dy_model_pruner::top_two(hist, mode, valid);
    check(valid[0] && valid[1] && mode[0] == 5 && mode[1] == 7, $sformatf(
          "top two of equal weights: %0d %0d", mode[0], mode[1]));
    foreach (hist[i]) hist[i] = 0;
    hist[20] = 7;
    hist[12] = 3;
    hist[30] = 9;
    dy_model_pruner::top_two(hist, mode, valid);
    check(mode[0] == 30 && mode[1] == 20, $sformatf("top two: %0d %0d", mode[0], mode[1]));
    foreach (hist[i]) hist[i] = 0;
    hist[33] = 1;
    dy_model_pruner::top_two(hist, mode, valid);
    check(valid[0] && mode[0] == 33 && !valid[1], "one bin gives P0 alone");

    // Directed 8x8 pictures
    expect_prune("horizontal edge", 0, 0, 10, "horizontal edge");
    expect_prune("vertical edge", 0, 0, 26, "vertical edge");
    expect_prune("diagonal 2", 0, 0, 2, "edge along mode 2");
    expect_prune("diagonal 18", 0, 0, 18, "edge along mode 18");
    expect_prune("flat", 0, 0, -1, "flat");
    expect_prune("full scale", 0, 0, -1, "all 1023");
    expect_prune("column pairs", 0, 0, 26, "column pairs of 0 and 1023");

    // Sobel differences skip the centre column, so single alternating
    // columns give no gradient at all
    expect_prune("columns", 0, 0, -1, "alternating columns of 0 and 1023");

    for (int k = 0; k < 9; k++) begin
      expect_prune("ramp", slope[k], 32, steep_same[k], $sformatf("ramp (%0d,32)", slope[k]));
      expect_prune("ramp", -slope[k], 32, steep_opposite[k], $sformatf("ramp (-%0d,32)", slope[k]));
    end
    for (int k = 0; k < 8; k++) begin
      expect_prune("ramp", 32, slope[k], flat_same[k], $sformatf("ramp (32,%0d)", slope[k]));
      expect_prune("ramp", 32, -slope[k], flat_opposite[k], $sformatf("ramp (32,-%0d)", slope[k]));
    end

    // Weight of one 8x8 block of column pairs is 64 samples of 4 * 1023
    pic = new(8, 8, 10);
    for (int y = 0; y < 8; y++) for (int x = 0; x < 8; x++) pic.set(0, x, y, ((x / 2) % 2) * 1023);
    begin
      int region[1024];
      int hist8[16][dy_model_pruner::NumBins];
      int hist16[4][dy_model_pruner::NumBins];
      int hist32[dy_model_pruner::NumBins];
      foreach (region[i]) region[i] = 0;
      for (int y = 0; y < 8; y++) for (int x = 0; x < 8; x++) region[y*32+x] = pic.get(0, x, y);
      dy_model_pruner::region_histograms(region, 8, 8, hist8, hist16, hist32);
      check(hist8[0][26] == 64 * 4092 && hist32[26] == 64 * 4092 && hist8[1][26] == 0, $sformatf(
            "column pair weight %0d", hist8[0][26]));
    end

    // Regions never see each other: rows in region 0, columns in region 1,
    // regions 2 and 3 flat. Every block of every level follows its region.
    pic = new(64, 56, 10);
    for (int y = 0; y < 56; y++) begin
      for (int x = 0; x < 64; x++) begin
        if (y >= 32) pic.set(0, x, y, 300);
        else if (x < 32) pic.set(0, x, y, ((y / 2) % 2) * 1023);
        else pic.set(0, x, y, ((x / 2) % 2) * 1023);
      end
    end
    pruner = new;
    pruner.run(pic);
    ok = 1;
    for (int n = 8; n <= 32; n *= 2) begin
      for (int y = 0; y < 56; y += n) begin
        for (int x = 0; x < 64; x += n) begin
          expected = (y >= 32) ? -1 : (x < 32) ? 10 : 26;
          pruner.modes(x, y, n, mode, valid);
          if (expected < 0 ? (valid[0] || valid[1]) : (!valid[0] || valid[1] || mode[0] != expected))
          begin
            ok = 0;
            $display("block (%0d,%0d) %0d: %0d/%b %0d/%b, expected %0d", x, y, n, mode[0],
                     valid[0], mode[1], valid[1], expected);
          end
        end
      end
    end
    check(ok, "pruner modes per region at every level");
  endfunction

  // ===========================================================================
  // Whole pictures
  // ===========================================================================

  function automatic dy_model_job make_job(int width, int height, int bit_depth, int tiles, int qp);
    dy_model_job job = new();
    job.set_picture(width, height, bit_depth, tiles, qp);
    job.set_default_lambda(bit_depth);
    job.set_default_weights();
    job.desc.job_tag = 4'h5;
    return job;
  endfunction

  // Runs the model and checks its streams with the decoder
  // Syntax beats and recon for dy_hevc_stream.py
  function automatic void dump_stream(string name, dy_model m, dy_model_picture pic,
                                      dy_model_job job);
    string base = $sformatf("%s/%s_%0db", stream_dir, name, pic.bit_depth);

    foreach (base[i]) if (base[i] == " ") base[i] = "_";
    check(m.recon.save_yuv({base, "_rec.yuv"}), $sformatf("cannot write %s_rec.yuv", base));
    check(dy_model::save_syntax({base, ".syn"}, job, pic.bit_depth, m.syn_beats), $sformatf(
          "cannot write %s.syn", base));
  endfunction

  // The decoder checks decisions only in fast mode with the default model
  function automatic dy_model run_and_decode(
      string name, dy_cfg_t cfg, dy_model_picture pic, dy_model_job job,
      dy_model_search_e search = DyModelFast, dy_model custom = null, bit with_pruner = 1);
    dy_model m = custom;
    dy_model_decoder decoder = new(int'(cfg.BitDepth), int'(cfg.NumRdoCand));
    bit check_decisions = search == DyModelFast && custom == null;
    int syn_total = 0;
    int rec_total = 0;

    if (m == null) begin
      m = new(cfg);
      m.with_pruner = with_pruner;
    end
    m.search = search;
    m.run(pic, job);
    decoder.with_pruner = m.with_pruner;
    check(m.error == "", $sformatf("%s: descriptor refused (%s)", name, m.error));
    if (m.error != "") return m;

    decoder.decode(job, check_decisions ? pic : null, m.syn_beats, m.rec_beats);
    check(decoder.error_count == 0, $sformatf("%s: %0d decoder errors", name, decoder.error_count));
    check(m.recon.compare(decoder.pic) == 0, $sformatf(
          "%s: model recon differs from the decoded picture", name));
    for (int t = 0; t < NumTiles; t++) begin
      syn_total += m.syn_beats[t].size();
      rec_total += m.rec_beats[t].size();
    end
    if (stream_dir != "") dump_stream(name, m, pic, job);
    $display(
        "%-28s %0dx%0d %0d-bit tiles %0d: syntax %0d beats, recon %0d beats, J luma %0d chroma %0d, %0d decisions checked",
        name, pic.width, pic.height, pic.bit_depth, job.desc.tile_cols, syn_total, rec_total,
        m.luma_cost, m.chroma_cost, decoder.decisions_checked);
    return m;
  endfunction

  function automatic void check_flat(dy_cfg_t cfg);
    int bit_depth = int'(cfg.BitDepth);
    dy_model_picture pic = new(128, 64, bit_depth);
    dy_model_job job = make_job(128, 64, bit_depth, 1, 30);
    dy_model m;
    bit all_uncoded = 1;
    string mid_text = $sformatf("samples %0d", 1 << (bit_depth - 1));
    dy_model_decoder decoder = new(bit_depth, int'(cfg.NumRdoCand));
    dy_model_beat_t syn[NumTiles][$];
    string text;

    // Mid grey is predicted exactly from the substituted references
    pic.fill_flat(1 << (bit_depth - 1), 1 << (bit_depth - 1));
    m = run_and_decode("flat mid grey", cfg, pic, job);
    check(m.recon.compare(pic) == 0, "flat picture reconstructs exactly");
    for (int i = 0; i < m.ctus[0].size(); i++) begin
      for (int j = 0; j < m.ctus[0][i].cus.size(); j++) begin
        dy_model_cu cu = m.ctus[0][i].cus[j];
        if (cu.size != 32 || cu.pu[0].mode > ModeDc || cu.coded() || cu.chroma_ipm != 4)
          all_uncoded = 0;
      end
    end
    check(all_uncoded, "flat picture is coded as uncoded planar or DC 32x32 CUs");
    check(m.describe_syntax(0, 0, m.syn_beats[0][0].tdata).substr(0, 14) == "tag 5 ctu (0,0)",
          m.describe_syntax(0, 0, m.syn_beats[0][0].tdata));
    text = m.describe_syntax(0, 3, m.syn_beats[0][3].tdata);
    check(text == "region 1 split32 0 split16 0000 rest 0", text);
    check(m.describe_syntax(0, 4, m.syn_beats[0][4].tdata).substr(0, 16) == "cu (32,0) size 32",
          m.describe_syntax(0, 4, m.syn_beats[0][4].tdata));
    check(m.describe_recon(0, 1, m.rec_beats[0][1].tdata).substr(0, 7) == "region 0",
          m.describe_recon(0, 1, m.rec_beats[0][1].tdata));
    check(m.describe_recon(0, 2, m.rec_beats[0][2].tdata).substr(0, mid_text.len() - 1) == mid_text,
          m.describe_recon(0, 2, m.rec_beats[0][2].tdata));
    check(m.syn_beats[0].size() == 2 * (1 + 4 + 4), $sformatf(
          "flat syntax beats %0d", m.syn_beats[0].size()));

    // Corrupted syntax records must reach the decoder's error count
    decoder.max_print = 0;
    syn = m.syn_beats;
    syn[0][1].tdata[3] = 1'b1;
    decoder.decode(job, null, syn, m.rec_beats);
    check(decoder.error_count != 0, "decoder flags a 16x16 split flag of an unsplit 32x32 node");
    syn = m.syn_beats;
    syn[0][1].tdata[7] = 1'b1;
    decoder.decode(job, null, syn, m.rec_beats);
    check(decoder.error_count != 0, "decoder flags a region beat with bit 7 set");
    syn = m.syn_beats;
    syn[0][0].tdata[26] = 1'b1;
    decoder.decode(job, null, syn, m.rec_beats);
    check(decoder.error_count != 0, "decoder flags a CTU header with bit 26 set");
    syn = m.syn_beats;
    syn[0].delete(3);
    decoder.decode(job, null, syn, m.rec_beats);
    check(decoder.error_count != 0, "decoder flags a missing region beat");
    syn = m.syn_beats;
    decoder.decode(job, null, syn, m.rec_beats);
    check(decoder.error_count == 0, "decoder accepts the untouched copy");

    pic.fill_flat(100 << (bit_depth - 8), 90 << (bit_depth - 8));
    void'(run_and_decode("flat off grey", cfg, pic, job));
  endfunction

  function automatic bit inner_region(dy_model_ctu ctu, int r, int width, int height);
    return ctu.ctu_x * 64 + (r % 2) * 32 + 32 <= width && ctu.ctu_y * 64 + (r / 2) * 32 + 32 <= height;
  endfunction

  function automatic void check_synthetic(dy_cfg_t cfg);
    int bit_depth = int'(cfg.BitDepth);
    dy_model_fixed_pruner pruned;
    int pruner_chosen;
    dy_model_block pu;
    int list[ModelMaxCand];
    int num;
    bit split_seen;
    dy_model_picture pic;
    dy_model_job job;
    dy_model m;
    dy_model fast;
    int qp_low = (bit_depth > 8) ? -12 : 0;

    pic = new(136, 72, bit_depth);
    pic.fill_noise(1234, 30 << (bit_depth - 8));
    job = make_job(136, 72, bit_depth, 1, 22);
    void'(run_and_decode("noise qp 22", cfg, pic, job));
    void'(run_and_decode("noise qp 22 without pruner", cfg, pic, job, DyModelFast, null, 0));
    job = make_job(136, 72, bit_depth, 1, 37);
    void'(run_and_decode("noise qp 37", cfg, pic, job));
    job = make_job(136, 72, bit_depth, 1, qp_low);
    void'(run_and_decode("noise lowest qp", cfg, pic, job));
    job = make_job(136, 72, bit_depth, 1, 51);
    void'(run_and_decode("noise qp 51", cfg, pic, job));

    pic = new(200, 72, bit_depth);
    pic.fill_ramp();
    job = make_job(200, 72, bit_depth, 1, 27);
    void'(run_and_decode("ramp partial ctus", cfg, pic, job));

    // Stripes of noise and ramps, so that many nodes split
    pic = new(136, 72, bit_depth);
    pic.fill_noise(1234, 30 << (bit_depth - 8));
    for (int y = 0; y < 72; y++) begin
      for (int x = 0; x < 136; x++) begin
        if ((x / 12 + y / 20) % 2 == 0)
          pic.set(0, x, y, ((x * 7 + y * 3) % 256) << (bit_depth - 8));
      end
    end
    job = make_job(136, 72, bit_depth, 1, 22);
    fast = run_and_decode("stripes", cfg, pic, job);
    split_seen = 0;
    for (int i = 0; i < fast.ctus[0].size(); i++) begin
      for (int r = 0; r < 4; r++) begin
        if (fast.ctus[0][i].split32[r] && inner_region(fast.ctus[0][i], r, 136, 72)) split_seen = 1;
      end
    end
    check(split_seen, "stripes split some 32x32 node inside the picture");

    // Thresholds near the mean cost of each level fire on part of the nodes
    job.thresh.th32 = 32'(fast.luma_cost / 12);
    job.thresh.th16 = 32'(fast.luma_cost / 12 / 4);
    job.thresh.th8  = 32'(fast.luma_cost / 12 / 16);
    void'(run_and_decode("stripes thresholds", cfg, pic, job));

    // A threshold that always fires keeps every inner 32x32 node whole
    job.thresh.th32 = 32'hffff_ffff;
    m = run_and_decode("threshold always fires", cfg, pic, job);
    check(m.luma_cost != fast.luma_cost, "the threshold changes decisions");
    for (int i = 0; i < m.ctus[0].size(); i++) begin
      for (int r = 0; r < 4; r++) begin
        if (inner_region(m.ctus[0][i], r, 136, 72))
          check(!m.ctus[0][i].split32[r], "TH32 keeps 32x32 CUs");
      end
    end

    // Delta QP at every CTU over mixed flat and noisy content
    pic = new(256, 128, bit_depth);
    pic.fill_noise(7, 20 << (bit_depth - 8));
    for (int y = 0; y < 128; y++) begin
      for (int x = 0; x < 256; x++) begin
        if ((x / 64 + y / 64) % 2 == 0) pic.set(0, x, y, 1 << (bit_depth - 1));
      end
    end
    for (int y = 0; y < 64; y++) begin
      for (int x = 0; x < 128; x++) begin
        if ((x / 32 + y / 32) % 2 == 0) begin
          pic.set(1, x, y, 1 << (bit_depth - 1));
          pic.set(2, x, y, 1 << (bit_depth - 1));
        end
      end
    end
    job = make_job(256, 128, bit_depth, 1, 30);
    job.desc.qpmap_en = 1;
    job.qp_map = new[8];
    job.qp_map[0] = 5;
    job.qp_map[1] = -7;
    job.qp_map[2] = 12;
    job.qp_map[3] = -40;
    job.qp_map[4] = 30;
    job.qp_map[5] = -3;
    job.qp_map[6] = 0;
    job.qp_map[7] = 21;
    m = run_and_decode("delta qp map", cfg, pic, job);
    check(
        m.ctus[0][3].qp == ((bit_depth > 8) ? -10 : 0) && m.ctus[0][4].qp == 51 && m.ctus[0][0].qp == 35,
        $sformatf("CTU QPs %0d %0d %0d", m.ctus[0][3].qp, m.ctus[0][4].qp, m.ctus[0][0].qp));

    // Exhaustive search on a small picture
    pic = new(72, 40, bit_depth);
    pic.fill_noise(3, 25 << (bit_depth - 8));
    job = make_job(72, 40, bit_depth, 1, 27);
    fast = run_and_decode("noise fast", cfg, pic, job);
    m = run_and_decode("noise exhaustive", cfg, pic, job, DyModelExhaustive);
    $display("exhaustive over fast luma cost: %0.4f", real'(m.luma_cost) / real'(fast.luma_cost));

    // Pruner modes through the hook, on stripes along the direction of modes 2 and 34
    for (int y = 0; y < 40; y++) begin
      for (int x = 0; x < 72; x++)
      pic.set(0, x, y, ((((x + y) / 3) % 2) * 120 + 60) << (bit_depth - 8));
    end
    pruned = new(cfg);
    m = run_and_decode("diagonal stripes with pruner", cfg, pic, job, DyModelFast, pruned);
    pruner_chosen = 0;
    for (int i = 0; i < m.ctus[0].size(); i++) begin
      for (int j = 0; j < m.ctus[0][i].cus.size(); j++) begin
        for (int k = 0; k < m.ctus[0][i].cus[j].num_pu(); k++) begin
          pu = m.ctus[0][i].cus[j].pu[k];
          dy_model_lib::cand_list(pu.mpm, '{18, 2}, '{1, 1}, list, num);
          check(pu.mode inside {list}, $sformatf("mode %0d is in the list %p", pu.mode, list));
          if (!pu.mpm_flag && pu.mode inside {18, 2, 34}) pruner_chosen++;
        end
      end
    end
    check(pruner_chosen > 0, "some PU takes a pruner mode");
  endfunction

  function automatic void check_tiles(dy_cfg_t cfg);
    int bit_depth = int'(cfg.BitDepth);
    dy_model_picture pic = new(1032, 72, bit_depth);
    dy_model_job job = make_job(1032, 72, bit_depth, 4, 27);
    dy_model m;

    pic.fill_noise(42, 40 << (bit_depth - 8));
    for (int y = 0; y < 72; y++) begin
      for (int x = 0; x < 1032; x++)
      if ((x / 48) % 3 == 0) pic.set(0, x, y, (x * 3 + y * 5) % (1 << bit_depth));
    end
    m = run_and_decode("four tiles", cfg, pic, job);
    for (int t = 0; t < 4; t++) begin
      check(m.ctus[t].size() == 2 * (job.col_bound(t + 1) - job.col_bound(t)), $sformatf(
            "tile %0d CTU count", t));
    end

    check_descriptors(bit_depth);
  endfunction

  function automatic void expect_check(int bit_depth, dy_model_job job, string expected,
                                       string text);
    string reason = job.check(bit_depth);
    check(reason == expected, $sformatf("%s: '%s', expected '%s'", text, reason, expected));
  endfunction

  // Descriptor check cases
  function automatic void check_descriptors(int bit_depth);
    int bytes_per_sample = (bit_depth > 8) ? 2 : 1;
    int qp_low = -6 * (bit_depth - 8);
    dy_model_job job;

    // Picture size
    expect_check(bit_depth, make_job(100, 64, bit_depth, 1, 27), "width", "width 100");
    expect_check(bit_depth, make_job(0, 64, bit_depth, 1, 27), "width", "width 0");
    expect_check(bit_depth, make_job(4104, 64, bit_depth, 1, 27), "width", "width 4104");
    expect_check(bit_depth, make_job(64, 0, bit_depth, 1, 27), "height", "height 0");
    expect_check(bit_depth, make_job(64, 4100, bit_depth, 1, 27), "height", "height 4100");
    expect_check(bit_depth, make_job(64, 4104, bit_depth, 1, 27), "height", "height 4104");
    expect_check(bit_depth, make_job(4096, 4096, bit_depth, 1, 27), "", "4096x4096");
    expect_check(bit_depth, make_job(8, 8, bit_depth, 1, 27), "", "8x8");

    // Tile columns
    expect_check(bit_depth, make_job(512, 64, bit_depth, 0, 27), "tile columns", "no tile column");
    expect_check(bit_depth, make_job(2048, 64, bit_depth, 5, 27), "tile columns", "five columns");
    expect_check(bit_depth, make_job(128, 128, bit_depth, 1, 27), "", "128x128 one column");
    expect_check(bit_depth, make_job(8, 64, bit_depth, 1, 27), "", "8 wide one column");
    expect_check(bit_depth, make_job(960, 64, bit_depth, 4, 27), "tile column width",
                 "960 wide four columns");
    expect_check(bit_depth, make_job(1000, 64, bit_depth, 4, 27), "", "1000 wide four columns");
    expect_check(bit_depth, make_job(1024, 64, bit_depth, 4, 27), "", "1024 wide four columns");
    expect_check(bit_depth, make_job(512, 64, bit_depth, 2, 27), "", "512 wide two columns");
    expect_check(bit_depth, make_job(456, 64, bit_depth, 2, 27), "", "456 wide two columns");
    expect_check(bit_depth, make_job(448, 64, bit_depth, 2, 27), "tile column width",
                 "448 wide two columns");
    expect_check(bit_depth, make_job(128, 128, bit_depth, 2, 27), "tile column width",
                 "128 wide two columns");
    expect_check(bit_depth, make_job(768, 64, bit_depth, 3, 27), "", "768 wide three columns");
    expect_check(bit_depth, make_job(760, 64, bit_depth, 3, 27), "", "760 wide three columns");
    expect_check(bit_depth, make_job(704, 64, bit_depth, 3, 27), "tile column width",
                 "704 wide three columns");

    // Picture QP
    expect_check(bit_depth, make_job(128, 64, bit_depth, 1, qp_low - 1), "picture QP",
                 "QP below range");
    expect_check(bit_depth, make_job(128, 64, bit_depth, 1, qp_low), "", "lowest QP");
    expect_check(bit_depth, make_job(128, 64, bit_depth, 1, 51), "", "QP 51");
    expect_check(bit_depth, make_job(128, 64, bit_depth, 1, 52), "picture QP", "QP 52");

    // Bases and strides
    job = make_job(128, 64, bit_depth, 1, 27);
    job.desc.cb_base[3] = 1'b1;
    expect_check(bit_depth, job, "base alignment", "Cb base off by 8");
    job = make_job(128, 64, bit_depth, 1, 27);
    job.desc.qpmap_base = 40'h40_0000_0004;
    expect_check(bit_depth, job, "base alignment", "QP map base off by 4, map disabled");
    job = make_job(128, 64, bit_depth, 1, 27);
    job.desc.qpmap_base = 40'h40_0000_0010;
    job.desc.qpmap_en = 1'b1;
    expect_check(bit_depth, job, "", "QP map enabled");
    job = make_job(128, 64, bit_depth, 1, 27);
    job.desc.luma_stride = StrideWidth'(256 * bytes_per_sample + 8);
    expect_check(bit_depth, job, "stride alignment", "luma stride off by 8");
    job = make_job(128, 64, bit_depth, 1, 27);
    job.desc.luma_stride = StrideWidth'(128 * bytes_per_sample - 16);
    expect_check(bit_depth, job, "luma stride", "luma stride below the row");
    job = make_job(128, 64, bit_depth, 1, 27);
    job.desc.chroma_stride = StrideWidth'(64 * bytes_per_sample - 16);
    expect_check(bit_depth, job, "chroma stride", "chroma stride below the row");
    job = make_job(128, 64, bit_depth, 1, 27);
    job.desc.luma_stride = StrideWidth'(4096);
    job.desc.chroma_stride = StrideWidth'(64 * bytes_per_sample);
    expect_check(bit_depth, job, "", "padded luma stride, tight chroma stride");
  endfunction

  function automatic void check_cases(dy_cfg_t cfg);
    int bit_depth = int'(cfg.BitDepth);
    string suffix = (bit_depth > 8) ? "10b" : "8b";
    string names[7] = '{
        "testsrc2",
        "mandelbrot",
        "smptehdbars",
        "noise",
        "edges",
        "edges",
        "saturated"
    };
    int widths[7] = '{200, 72, 1032, 136, 104, 72, 64};
    int heights[7] = '{72, 136, 40, 72, 56, 112, 64};
    int tiles[7] = '{1, 1, 4, 1, 1, 1, 1};
    dy_model_picture pic;
    dy_model_job job;
    string file_name;

    for (int i = 0; i < 7; i++) begin
      if (names[i] == "saturated" && bit_depth == 8) continue;
      file_name =
          $sformatf("%s/%s_%0dx%0d_%s.yuv", cases_dir, names[i], widths[i], heights[i], suffix);
      pic = new(widths[i], heights[i], bit_depth);
      check(pic.load_yuv(file_name), $sformatf("cannot read %s", file_name));
      job = make_job(widths[i], heights[i], bit_depth, tiles[i], 32);
      void'(run_and_decode(
          $sformatf("%s_%0dx%0d", names[i], widths[i], heights[i]), cfg, pic, job
      ));
    end
  endfunction

  // ===========================================================================
  // Main
  // ===========================================================================

  initial begin
    static dy_cfg_t configs[2] = '{DyCfg8bit, DyCfg10bit};

    if (!$value$plusargs("cases=%s", cases_dir)) cases_dir = "dv/tests/cases";
    if (!$value$plusargs("stream_dir=%s", stream_dir)) stream_dir = "";

    check_matrices();
    check_transforms();
    check_prediction();
    check_modes();
    check_scans();
    check_costs();
    check_pruner();
    $display("block checks done, %0d failures", failures);

    foreach (configs[i]) begin
      check_flat(configs[i]);
      check_synthetic(configs[i]);
      check_tiles(configs[i]);
      check_cases(configs[i]);
    end

    $display("%0d checks, %0d failures", checks, failures);
    if (failures != 0) $fatal(1, "model self-check failed");
    $display("PASS");
    $finish;
  end

endmodule
