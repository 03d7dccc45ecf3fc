// =============================================================================
// dy_tb_reach.svh : counts showing that a directed test reaches its case
// =============================================================================

// The counts are taken from the model's decisions. The scoreboard holds the
// design's records to them beat by beat, so in a passing test they are also
// the design's decisions.
class dy_tb_reach;

  localparam string ModeNames[3] = '{"mode 2", "mode 34", "modes 11 to 25"};

  dy_tb_job    job;

  // By level: 0 for 32x32, 1 for 16x16, 2 for 8x8
  int unsigned examined             [ 3];
  int unsigned fired                [ 3];
  int unsigned parent_wins          [ 3];

  // 4x4 PUs 1 and 3 of NxN CUs, whose bottom-left samples are not yet coded
  int unsigned nxn_cus;
  int unsigned late_pus;
  int unsigned late_pus_bottom_left;

  // PUs on a tile or picture edge: mode 2, mode 34, modes 11 to 25
  int unsigned edge_pus;
  int unsigned edge_modes           [ 3];
  int unsigned edge_mode_sides      [ 3] [4];
  int unsigned mode_count           [35];

  function new(dy_tb_job job);
    this.job = job;
  endfunction

  // ===========================================================================
  // Counting
  // ===========================================================================

  function int unsigned level(int unsigned size);
    return size == 32 ? 0 : size == 16 ? 1 : 2;
  endfunction

  function longint unsigned threshold(int unsigned size);
    case (size)
      32:      return job.thresh.th32;
      16:      return job.thresh.th16;
      default: return job.thresh.th8;
    endcase
  endfunction

  function bit inside_picture(int unsigned x, int unsigned y, int unsigned size);
    return x + size <= job.width && y + size <= job.height;
  endfunction

  function void count(const ref dy_model_ctu ctus[NumTiles][$]);
    foreach (ctus[t, n]) count_ctu(ctus[t][n]);
  endfunction

  function void count_ctu(dy_model_ctu ctu);
    int unsigned x;
    int unsigned y;
    dy_model_cu  cu;

    // Nodes whose unsplit candidate was evaluated, from the split flags
    for (int unsigned r = 0; r < 4; r++) begin
      if (!ctu.region_present[r]) continue;
      x = 64 * ctu.ctu_x + 32 * (r % 2);
      y = 64 * ctu.ctu_y + 32 * (r / 2);
      if (inside_picture(x, y, 32)) examined[0]++;
      if (!ctu.split32[r]) continue;
      for (int unsigned k = 0; k < 4; k++) begin
        if (!inside_picture(x + 16 * (k % 2), y + 16 * (k / 2), 8)) continue;
        if (inside_picture(x + 16 * (k % 2), y + 16 * (k / 2), 16)) examined[1]++;
        if (!ctu.split16[4*r+k]) continue;
        for (int unsigned j = 0; j < 4; j++) begin
          if (inside_picture(x + 16 * (k % 2) + 8 * (j % 2), y + 16 * (k / 2) + 8 * (j / 2), 8))
            examined[2]++;
        end
      end
    end

    foreach (ctu.cus[i]) begin
      cu = ctu.cus[i];
      if (cu.nxn) begin
        nxn_cus++;
        for (int k = 1; k < 4; k += 2) begin
          late_pus++;
          if (cu.pu[k].mode == 0 || (cu.pu[k].mode >= 2 && cu.pu[k].mode <= 9))
            late_pus_bottom_left++;
        end
      end else if (threshold(cu.size) != 0 && longint'(cu.pu[0].cost) < threshold(cu.size)) begin
        fired[level(cu.size)]++;
      end else begin
        parent_wins[level(cu.size)]++;
      end
      for (int k = 0; k < cu.num_pu(); k++) count_edge(ctu.tile, cu, k);
    end
  endfunction

  // Sides: 0 tile left, 1 tile right, 2 picture top, 3 picture bottom
  function void count_edge(int unsigned tile, dy_model_cu cu, int k);
    int unsigned size;
    int unsigned x;
    int unsigned y;
    int unsigned right;
    int unsigned kind;
    bit          side  [4];
    size  = cu.nxn ? 4 : cu.size;
    x     = cu.x + (cu.nxn ? 4 * (k % 2) : 0);
    y     = cu.y + (cu.nxn ? 4 * (k / 2) : 0);
    right = 64 * job.col_bound(tile + 1);
    if (right > job.width) right = job.width;
    side[0] = x == 64 * job.col_bound(tile);
    side[1] = x + size == right;
    side[2] = y == 0;
    side[3] = y + size == job.height;
    mode_count[cu.pu[k].mode]++;
    if (!(side[0] || side[1] || side[2] || side[3])) return;
    edge_pus++;
    case (cu.pu[k].mode)
      2:       kind = 0;
      34:      kind = 1;
      default: kind = cu.pu[k].mode >= 11 && cu.pu[k].mode <= 25 ? 2 : 3;
    endcase
    if (kind == 3) return;
    edge_modes[kind]++;
    foreach (side[s]) if (side[s]) edge_mode_sides[kind][s]++;
  endfunction

  // ===========================================================================
  // Report
  // ===========================================================================

  function string summary();
    string text;
    text = $sformatf(
        "nodes examined %0d/%0d/%0d, thresholds fired %0d/%0d/%0d, unsplit without threshold %0d/%0d/%0d (32/16/8)",
        examined[0],
        examined[1],
        examined[2],
        fired[0],
        fired[1],
        fired[2],
        parent_wins[0],
        parent_wins[1],
        parent_wins[2]
    );
    text = {
      text,
      $sformatf(
          "; NxN CUs %0d, PUs 1 and 3 decided %0d, of them planar or modes 2 to 9 %0d",
          nxn_cus,
          late_pus,
          late_pus_bottom_left
      )
    };
    text = {
      text,
      $sformatf(
          "; PUs on a tile or picture edge %0d, mode 2 %0d, mode 34 %0d, modes 11 to 25 %0d",
          edge_pus,
          edge_modes[0],
          edge_modes[1],
          edge_modes[2]
      )
    };
    for (int m = 0; m < 3; m++) begin
      text = {
        text,
        $sformatf(
            "; %s by side: tile left %0d, tile right %0d, picture top %0d, picture bottom %0d",
            ModeNames[m],
            edge_mode_sides[m][0],
            edge_mode_sides[m][1],
            edge_mode_sides[m][2],
            edge_mode_sides[m][3]
        )
      };
    end
    text = {text, "; luma modes chosen"};
    foreach (mode_count[m]) begin
      if (mode_count[m] != 0) text = {text, $sformatf(" %0d:%0d", m, mode_count[m])};
    end
    return text;
  endfunction

endclass
