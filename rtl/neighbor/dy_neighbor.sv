// =============================================================================
// dy_neighbor.sv : neighbor buffers, availability, reference capture
// =============================================================================

module dy_neighbor
  import dy_pkg::*;
#(
    parameter dy_cfg_t Cfg = DyCfg10bit
) (
    input logic clk_i,
    input logic rst_ni,

    input dy_job_t      job_i,
    input dy_pic_geom_t geom_i,
    input logic         start_i,

    input dy_ctu_ctx_t [NumTiles-1:0] ctu_ctx_i,
    input logic        [NumTiles-1:0] ctu_start_i,

    input  logic                        open_valid_i,
    output logic                        open_ready_o,
    input  dy_nbr_open_t                open_i,
    output logic         [NumTiles-1:0] open_done_o,

    input  logic        ref_req_valid_i,
    input  dy_ref_req_t ref_req_i,
    output dy_ref_set_t ref_rsp_o,

    output logic [NumTiles-1:0][NumLevels-1:0][2:0] cand_num_o,

    // Pruner modes of the blocks at a luma open, two cycles later
    output logic          prune_valid_o,
    output dy_prune_rd_t  prune_rd_o,
    input  dy_prune_rsp_t prune_rsp_i,

    input  logic           commit_valid_i,
    output logic           commit_ready_o,
    input  dy_nbr_commit_t commit_i
);

  // ===========================================================================
  // Sizes
  // ===========================================================================

  // verilog_format: off
  localparam int unsigned LumaSpan     = CtuSize;
  localparam int unsigned LumaAbove    = CtuSize + RegionSize;
  localparam int unsigned LumaGroups   = CtuSize / 4;
  localparam int unsigned LumaDiags    = 2 * LumaGroups - 1;
  localparam int unsigned ChromaSpan   = CtuSize / 2;
  localparam int unsigned ChromaAbove  = ChromaSpan + RegionSize / 2;
  localparam int unsigned ChromaGroups = ChromaSpan / 4;
  localparam int unsigned ChromaDiags  = 2 * ChromaGroups - 1;

  // The picture line buffer holds words of four samples over eight banks, so
  // a 32-sample bottom row is written in one cycle without a write mask.
  localparam int unsigned LineRamBanks     = 8;
  localparam int unsigned LineRamDepth     = 256;
  localparam int unsigned LineRamWordSize  = 4;
  localparam int unsigned LineRamWidth     = LineRamWordSize * SampleWidth;
  localparam int unsigned LineRamAddrWidth = $clog2(LineRamDepth);
  localparam int unsigned LineRamRowCb     = 128;
  localparam int unsigned LineRamRowCr     = 192;
  localparam int unsigned LoadSamples      = LineRamBanks * LineRamWordSize;
  // verilog_format: on

  typedef enum logic [1:0] {
    StIdle,
    StLoad,
    StSwitch
  } state_e;

  typedef logic [LineRamAddrWidth-1:0] line_ram_addr_t;
  typedef logic [LineRamWidth-1:0] line_ram_word_t;

  // ===========================================================================
  // Declarations
  // ===========================================================================

  // Per-tile frame control
  logic                                                                alive_q;
  logic           [    NumTiles-1:0]                                   luma_pending_q;
  dy_ctu_coord_t  [    NumTiles-1:0]                                   luma_cx_q;
  dy_ctu_coord_t  [    NumTiles-1:0]                                   luma_cy_q;
  dy_ctu_coord_t  [    NumTiles-1:0]                                   chroma_cx_q;
  dy_ctu_coord_t  [    NumTiles-1:0]                                   chroma_cy_q;
  logic           [    NumTiles-1:0]                                   chroma_started_q;
  logic           [    NumTiles-1:0][            1:0]                  chroma_region_q;
  dy_ctu_coord_t  [    NumTiles-1:0][            1:0]                  queue_cx_q;
  dy_ctu_coord_t  [    NumTiles-1:0][            1:0]                  queue_cy_q;
  logic           [    NumTiles-1:0][            1:0]                  queue_count_q;

  // CTU change engine
  state_e                                                              state_q;
  dy_tile_t                                                            switch_tile_q;
  logic                                                                switch_chroma_q;
  logic           [             1:0]                                   load_step_q;
  logic                                                                read_valid_q;
  dy_plane_e                                                           read_plane_q;
  logic           [             1:0]                                   read_part_q;

  // Front end
  logic           [             1:0]                                   open_region;
  logic                                                                open_needs_switch;
  logic                                                                open_blocked;
  logic                                                                open_fire;
  logic                                                                switch_start;
  logic                                                                commit_fire;
  logic                                                                switch_fire;
  logic           [    NumTiles-1:0]                                   capture_busy;

  // Working buffers seen through the tile instances
  dy_sample_t     [    NumTiles-1:0][   LumaSpan-1:0]                  line_y;
  dy_sample_t     [    NumTiles-1:0][   LumaSpan-1:0]                  col_y;
  dy_sample_t     [    NumTiles-1:0][  LumaAbove-1:0]                  above_y;
  dy_sample_t     [    NumTiles-1:0][  LumaDiags-1:0]                  diag_y;
  dy_sample_t     [    NumTiles-1:0]                                   corner_y;
  dy_mode_t       [    NumTiles-1:0][ LumaGroups-1:0]                  mode_line;
  dy_mode_t       [    NumTiles-1:0][ LumaGroups-1:0]                  mode_col;
  dy_sample_t     [    NumTiles-1:0][            1:0][ ChromaSpan-1:0] line_c;
  dy_sample_t     [    NumTiles-1:0][            1:0][ ChromaSpan-1:0] col_c;
  dy_sample_t     [    NumTiles-1:0][            1:0][ChromaAbove-1:0] above_c;
  dy_sample_t     [    NumTiles-1:0][            1:0][ChromaDiags-1:0] diag_c;
  dy_sample_t     [    NumTiles-1:0][            1:0]                  corner_c;

  // Gather
  dy_sample_t     [    LumaSpan-1:0]                                   gather_left;
  dy_sample_t     [    LumaSpan-1:0]                                   gather_top;
  dy_sample_t     [             1:0]                                   gather_corner;
  logic           [  LumaGroups-1:0]                                   gather_avail_left;
  logic           [  LumaGroups-1:0]                                   gather_avail_top;
  logic                                                                gather_avail_corner;
  dy_mode_t                                                            gather_mode_a;
  dy_mode_t                                                            gather_mode_b;

  // Capture stage
  logic                                                                capture_valid_q;
  dy_tile_t                                                            capture_tile_q;
  dy_level_t                                                           capture_level_q;
  logic                                                                capture_chroma_q;
  dy_sample_t     [    LumaSpan-1:0]                                   capture_left_q;
  dy_sample_t     [    LumaSpan-1:0]                                   capture_top_q;
  dy_sample_t     [             1:0]                                   capture_corner_q;
  logic           [  LumaGroups-1:0]                                   capture_avail_left_q;
  logic           [  LumaGroups-1:0]                                   capture_avail_top_q;
  logic                                                                capture_avail_corner_q;
  dy_mode_t                                                            capture_mode_a_q;
  dy_mode_t                                                            capture_mode_b_q;

  // Substitution stage
  dy_sample_t     [   NumLevels-1:0][   LumaSpan-1:0]                  substituted_left;
  dy_sample_t     [   NumLevels-1:0][   LumaSpan-1:0]                  substituted_top;
  dy_sample_t     [   NumLevels-1:0]                                   substituted_corner;
  dy_sample_t     [             1:0][ ChromaSpan-1:0]                  chroma_substituted_left;
  dy_sample_t     [             1:0][ ChromaSpan-1:0]                  chroma_substituted_top;
  dy_sample_t     [             1:0]                                   chroma_substituted_corner;
  logic           [ChromaGroups-1:0]                                   chroma_span;
  dy_mode_t       [             2:0]                                   mpm;
  dy_cand_list_t  [   NumLevels-1:0]                                   level_cand;

  logic                                                                reference_valid_q;
  dy_tile_t                                                            reference_tile_q;
  dy_level_t                                                           reference_level_q;
  logic                                                                reference_chroma_q;
  dy_sample_t     [   NumLevels-1:0][   LumaSpan-1:0]                  reference_left_q;
  dy_sample_t     [   NumLevels-1:0][   LumaSpan-1:0]                  reference_top_q;
  dy_sample_t     [   NumLevels-1:0]                                   reference_corner_q;
  dy_mode_t       [             2:0]                                   reference_mpm_q;

  // Filter stage
  dy_sample_t     [   NumLevels-1:1][   LumaSpan-1:0]                  smoothed_left;
  dy_sample_t     [   NumLevels-1:1][   LumaSpan-1:0]                  smoothed_top;
  dy_sample_t     [   NumLevels-1:1]                                   smoothed_corner;
  logic           [    NumTiles-1:0][NumRefSlots-1:0]                  slot_we;
  dy_cand_list_t  [    NumTiles-1:0][  NumLevels-1:0]                  slot_cand_q;
  dy_ref_set_t    [    NumTiles-1:0][NumRefSlots-1:0]                  slot_set;
  logic           [    NumTiles-1:0]                                   done_q;
  dy_ref_set_t                                                         ref_q;

  // Picture line buffer
  logic           [LineRamBanks-1:0]                                   line_ram_we;
  line_ram_addr_t                                                      line_ram_waddr;
  line_ram_word_t [LineRamBanks-1:0]                                   line_ram_wdata;
  logic                                                                line_ram_re;
  line_ram_addr_t                                                      line_ram_raddr;
  line_ram_word_t [LineRamBanks-1:0]                                   line_ram_rdata;
  dy_sample_t     [ LoadSamples-1:0]                                   load_data;
  logic                                                                load_last;
  dy_plane_e                                                           load_plane;
  logic           [             1:0]                                   load_part;
  logic                                                                load_right;

  // ===========================================================================
  // Helpers
  // ===========================================================================

  function automatic int unsigned groups_of(dy_level_t level);
    return 1 << level;
  endfunction

  // Most probable modes from the left and above modes
  function automatic logic [2:0][5:0] make_mpm(dy_mode_t mode_a, dy_mode_t mode_b);
    dy_mode_t [2:0] most_probable;
    if (mode_a == mode_b) begin
      if (mode_a < 2) begin
        most_probable = {ModeVer, ModeDc, ModePlanar};
      end else begin
        most_probable[0] = mode_a;
        most_probable[1] = 6'd2 + {1'b0, 5'(mode_a + 6'd29)};
        most_probable[2] = 6'd2 + {1'b0, 5'(mode_a - 6'd1)};
      end
    end else begin
      most_probable[0] = mode_a;
      most_probable[1] = mode_b;
      if (mode_a != ModePlanar && mode_b != ModePlanar) begin
        most_probable[2] = ModePlanar;
      end else if (mode_a != ModeDc && mode_b != ModeDc) begin
        most_probable[2] = ModeDc;
      end else begin
        most_probable[2] = ModeVer;
      end
    end
    return most_probable;
  endfunction

  // ===========================================================================
  // Front end
  // ===========================================================================

  // A commit and an open of one tile in the same cycle take the commit
  // first, so the capture sees the committed block.
  assign open_region = {open_i.y4[2], open_i.x4[2]};
  assign open_needs_switch = open_i.chroma
                           ? (!chroma_started_q[open_i.tile]
                              || (open_region < chroma_region_q[open_i.tile]))
                           : luma_pending_q[open_i.tile];
  assign open_blocked = commit_valid_i && (commit_i.tile == open_i.tile);

  assign open_ready_o = alive_q && (state_q == StIdle) && !open_needs_switch && !open_blocked;
  assign open_fire = open_valid_i && open_ready_o;
  assign switch_start = alive_q && (state_q == StIdle) && open_valid_i && open_needs_switch
                      && !open_blocked;
  assign commit_ready_o = alive_q && !((state_q != StIdle) && (commit_i.tile == switch_tile_q));
  assign commit_fire = commit_valid_i && commit_ready_o;
  assign switch_fire = (state_q == StSwitch);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alive_q <= 1'b0;
    end else begin
      alive_q <= 1'b1;
    end
  end

  // ===========================================================================
  // CTU frames per tile
  // ===========================================================================

  // Luma changes CTU at the first luma open after ctu_start, chroma at the
  // first chroma open whose region index drops. Chroma of the last region of
  // a CTU runs while luma of the next CTU goes on, so chroma keeps its own
  // CTU position, queued at the luma change.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      luma_pending_q   <= '0;
      luma_cx_q        <= '0;
      luma_cy_q        <= '0;
      chroma_cx_q      <= '0;
      chroma_cy_q      <= '0;
      chroma_started_q <= '0;
      chroma_region_q  <= '0;
      queue_cx_q       <= '0;
      queue_cy_q       <= '0;
      queue_count_q    <= '0;
    end else if (start_i) begin
      luma_pending_q   <= '1;
      chroma_started_q <= '0;
      chroma_region_q  <= '0;
      queue_count_q    <= '0;
    end else begin
      for (int t = 0; t < NumTiles; t++) begin
        if (ctu_start_i[t]) begin
          luma_pending_q[t] <= 1'b1;
        end
      end

      if (switch_start && !open_i.chroma) begin
        luma_cx_q[open_i.tile]                                 <= ctu_ctx_i[open_i.tile].ctu_x;
        luma_cy_q[open_i.tile]                                 <= ctu_ctx_i[open_i.tile].ctu_y;
        queue_cx_q[open_i.tile][queue_count_q[open_i.tile][0]] <= ctu_ctx_i[open_i.tile].ctu_x;
        queue_cy_q[open_i.tile][queue_count_q[open_i.tile][0]] <= ctu_ctx_i[open_i.tile].ctu_y;
        queue_count_q[open_i.tile]                             <= queue_count_q[open_i.tile] + 2'd1;
      end

      if (switch_start && open_i.chroma) begin
        chroma_cx_q[open_i.tile]   <= queue_cx_q[open_i.tile][0];
        chroma_cy_q[open_i.tile]   <= queue_cy_q[open_i.tile][0];
        queue_cx_q[open_i.tile][0] <= queue_cx_q[open_i.tile][1];
        queue_cy_q[open_i.tile][0] <= queue_cy_q[open_i.tile][1];
        queue_count_q[open_i.tile] <= queue_count_q[open_i.tile] - 2'd1;
      end

      if (switch_fire && !switch_chroma_q) begin
        luma_pending_q[switch_tile_q] <= ctu_start_i[switch_tile_q];
      end
      if (switch_fire && switch_chroma_q) begin
        chroma_started_q[switch_tile_q] <= 1'b1;
        chroma_region_q[switch_tile_q]  <= 2'd0;
      end

      if (open_fire && open_i.chroma) begin
        chroma_region_q[open_i.tile] <= open_region;
      end
    end
  end

  // ===========================================================================
  // Above-row load at a CTU change
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q         <= StIdle;
      switch_tile_q   <= '0;
      switch_chroma_q <= 1'b0;
      load_step_q     <= '0;
      read_valid_q    <= 1'b0;
      read_plane_q    <= PlaneY;
      read_part_q     <= '0;
    end else begin
      read_valid_q <= line_ram_re;
      read_plane_q <= load_plane;
      read_part_q  <= load_part;
      case (state_q)
        StIdle: begin
          if (switch_start) begin
            state_q         <= StLoad;
            switch_tile_q   <= open_i.tile;
            switch_chroma_q <= open_i.chroma;
            load_step_q     <= '0;
          end
        end
        StLoad: begin
          load_step_q <= load_step_q + 2'd1;
          if (load_last) begin
            state_q <= StSwitch;
          end
        end
        default: begin
          state_q <= StIdle;
        end
      endcase
    end
  end

  // Luma reads three bank rows, chroma two per plane. The above-right part
  // is read only when the next CTU column lies in the tile.
  always_comb begin
    dy_ctu_coord_t ctu_x;
    logic [6:0]    tile_end;
    ctu_x    = switch_chroma_q ? chroma_cx_q[switch_tile_q] : luma_cx_q[switch_tile_q];
    tile_end = 7'(geom_i.tile[switch_tile_q].first_col) + geom_i.tile[switch_tile_q].num_cols;
    if (switch_chroma_q) begin
      load_plane = load_step_q[1] ? PlaneCr : PlaneCb;
      load_part = {1'b0, load_step_q[0]};
      load_last = (load_step_q == 2'd3);
      load_right = load_step_q[0];
      line_ram_raddr = line_ram_addr_t'(load_step_q[1] ? LineRamRowCr : LineRamRowCb)
                     + line_ram_addr_t'(ctu_x) + line_ram_addr_t'(load_step_q[0]);
    end else begin
      load_plane     = PlaneY;
      load_part      = load_step_q;
      load_last      = (load_step_q == 2'd2);
      load_right     = (load_step_q == 2'd2);
      line_ram_raddr = line_ram_addr_t'({ctu_x, 1'b0}) + line_ram_addr_t'(load_step_q);
    end
    line_ram_re = (state_q == StLoad) && (!load_right || ((7'(ctu_x) + 7'd1) < tile_end));
  end

  for (genvar b = 0; b < LineRamBanks; b++) begin : g_load_data
    for (genvar i = 0; i < LineRamWordSize; i++) begin : g_sample
      assign load_data[LineRamWordSize*b+i] = line_ram_rdata[b][SampleWidth*i+:SampleWidth];
    end
  end

  // ===========================================================================
  // Picture line buffer writes
  // ===========================================================================

  // Every block that reaches the CTU's bottom row writes its bottom row here.
  // A parent that wins later writes again over its children.
  always_comb begin
    int unsigned   groups;
    logic          luma;
    logic          at_bottom;
    dy_ctu_coord_t ctu_x;
    groups = groups_of(commit_i.level);
    luma = (commit_i.plane == PlaneY);
    at_bottom = luma ? (32'(commit_i.y4) + groups == LumaGroups)
                     : (32'(commit_i.y4) + groups == ChromaGroups);
    ctu_x = luma ? luma_cx_q[commit_i.tile] : chroma_cx_q[commit_i.tile];
    case (commit_i.plane)
      PlaneCb: line_ram_waddr = line_ram_addr_t'(LineRamRowCb) + line_ram_addr_t'(ctu_x);
      PlaneCr: line_ram_waddr = line_ram_addr_t'(LineRamRowCr) + line_ram_addr_t'(ctu_x);
      default: line_ram_waddr = line_ram_addr_t'({ctu_x, commit_i.x4[3]});
    endcase
    for (int b = 0; b < LineRamBanks; b++) begin
      line_ram_we[b] = commit_fire && at_bottom
                    && ((b >> commit_i.level) == (int'(commit_i.x4[2:0]) >> commit_i.level));
      for (int i = 0; i < LineRamWordSize; i++) begin
        line_ram_wdata[b][SampleWidth*i+:SampleWidth] =
            commit_i.bottom[LineRamWordSize*(b & (int'(groups) - 1))+i];
      end
    end
  end

  for (genvar b = 0; b < LineRamBanks; b++) begin : g_line_ram
    dy_ram_1r1w #(
        .Depth(LineRamDepth),
        .Width(LineRamWidth)
    ) u_bank (
        .clk_i  (clk_i),
        .we_i   (line_ram_we[b]),
        .waddr_i(line_ram_waddr),
        .wdata_i(line_ram_wdata[b]),
        .re_i   (line_ram_re),
        .raddr_i(line_ram_raddr),
        .rdata_o(line_ram_rdata[b])
    );
  end

  // ===========================================================================
  // Working buffers
  // ===========================================================================

  for (genvar t = 0; t < NumTiles; t++) begin : g_tile
    dy_nbr_tile #(
        .LoadSamples(LoadSamples)
    ) u_tile (
        .clk_i          (clk_i),
        .commit_we_i    (commit_fire && (commit_i.tile == dy_tile_t'(t))),
        .commit_i       (commit_i),
        .load_we_i      (read_valid_q && (switch_tile_q == dy_tile_t'(t))),
        .load_plane_i   (read_plane_q),
        .load_part_i    (read_part_q),
        .load_data_i    (load_data),
        .switch_luma_i  (switch_fire && !switch_chroma_q && (switch_tile_q == dy_tile_t'(t))),
        .switch_chroma_i(switch_fire && switch_chroma_q && (switch_tile_q == dy_tile_t'(t))),
        .line_y_o       (line_y[t]),
        .col_y_o        (col_y[t]),
        .above_y_o      (above_y[t]),
        .diag_y_o       (diag_y[t]),
        .corner_y_o     (corner_y[t]),
        .mode_line_o    (mode_line[t]),
        .mode_col_o     (mode_col[t]),
        .line_c_o       (line_c[t]),
        .col_c_o        (col_c[t]),
        .above_c_o      (above_c[t]),
        .diag_c_o       (diag_c[t]),
        .corner_c_o     (corner_c[t])
    );
  end

  // ===========================================================================
  // Gather at open
  // ===========================================================================

  dy_nbr_gather u_gather (
      .open_i        (open_i),
      .width_i       (job_i.width),
      .height_i      (job_i.height),
      .ctu_x_i       (open_i.chroma ? chroma_cx_q[open_i.tile] : luma_cx_q[open_i.tile]),
      .ctu_y_i       (open_i.chroma ? chroma_cy_q[open_i.tile] : luma_cy_q[open_i.tile]),
      .tile_first_i  (geom_i.tile[open_i.tile].first_col),
      .tile_end_i    (7'(geom_i.tile[open_i.tile].first_col) + geom_i.tile[open_i.tile].num_cols),
      .line_y_i      (line_y[open_i.tile]),
      .col_y_i       (col_y[open_i.tile]),
      .above_y_i     (above_y[open_i.tile]),
      .diag_y_i      (diag_y[open_i.tile]),
      .corner_y_i    (corner_y[open_i.tile]),
      .mode_line_i   (mode_line[open_i.tile]),
      .mode_col_i    (mode_col[open_i.tile]),
      .line_c_i      (line_c[open_i.tile]),
      .col_c_i       (col_c[open_i.tile]),
      .above_c_i     (above_c[open_i.tile]),
      .diag_c_i      (diag_c[open_i.tile]),
      .corner_c_i    (corner_c[open_i.tile]),
      .left_o        (gather_left),
      .top_o         (gather_top),
      .corner_o      (gather_corner),
      .avail_left_o  (gather_avail_left),
      .avail_top_o   (gather_avail_top),
      .avail_corner_o(gather_avail_corner),
      .mode_a_o      (gather_mode_a),
      .mode_b_o      (gather_mode_b)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      capture_valid_q <= 1'b0;
    end else begin
      capture_valid_q <= open_fire;
    end
  end

  always_ff @(posedge clk_i) begin
    if (open_fire) begin
      capture_tile_q         <= open_i.tile;
      capture_level_q        <= open_i.level;
      capture_chroma_q       <= open_i.chroma;
      capture_left_q         <= gather_left;
      capture_top_q          <= gather_top;
      capture_corner_q       <= gather_corner;
      capture_avail_left_q   <= gather_avail_left;
      capture_avail_top_q    <= gather_avail_top;
      capture_avail_corner_q <= gather_avail_corner;
      capture_mode_a_q       <= gather_mode_a;
      capture_mode_b_q       <= gather_mode_b;
    end
  end

  // ===========================================================================
  // Substitution
  // ===========================================================================

  for (genvar l = 0; l < NumLevels; l++) begin : g_subst
    localparam int unsigned Groups = 2 << l;
    localparam int unsigned Span = 4 * Groups;

    dy_sample_t [Span-1:0] left;
    dy_sample_t [Span-1:0] top;

    dy_nbr_subst #(
        .Cfg      (Cfg),
        .MaxGroups(Groups)
    ) u_subst (
        .span_i        ('1),
        .avail_left_i  (capture_avail_left_q[Groups-1:0]),
        .avail_top_i   (capture_avail_top_q[Groups-1:0]),
        .avail_corner_i(capture_avail_corner_q),
        .left_i        (capture_left_q[Span-1:0]),
        .corner_i      (capture_corner_q[0]),
        .top_i         (capture_top_q[Span-1:0]),
        .left_o        (left),
        .corner_o      (substituted_corner[l]),
        .top_o         (top)
    );

    assign substituted_left[l] = (LumaSpan * SampleWidth)'(left);
    assign substituted_top[l]  = (LumaSpan * SampleWidth)'(top);
  end

  assign chroma_span = ChromaGroups'((1 << (2 << capture_level_q)) - 1);

  for (genvar p = 0; p < 2; p++) begin : g_subst_c
    dy_nbr_subst #(
        .Cfg      (Cfg),
        .MaxGroups(ChromaGroups)
    ) u_subst (
        .span_i        (chroma_span),
        .avail_left_i  (capture_avail_left_q[ChromaGroups-1:0]),
        .avail_top_i   (capture_avail_top_q[ChromaGroups-1:0]),
        .avail_corner_i(capture_avail_corner_q),
        .left_i        (capture_left_q[ChromaSpan*p+:ChromaSpan]),
        .corner_i      (capture_corner_q[p]),
        .top_i         (capture_top_q[ChromaSpan*p+:ChromaSpan]),
        .left_o        (chroma_substituted_left[p]),
        .corner_o      (chroma_substituted_corner[p]),
        .top_o         (chroma_substituted_top[p])
    );
  end

  assign mpm = make_mpm(capture_mode_a_q, capture_mode_b_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reference_valid_q <= 1'b0;
    end else begin
      reference_valid_q <= capture_valid_q;
    end
  end

  // Chroma reuses the level 2 and 3 registers for Cb and Cr
  always_ff @(posedge clk_i) begin
    if (capture_valid_q) begin
      reference_tile_q   <= capture_tile_q;
      reference_level_q  <= capture_level_q;
      reference_chroma_q <= capture_chroma_q;
      reference_mpm_q    <= mpm;
      reference_left_q   <= substituted_left;
      reference_top_q    <= substituted_top;
      reference_corner_q <= substituted_corner;
      if (capture_chroma_q) begin
        reference_left_q[Level16]   <= (LumaSpan * SampleWidth)'(chroma_substituted_left[0]);
        reference_top_q[Level16]    <= (LumaSpan * SampleWidth)'(chroma_substituted_top[0]);
        reference_corner_q[Level16] <= chroma_substituted_corner[0];
        reference_left_q[Level32]   <= (LumaSpan * SampleWidth)'(chroma_substituted_left[1]);
        reference_top_q[Level32]    <= (LumaSpan * SampleWidth)'(chroma_substituted_top[1]);
        reference_corner_q[Level32] <= chroma_substituted_corner[1];
      end
    end
  end

  // ===========================================================================
  // Filters and slot writes
  // ===========================================================================

  for (genvar l = 1; l < NumLevels; l++) begin : g_filter
    localparam int unsigned Span = 8 << l;

    dy_sample_t [Span-1:0] left;
    dy_sample_t [Span-1:0] top;

    dy_nbr_filter #(
        .Cfg   (Cfg),
        .Span  (Span),
        .Strong(l == NumLevels - 1)
    ) u_filter (
        .left_i  (reference_left_q[l][Span-1:0]),
        .corner_i(reference_corner_q[l]),
        .top_i   (reference_top_q[l][Span-1:0]),
        .left_o  (left),
        .corner_o(smoothed_corner[l]),
        .top_o   (top)
    );

    assign smoothed_left[l] = (LumaSpan * SampleWidth)'(left);
    assign smoothed_top[l]  = (LumaSpan * SampleWidth)'(top);
  end

  // ===========================================================================
  // Candidate lists
  // ===========================================================================

  // The pruner answers in the reference stage. A 4x4 PU takes the modes of
  // its 8x8 block.
  assign prune_valid_o   = open_fire && !open_i.chroma;
  assign prune_rd_o.tile = open_i.tile;
  assign prune_rd_o.x4   = open_i.x4;
  assign prune_rd_o.y4   = open_i.y4;

  for (genvar l = 0; l < NumLevels; l++) begin : g_cand
    dy_nbr_cand u_cand (
        .mpm_i  (reference_mpm_q),
        .prune_i(prune_rsp_i.blk[(l==0)?0 : l-1]),
        .cand_o (level_cand[l])
    );
  end

  always_comb begin
    slot_we = '0;
    if (reference_valid_q) begin
      for (int s = 0; s < NumLevels; s++) begin
        slot_we[reference_tile_q][s] = !reference_chroma_q && (dy_level_t'(s) <= reference_level_q);
      end
      slot_we[reference_tile_q][SlotCb] = reference_chroma_q;
      slot_we[reference_tile_q][SlotCr] = reference_chroma_q;
    end
  end

  for (genvar t = 0; t < NumTiles; t++) begin : g_slots
    for (genvar l = 0; l < NumLevels; l++) begin : g_luma
      localparam int unsigned Span = 8 << l;

      dy_ref_line_t raw;
      dy_ref_line_t filtered;

      dy_nbr_slot #(
          .Span(Span)
      ) u_raw (
          .clk_i   (clk_i),
          .we_i    (slot_we[t][l]),
          .left_i  (reference_left_q[l][Span-1:0]),
          .corner_i(reference_corner_q[l]),
          .top_i   (reference_top_q[l][Span-1:0]),
          .line_o  (raw)
      );

      if (l == 0) begin : g_unfiltered
        assign filtered = raw;
      end else begin : g_filtered
        dy_nbr_slot #(
            .Span(Span)
        ) u_filtered (
            .clk_i   (clk_i),
            .we_i    (slot_we[t][l]),
            .left_i  (smoothed_left[l][Span-1:0]),
            .corner_i(smoothed_corner[l]),
            .top_i   (smoothed_top[l][Span-1:0]),
            .line_o  (filtered)
        );
      end

      always_ff @(posedge clk_i) begin
        if (slot_we[t][l]) begin
          slot_cand_q[t][l] <= level_cand[l];
        end
      end

      assign slot_set[t][l].raw      = raw;
      assign slot_set[t][l].filtered = filtered;
      assign slot_set[t][l].cand     = slot_cand_q[t][l];
      assign cand_num_o[t][l]        = slot_cand_q[t][l].num;
    end

    for (genvar p = 0; p < 2; p++) begin : g_chroma
      dy_ref_line_t raw;

      dy_nbr_slot #(
          .Span(ChromaSpan)
      ) u_raw (
          .clk_i   (clk_i),
          .we_i    (slot_we[t][SlotCb+p]),
          .left_i  (reference_left_q[Level16+p][ChromaSpan-1:0]),
          .corner_i(reference_corner_q[Level16+p]),
          .top_i   (reference_top_q[Level16+p][ChromaSpan-1:0]),
          .line_o  (raw)
      );

      assign slot_set[t][SlotCb+p].raw      = raw;
      assign slot_set[t][SlotCb+p].filtered = raw;
      assign slot_set[t][SlotCb+p].cand     = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q <= '0;
    end else begin
      for (int t = 0; t < NumTiles; t++) begin
        done_q[t] <= reference_valid_q && (reference_tile_q == dy_tile_t'(t));
      end
    end
  end

  assign open_done_o = done_q;

  for (genvar t = 0; t < NumTiles; t++) begin : g_busy
    assign capture_busy[t] = (capture_valid_q && (capture_tile_q == dy_tile_t'(t)))
                          || (reference_valid_q && (reference_tile_q == dy_tile_t'(t)));
  end

  // ===========================================================================
  // Reference read port
  // ===========================================================================

  always_ff @(posedge clk_i) begin
    if (ref_req_valid_i) begin
      ref_q <= slot_set[ref_req_i.tile][ref_req_i.slot];
    end
  end

  assign ref_rsp_o = ref_q;

  // ===========================================================================
  // Unused inputs
  // ===========================================================================

  logic unused_inputs;
  assign unused_inputs = ^{job_i, geom_i.pic_ctu_cols, geom_i.pic_ctu_rows, geom_i.num_tiles,
                           ctu_ctx_i};

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // verilog_format: off
  logic open_aligned;
  logic commit_aligned;

  assign open_aligned   = ((open_i.x4 | open_i.y4)
                        & dy_pos_t'(groups_of(open_i.level) - 1)) == '0;
  assign commit_aligned = ((commit_i.x4 | commit_i.y4)
                        & dy_pos_t'(groups_of(commit_i.level) - 1)) == '0;

  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  // Handshakes
  a_open_stable   : assert property (open_valid_i && !open_ready_o
                                     |=> open_valid_i && $stable(open_i));
  a_commit_stable : assert property (commit_valid_i && !commit_ready_o
                                     |=> commit_valid_i && $stable(commit_i));
  a_ref_slot      : assert property (ref_req_valid_i |-> ref_req_i.slot < 3'(NumRefSlots));

  // One capture per tile at a time
  a_open_one_per_tile : assert property (open_valid_i |-> !capture_busy[open_i.tile]);

  // Opens and commits stay inside the CTU and aligned to their size
  a_open_luma   : assert property (open_valid_i && !open_i.chroma |-> open_aligned);
  a_open_chroma : assert property (open_valid_i && open_i.chroma
                                   |-> open_aligned && (open_i.level <= Level16)
                                       && (open_i.x4 < 4'(ChromaGroups))
                                       && (open_i.y4 < 4'(ChromaGroups)));
  a_commit_luma   : assert property (commit_valid_i && (commit_i.plane == PlaneY)
                                     |-> commit_aligned);
  a_commit_chroma : assert property (commit_valid_i && (commit_i.plane != PlaneY)
                                     |-> commit_aligned && (commit_i.level <= Level16)
                                         && (commit_i.x4 < 4'(ChromaGroups))
                                         && (commit_i.y4 < 4'(ChromaGroups)));

  // The substitution relies on availability being a prefix on each side
  a_left_prefix : assert property (capture_valid_q
                                   |-> (capture_avail_left_q
                                        & (capture_avail_left_q + 1'b1)) == '0);
  a_top_prefix  : assert property (capture_valid_q
                                   |-> (capture_avail_top_q
                                        & (capture_avail_top_q + 1'b1)) == '0);

  // Chroma CTU queue
  a_queue_push : assert property (switch_start && !open_i.chroma
                                  |-> queue_count_q[open_i.tile] < 2'd2);
  a_queue_pop  : assert property (switch_start && open_i.chroma
                                  |-> queue_count_q[open_i.tile] != 2'd0);

  // Nothing of the switching tile slips in during a CTU change
  a_switch_quiet : assert property (state_q != StIdle
                                    |-> !open_fire
                                        && !(commit_fire && (commit_i.tile == switch_tile_q)));
  a_load_length  : assert property (state_q == StLoad && !switch_chroma_q |-> load_step_q <= 2'd2);
  // verilog_format: on
`endif

endmodule
