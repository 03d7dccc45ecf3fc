// =============================================================================
// dy_nbr_line.sv : CTU frames, above-row load, picture line buffer
// =============================================================================

module dy_nbr_line
  import dy_pkg::*;
#(
    localparam int unsigned LoadSamples = 32
) (
    input logic clk_i,
    input logic rst_ni,

    input dy_pic_geom_t                geom_i,
    input logic                        start_i,
    input dy_ctu_ctx_t  [NumTiles-1:0] ctu_ctx_i,
    input logic         [NumTiles-1:0] ctu_start_i,

    // Open at the front end and the CTU change it starts
    input dy_nbr_open_t open_i,
    input logic         open_fire_i,
    input logic         switch_start_i,

    input logic           commit_fire_i,
    input dy_nbr_commit_t commit_i,

    // CTU change in progress
    output logic     idle_o,
    output dy_tile_t switch_tile_o,
    output logic     switch_chroma_o,
    output logic     switch_fire_o,

    // Above row for the working buffers
    output logic                         load_valid_o,
    output dy_plane_e                    load_plane_o,
    output logic       [            1:0] load_part_o,
    output dy_sample_t [LoadSamples-1:0] load_data_o,

    // CTU frame of each tile
    output logic          [NumTiles-1:0]      luma_pending_o,
    output logic          [NumTiles-1:0]      chroma_started_o,
    output logic          [NumTiles-1:0][1:0] chroma_region_o,
    output dy_ctu_coord_t [NumTiles-1:0]      luma_cx_o,
    output dy_ctu_coord_t [NumTiles-1:0]      luma_cy_o,
    output dy_ctu_coord_t [NumTiles-1:0]      chroma_cx_o,
    output dy_ctu_coord_t [NumTiles-1:0]      chroma_cy_o
);

  // ===========================================================================
  // Sizes
  // ===========================================================================

  // verilog_format: off
  localparam int unsigned LumaGroups   = CtuSize / 4;
  localparam int unsigned ChromaGroups = CtuSize / 8;

  // The picture line buffer holds words of four samples over eight banks, so
  // a 32-sample bottom row is written in one cycle without a write mask.
  localparam int unsigned LineRamBanks     = 8;
  localparam int unsigned LineRamDepth     = 256;
  localparam int unsigned LineRamWordSize  = 4;
  localparam int unsigned LineRamWidth     = LineRamWordSize * SampleWidth;
  localparam int unsigned LineRamAddrWidth = $clog2(LineRamDepth);
  localparam int unsigned LineRamRowCb     = 128;
  localparam int unsigned LineRamRowCr     = 192;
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

  logic           [    NumTiles-1:0]      luma_pending_q;
  dy_ctu_coord_t  [    NumTiles-1:0]      luma_cx_q;
  dy_ctu_coord_t  [    NumTiles-1:0]      luma_cy_q;
  dy_ctu_coord_t  [    NumTiles-1:0]      chroma_cx_q;
  dy_ctu_coord_t  [    NumTiles-1:0]      chroma_cy_q;
  logic           [    NumTiles-1:0]      chroma_started_q;
  logic           [    NumTiles-1:0][1:0] chroma_region_q;
  dy_ctu_coord_t  [    NumTiles-1:0][1:0] queue_cx_q;
  dy_ctu_coord_t  [    NumTiles-1:0][1:0] queue_cy_q;
  logic           [    NumTiles-1:0][1:0] queue_count_q;
  logic           [             1:0]      open_region;
  logic                                   switch_fire;

  state_e                                 state_q;
  dy_tile_t                               switch_tile_q;
  logic                                   switch_chroma_q;
  logic           [             1:0]      load_step_q;
  logic                                   read_valid_q;
  dy_plane_e                              read_plane_q;
  logic           [             1:0]      read_part_q;

  logic           [LineRamBanks-1:0]      line_ram_we;
  line_ram_addr_t                         line_ram_waddr;
  line_ram_word_t [LineRamBanks-1:0]      line_ram_wdata;
  logic                                   line_ram_re;
  line_ram_addr_t                         line_ram_raddr;
  line_ram_word_t [LineRamBanks-1:0]      line_ram_rdata;
  logic                                   load_last;
  dy_plane_e                              load_plane;
  logic           [             1:0]      load_part;
  logic                                   load_right;

  function automatic int unsigned groups_of(dy_level_t level);
    return 1 << level;
  endfunction

  assign open_region = {open_i.y4[2], open_i.x4[2]};
  assign switch_fire = (state_q == StSwitch);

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

      if (switch_start_i && !open_i.chroma) begin
        luma_cx_q[open_i.tile]                                 <= ctu_ctx_i[open_i.tile].ctu_x;
        luma_cy_q[open_i.tile]                                 <= ctu_ctx_i[open_i.tile].ctu_y;
        queue_cx_q[open_i.tile][queue_count_q[open_i.tile][0]] <= ctu_ctx_i[open_i.tile].ctu_x;
        queue_cy_q[open_i.tile][queue_count_q[open_i.tile][0]] <= ctu_ctx_i[open_i.tile].ctu_y;
        queue_count_q[open_i.tile]                             <= queue_count_q[open_i.tile] + 2'd1;
      end

      if (switch_start_i && open_i.chroma) begin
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

      if (open_fire_i && open_i.chroma) begin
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
          if (switch_start_i) begin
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
      assign load_data_o[LineRamWordSize*b+i] = line_ram_rdata[b][SampleWidth*i+:SampleWidth];
    end
  end

  // ===========================================================================
  // Picture line buffer writes
  // ===========================================================================

  // Every block that reaches the CTU's bottom row writes its bottom row here.
  // A parent that wins later writes again over its children.
  always_comb begin
    int unsigned         groups;
    logic          [2:0] size_mask;
    logic                luma;
    logic                at_bottom;
    dy_ctu_coord_t       ctu_x;
    groups = groups_of(commit_i.level);
    size_mask = 3'(groups - 1);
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
      line_ram_we[b] = commit_fire_i && at_bottom
                    && (((3'(b) ^ commit_i.x4[2:0]) & ~size_mask) == '0);
      for (int i = 0; i < LineRamWordSize; i++) begin
        line_ram_wdata[b][SampleWidth*i+:SampleWidth] = commit_i.bottom[{3'(b)&size_mask, 2'(i)}];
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
  // Outputs
  // ===========================================================================

  assign idle_o           = (state_q == StIdle);
  assign switch_tile_o    = switch_tile_q;
  assign switch_chroma_o  = switch_chroma_q;
  assign switch_fire_o    = switch_fire;
  assign load_valid_o     = read_valid_q;
  assign load_plane_o     = read_plane_q;
  assign load_part_o      = read_part_q;
  assign luma_pending_o   = luma_pending_q;
  assign chroma_started_o = chroma_started_q;
  assign chroma_region_o  = chroma_region_q;
  assign luma_cx_o        = luma_cx_q;
  assign luma_cy_o        = luma_cy_q;
  assign chroma_cx_o      = chroma_cx_q;
  assign chroma_cy_o      = chroma_cy_q;

  logic unused_fields;
  assign unused_fields = ^{geom_i.pic_ctu_cols, geom_i.pic_ctu_rows, geom_i.num_tiles, open_i.level,
                           commit_i.mode, commit_i.right};

`ifndef SYNTHESIS
  // ===========================================================================
  // Assertions
  // ===========================================================================

  // verilog_format: off
  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  // Chroma CTU queue
  a_queue_push : assert property (switch_start_i && !open_i.chroma
                                  |-> queue_count_q[open_i.tile] < 2'd2);
  a_queue_pop  : assert property (switch_start_i && open_i.chroma
                                  |-> queue_count_q[open_i.tile] != 2'd0);

  // Nothing of the switching tile slips in during a CTU change
  a_switch_quiet : assert property (state_q != StIdle
                                    |-> !open_fire_i
                                        && !(commit_fire_i && (commit_i.tile == switch_tile_q)));
  a_load_length  : assert property (state_q == StLoad && !switch_chroma_q |-> load_step_q <= 2'd2);
  // verilog_format: on
`endif

endmodule
