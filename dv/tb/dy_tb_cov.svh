// =============================================================================
// dy_tb_cov.svh : functional coverage of the decided records
// =============================================================================

// One instance per test, sampled by the scoreboard from every received
// syntax record. Bins are read from the coverage data file, because
// get_coverage() returns 0 in Verilator.
class dy_tb_cov;

  // ===========================================================================
  // Covergroups
  // ===========================================================================

  // PU size index 0 to 3 for 4x4 to 32x32, MPM index 3 for a remaining mode
  covergroup cg_luma with function sample (int size, int mode, int mpm);
    cp_size: coverpoint size {bins pu4 = {0}; bins pu8 = {1}; bins pu16 = {2}; bins pu32 = {3};}
    cp_mode: coverpoint mode {bins mode[] = {[0 : 34]};}
    cp_mpm: coverpoint mpm {bins mpm0 = {0}; bins mpm1 = {1}; bins mpm2 = {2}; bins other = {3};}
    size_mode: cross cp_size, cp_mode;
    size_mpm: cross cp_size, cp_mpm;
  endgroup

  // Chroma block size index 0 to 2 for 4x4 to 16x16
  covergroup cg_chroma with function sample (int size, int ipm, int mode);
    cp_size: coverpoint size {bins block4 = {0}; bins block8 = {1}; bins block16 = {2};}
    cp_ipm: coverpoint ipm {bins planar = {0}; bins dm = {4};}
    cp_mode: coverpoint mode {bins mode[] = {[0 : 34]};}
    size_ipm: cross cp_size, cp_ipm;
  endgroup

  // Split flags of unforced 32x32 and 16x16 nodes, and the partition of
  // 8x8 CUs (split is NxN)
  covergroup cg_split with function sample (int level, bit split);
    cp_level: coverpoint level {bins cu32 = {32}; bins cu16 = {16}; bins cu8 = {8};}
    cp_split: coverpoint split {bins whole = {0}; bins split = {1};}
    level_split: cross cp_level, cp_split;
  endgroup

  // Forced nodes by level and number of children inside the picture. A
  // forced 16x16 node never has four, because widths and heights are
  // multiples of 8.
  covergroup cg_forced with function sample (int level, int present);
    cp_node: coverpoint level * 10 + present {
      bins node32_one = {321};
      bins node32_two = {322};
      bins node32_four = {324};
      bins node16_one = {161};
      bins node16_two = {162};
    }
  endgroup

  function new();
    cg_luma   = new;
    cg_chroma = new;
    cg_split  = new;
    cg_forced = new;
  endfunction

  // ===========================================================================
  // Sampling
  // ===========================================================================

  // Modes of one CU beat
  function void sample_cu(dy_tb_beat_t cu);
    int mpm;
    for (int k = 0; k < (cu[8] ? 4 : 1); k++) begin
      mpm = cu[24+16*k+6] ? int'(cu[24+16*k+7+:2]) : 3;
      cg_luma.sample(cu[8] ? 0 : int'(cu[7:6]) + 1, int'(cu[24+16*k+:6]), mpm);
    end
    cg_chroma.sample(int'(cu[7:6]), int'(cu[17:15]), int'(cu[23:18]));
    if (cu[7:6] == 2'd0) cg_split.sample(8, cu[8]);
  endfunction

  // Split flags of one region beat of the region at luma (x, y)
  function void sample_region(dy_tb_beat_t region, int unsigned x, int unsigned y,
                              int unsigned width, int unsigned height);
    sample_node(32, region[2], x, y, width, height);
    if (!region[2]) return;
    for (int unsigned k = 0; k < 4; k++) begin
      if (x + 16 * (k % 2) >= width || y + 16 * (k / 2) >= height) continue;
      sample_node(16, region[3+k], x + 16 * (k % 2), y + 16 * (k / 2), width, height);
    end
  endfunction

  function void sample_node(int unsigned size, bit split, int unsigned x, int unsigned y,
                            int unsigned width, int unsigned height);
    int unsigned present;
    if (x + size <= width && y + size <= height) begin
      cg_split.sample(size, split);
      return;
    end
    present = 0;
    for (int unsigned k = 0; k < 4; k++) begin
      if (x + size / 2 * (k % 2) < width && y + size / 2 * (k / 2) < height) present++;
    end
    cg_forced.sample(size, present);
  endfunction

endclass
