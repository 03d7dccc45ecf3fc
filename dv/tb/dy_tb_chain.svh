// =============================================================================
// dy_tb_chain.svh : content, settings and checks of the 4x4 chain tests
// =============================================================================

typedef class dy_tb_settings;

class dy_tb_chain;

  localparam int NumCases = 8;
  localparam string CaseStems[NumCases] = '{
      "testsrc2",
      "mandelbrot",
      "smptehdbars",
      "noise",
      "flat",
      "edges",
      "flatmix",
      "saturated_alternate"
  };
  localparam int unsigned CaseSizes[NumCases][2] = '{
      '{200, 72},
      '{72, 136},
      '{1032, 40},
      '{136, 72},
      '{128, 64},
      '{104, 56},
      '{168, 72},
      '{136, 72}
  };

  // Synthetic sources are rendered at this size and repeated
  localparam int unsigned TileSize = 128;

  // Case files and synthetic sources, by name and bit depth
  static dy_tb_picture sources[string];

  // ===========================================================================
  // Settings
  // ===========================================================================

  static function void select(dy_tb_settings settings, int unsigned bit_depth);
    int qp_min;
    qp_min = -6 * (int'(bit_depth) - 8);
    case (settings.name)

      // Most 8x8 CUs go NxN, so 4x4 and 8x8 jobs share the small lane. Above
      // QP 16 fewer than half of them do with this content.
      "chain_nxn": begin
        settings.mix       = "nxn";
        settings.width     = 1024;
        settings.height    = 64;
        settings.tile_cols = 4;
        settings.pic_qp    = qp_min + int'($urandom_range(16 - qp_min));
        settings.syn_ready = 70;
        settings.rec_ready = 70;
        settings.reach     = "nxn_share";
      end

      // Flat 8x8 blocks next to detailed ones, so TH8 and TH16 fire on part
      // of the nodes while NxN children of the same parents are decided
      "chain_fire": begin
        settings.mix        = "fire";
        settings.width      = 1024;
        settings.height     = 64;
        settings.tile_cols  = 4;
        settings.pic_qp     = 22;
        settings.thresholds = "chain";
        settings.syn_ready  = 60;
        settings.rec_ready  = 50;
        settings.stall_max  = 3000;
        settings.reach      = "fire_nxn";
      end

      // The reset falls inside the 4x4 loops of the first CTU row
      "chain_reset": begin
        settings.mix          = "nxn";
        settings.width        = 1024;
        settings.height       = 64;
        settings.tile_cols    = 4;
        settings.pic_qp       = qp_min + int'($urandom_range(16 - qp_min));
        settings.syn_ready    = 75;
        settings.rec_ready    = 75;
        settings.reset_midway = 1;
        settings.reset_after  = 3000;
        settings.reset_spread = 20000;
        settings.reach        = "nxn_share";
      end
      default: draw(settings, bit_depth);
    endcase
  endfunction

  // Every setting of the random test comes from the seed
  static function void draw(dy_tb_settings settings, int unsigned bit_depth);
    string       kinds      [5] = '{"off", "random", "chain", "never", "fire"};
    int          qp_min;
    int unsigned ctu_columns;
    qp_min                  = -6 * (int'(bit_depth) - 8);
    settings.mix            = "random";
    settings.tile_cols      = $urandom_range(4, 1);

    // A single tile runs its chain alone, so it gets the smaller pictures
    if (settings.tile_cols == 1) begin
      settings.width  = 8 * $urandom_range(40, 1);
      settings.height = 8 * $urandom_range(16, 1);
    end else begin
      ctu_columns     = 4 * settings.tile_cols + $urandom_range(1);
      settings.width  = 64 * (ctu_columns - 1) + 8 * $urandom_range(8, 1);
      settings.height = 8 * $urandom_range(settings.tile_cols > 2 ? 8 : 12, 1);
    end

    settings.pic_qp         = qp_min + int'($urandom_range(51 - qp_min));
    settings.qpmap          = $urandom_range(1) ? "random" : "off";
    settings.thresholds     = kinds[$urandom_range(4)];
    settings.latency        = $urandom_range(300, 1);
    settings.gap_percent    = $urandom_range(50);
    settings.syn_ready      = $urandom_range(100, 30);
    settings.rec_ready      = $urandom_range(100, 30);
    settings.stall_max      = $urandom_range(2) == 0 ? $urandom_range(3000, 400) : 0;
    settings.jitter_weights = 1;
    $display("chain: drawn %0dx%0d, %0d tiles, QP %0d, map %s, thresholds %s, latency %0d, gaps %0d %%, TREADY %0d/%0d %%, stalls up to %0d",
             settings.width, settings.height, settings.tile_cols, settings.pic_qp, settings.qpmap,
             settings.thresholds, settings.latency, settings.gap_percent, settings.syn_ready,
             settings.rec_ready, settings.stall_max);
  endfunction

  // TH16 and TH8 scaled like the SSE, TH32 off
  static function dy_thresh_set_t thresholds(int unsigned bit_depth);
    return '{
        th32: 32'd0,
        th16: 32'd10000 << (2 * (bit_depth - 8)),
        th8: 32'd1000 << (2 * (bit_depth - 8))
    };
  endfunction

  // ===========================================================================
  // Content
  // ===========================================================================

  static function dy_tb_picture source(string name, string cases_dir, int unsigned bit_depth);
    dy_tb_picture picture;
    string        key;
    key = $sformatf("%s_%0d", name, bit_depth);
    if (sources.exists(key)) return sources[key];
    for (int i = 0; i < NumCases; i++) begin
      if (CaseStems[i] != name) continue;
      picture = new(CaseSizes[i][0], CaseSizes[i][1], bit_depth);
      if (!picture.load($sformatf(
              "%s/%s_%0dx%0d_%0db.yuv", cases_dir, name, CaseSizes[i][0], CaseSizes[i][1], bit_depth
          )))
        return null;
      sources[key] = picture;
      return picture;
    end

    // White noise is the synthetic noise kind, the noise case is milder
    picture = new(TileSize, TileSize, bit_depth);
    picture.synthesize(name == "white" ? "noise" : name, 32'h5EED + bit_depth);
    sources[key] = picture;
    return picture;
  endfunction

  // Fills the picture block by block, each block cut from a source picked at
  // random and read at a random offset, wrapping around the source
  static function bit compose(dy_tb_picture picture, string recipe, string cases_dir,
                              int unsigned seed);
    string        names    [$];
    dy_tb_picture picked   [$];
    dy_tb_picture from;
    int unsigned  block;
    int unsigned  offset_x;
    int unsigned  offset_y;
    case (recipe)
      "nxn": begin
        names = '{"mandelbrot", "mandelbrot", "mandelbrot", "white"};
        block = 16;
      end
      "fire": begin
        names = '{"flat", "ramp", "white", "white", "mandelbrot"};
        block = 8;
      end
      default: begin
        names = '{
            "testsrc2",
            "mandelbrot",
            "smptehdbars",
            "noise",
            "flat",
            "edges",
            "flatmix",
            "saturated_alternate",
            "white",
            "ramp",
            "patches",
            "fine",
            "blocks",
            "sparse",
            "diagonal",
            "saturated"
        };
        block = 8 << $urandom_range(3);
      end
    endcase
    foreach (names[i]) begin
      picked.push_back(source(names[i], cases_dir, picture.bit_depth));
      if (picked[i] == null) return 0;
    end

    void'($urandom(seed));
    for (int unsigned y = 0; y < picture.height; y += block) begin
      for (int unsigned x = 0; x < picture.width; x += block) begin
        from     = picked[$urandom_range(picked.size() - 1)];
        offset_x = 2 * $urandom_range(255);
        offset_y = 2 * $urandom_range(255);
        copy_block(picture, from, x, y, block, offset_x, offset_y);
      end
    end
    picture.name = {"composed ", recipe};
    return 1;
  endfunction

  static function void copy_block(dy_tb_picture picture, dy_tb_picture from, int unsigned x0,
                                  int unsigned y0, int unsigned block, int unsigned offset_x,
                                  int unsigned offset_y);
    int unsigned scale;
    int unsigned value;
    for (int p = 0; p < 3; p++) begin
      scale = p == 0 ? 1 : 2;
      for (int unsigned y = y0 / scale; y < (y0 + block) / scale && y < picture.plane_height(p); y++)
      begin
        for (
            int unsigned x = x0 / scale; x < (x0 + block) / scale && x < picture.plane_width(p); x++
        ) begin
          value = from.get(p, (x + offset_x / scale) % from.plane_width(p),
                           (y + offset_y / scale) % from.plane_height(p));
          picture.set(p, x, y, value);
        end
      end
    end
  endfunction

  // ===========================================================================
  // Reach
  // ===========================================================================

  static function void check(dy_tb_reach reach, string kind, ref string problems[$]);
    case (kind)
      "nxn_share": begin
        if (reach.examined[2] < 64 || 2 * reach.nxn_cus <= reach.examined[2]) begin
          problems.push_back($sformatf(
                             "reach: %0d of %0d examined 8x8 nodes went NxN, not most of 64 or more",
                             reach.nxn_cus,
                             reach.examined[2]
                             ));
        end
      end
      "fire_nxn": begin
        for (int l = 1; l < 3; l++) begin
          if (reach.fired[l] == 0 || reach.fired[l] == reach.examined[l]) begin
            problems.push_back($sformatf(
                               "reach: threshold of level %0d fired on %0d of %0d nodes, not on a share",
                               32 >> l,
                               reach.fired[l],
                               reach.examined[l]
                               ));
          end
        end
        if (reach.nxn_cus < 16) begin
          problems.push_back($sformatf("reach: %0d NxN CUs, fewer than 16", reach.nxn_cus));
        end
      end
      default: ;
    endcase
  endfunction

endclass
