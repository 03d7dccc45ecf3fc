// =============================================================================
// dy_qt_store.sv : held candidate sets, final regions and copy queue
// =============================================================================

module dy_qt_store
  import dy_pkg::*;
#(
    parameter  dy_cfg_t     Cfg        = DyCfg10bit,
    parameter  int unsigned CopyDepth  = 8,
    localparam int unsigned CountWidth = 8
) (
    input logic clk_i,
    input logic rst_ni,

    // RDO beats of each lane, already matched to a live job of this tile
    input logic         [RdoLanes-1:0]      data_we_i,
    input logic         [RdoLanes-1:0][4:0] data_set_i,
    // Tags of the beat are matched by the tile, only shape and data are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input dy_rdo_data_t [RdoLanes-1:0]      data_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Edges of one held set
    input  logic       [           4:0] edge_set_i,
    output dy_sample_t [RegionSize-1:0] edge_bottom_o,
    output dy_sample_t [RegionSize-1:0] edge_right_o,

    // Copy requests, in resolution order
    input  logic                            copy_valid_i,
    output logic                            copy_ready_o,
    input  logic      [4:0]                 copy_set_i,
    input  dy_plane_e                       copy_plane_i,
    input  dy_level_t                       copy_level_i,
    input  logic      [2:0]                 copy_x4_i,
    input  logic      [2:0]                 copy_y4_i,
    input  logic                            copy_buffer_i,
    output logic                            retire_o,
    output logic      [4:0]                 retire_set_o,
    output logic      [1:0][CountWidth-1:0] copy_count_o,

    // Packer reads
    input  logic              rd_valid_i,
    // The tile field was decoded by the caller, the level is implied by the address
    /* verilator lint_off UNUSEDSIGNAL */
    input  dy_region_rd_t     rd_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output dy_region_rd_rsp_t rd_rsp_o
);

  // ===========================================================================
  // Layout
  // ===========================================================================

  // Held set ids: luma {0, level, cand, bank}, chroma {1, 00, cand, plane Cr}.
  // Luma keeps one set per RDO candidate and bank (one bank at 32x32), and
  // chroma always tries two candidates.
  localparam int unsigned NumCand = Cfg.NumRdoCand;
  localparam int unsigned NumBanks = 4;
  localparam int unsigned QuadWidth = 4 * SampleWidth;
  localparam int unsigned CoefWords = LaneSamples * CoefWidth;

  // The held sets are split into three groups of RAMs, because both RDO lanes
  // write in the same cycle. The small lane writes luma 4x4 and 8x8 sets, the
  // large lane luma 16x16 and 32x32 sets, and the chroma sets take one lane at
  // a time, because a tile decides chroma one CU at a time.
  localparam int unsigned NumGroups = 3;
  localparam int unsigned GroupSmall = 0;
  localparam int unsigned GroupLarge = 1;
  localparam int unsigned GroupChroma = 2;
  localparam int unsigned Luma16Base = 64 * NumCand;
  localparam int unsigned Luma4Base = 8 * NumCand;
  localparam int unsigned LargeDepth = Luma16Base + 32 * NumCand;
  localparam int unsigned SmallDepth = Luma4Base + 2 * NumCand;
  localparam int unsigned ChromaDepth = 64;
  localparam int unsigned HeldDepth = LargeDepth;
  localparam int unsigned FinalDepth = 192;
  localparam int unsigned BufferWords = 96;
  localparam int unsigned CbBase = 64;
  localparam int unsigned CrBase = 80;
  localparam int unsigned HeldAw = $clog2(HeldDepth);
  localparam int unsigned FinalAw = $clog2(FinalDepth);
  localparam int unsigned NumSets = 20;

  typedef logic [HeldAw-1:0] held_addr_t;
  typedef logic [FinalAw-1:0] final_addr_t;
  typedef logic [QuadWidth-1:0] quad_t;

  function automatic int unsigned group_depth(int unsigned group);
    int unsigned depth;
    case (group)
      GroupSmall: depth = SmallDepth;
      GroupLarge: depth = LargeDepth;
      default:    depth = ChromaDepth;
    endcase
    return depth;
  endfunction

  // Only the plane bit and the upper level bit choose the group
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [1:0] group_of(logic [4:0] set);
    logic [1:0] group;
    if (set[4]) begin
      group = 2'(GroupChroma);
    end else begin
      group = set[3] ? 2'(GroupLarge) : 2'(GroupSmall);
    end
    return group;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // First word of a set inside its group
  function automatic held_addr_t set_base(logic [4:0] set);
    logic       [1:0] pair;
    held_addr_t       base;
    pair = set[1:0];
    if (set[4]) begin
      base = held_addr_t'(16 * int'(pair));
    end else begin
      case (set[3:2])
        2'd3:    base = held_addr_t'(64 * int'(set[1]));
        2'd2:    base = held_addr_t'(Luma16Base + 16 * int'(pair));
        2'd1:    base = held_addr_t'(4 * int'(pair));
        default: base = held_addr_t'(Luma4Base + int'(pair));
      endcase
    end
    return base;
  endfunction

  // Edge samples kept per set, as wide as the largest block the set holds
  function automatic int unsigned edge_span(int unsigned set);
    int unsigned span;
    if (set >= 16) begin
      span = RegionSize / 2;
    end else begin
      span = 4 << (set >> 2);
    end
    return span;
  endfunction

  function automatic bit set_used(int unsigned set);
    bit used;
    if (set >= 16) begin
      used = 1'b1;
    end else if (((set >> 2) == 3) && ((set & 1) != 0)) begin
      used = 1'b0;
    end else begin
      used = ((set >> 1) & 1) < NumCand;
    end
    return used;
  endfunction

  // Row and 4-sample column of quad i of a 16-sample beat, block raster order
  function automatic logic [7:0] beat_quad(dy_level_t level, logic [5:0] beat, int unsigned i);
    logic [4:0] row;
    logic [2:0] quad;
    case (level)
      Level4: begin
        row  = 5'(i);
        quad = '0;
      end
      Level8: begin
        row  = {beat[3:0], 1'b0} + 5'(i >> 1);
        quad = 3'(i & 1);
      end
      Level16: begin
        row  = beat[4:0];
        quad = 3'(i);
      end
      default: begin
        row  = beat[5:1];
        quad = {beat[0], 2'(i)};
      end
    endcase
    return {row, quad};
  endfunction

  // Quads are spread over four banks so that every beat shape of the RDO and
  // every packer read touches each bank exactly once
  function automatic logic [1:0] bank_of(logic [1:0] row, logic [1:0] quad);
    return {quad[1] ^ row[0], quad[0] ^ row[1]};
  endfunction

  function automatic logic [7:0] local_index(dy_level_t level, logic [4:0] row, logic [2:0] quad);
    logic [7:0] index;
    case (level)
      Level4:  index = 8'(row) >> 2;
      Level8:  index = (8'(row) * 8'd2 + 8'(quad)) >> 2;
      Level16: index = (8'(row) * 8'd4 + 8'(quad)) >> 2;
      default: index = (8'(row) * 8'd8 + 8'(quad)) >> 2;
    endcase
    return index;
  endfunction

  function automatic logic [5:0] zorder(logic [2:0] x4, logic [2:0] y4);
    return {y4[2], x4[2], y4[1], x4[1], y4[0], x4[0]};
  endfunction

  function automatic final_addr_t plane_base(logic buffer, dy_plane_e plane);
    final_addr_t base;
    case (plane)
      PlaneCb: base = final_addr_t'(BufferWords * int'(buffer) + CbBase);
      PlaneCr: base = final_addr_t'(BufferWords * int'(buffer) + CrBase);
      default: base = final_addr_t'(BufferWords * int'(buffer));
    endcase
    return base;
  endfunction

  // ===========================================================================
  // Held set writes
  // ===========================================================================

  logic       [RdoLanes-1:0][NumBanks-1:0] lane_we;
  held_addr_t [RdoLanes-1:0][NumBanks-1:0] lane_waddr;
  quad_t      [RdoLanes-1:0][NumBanks-1:0] lane_wdata;
  logic       [RdoLanes-1:0][         1:0] lane_group;
  held_addr_t [RdoLanes-1:0]               lane_coef_waddr;

  always_comb begin
    logic [7:0] rq;
    logic [1:0] bank;
    lane_we    = '0;
    lane_waddr = '0;
    lane_wdata = '0;
    for (int lane = 0; lane < RdoLanes; lane++) begin
      lane_group[lane] = group_of(data_set_i[lane]);
      for (int i = 0; i < NumBanks; i++) begin
        rq = beat_quad(data_i[lane].level, data_i[lane].beat, i);
        bank = bank_of(rq[4:3], rq[1:0]);
        lane_we[lane][bank] = data_we_i[lane];
        lane_waddr[lane][bank] = set_base(data_set_i[lane]) +
            held_addr_t'(local_index(data_i[lane].level, rq[7:3], rq[2:0]));
        for (int j = 0; j < 4; j++) begin
          lane_wdata[lane][bank][j*SampleWidth+:SampleWidth] = data_i[lane].recon[4*i+j];
        end
      end
      lane_coef_waddr[lane] = set_base(data_set_i[lane]) + held_addr_t'(data_i[lane].beat);
    end
  end

  // One writer per group and cycle, the small lane first
  logic       [NumGroups-1:0]                held_we;
  held_addr_t [NumGroups-1:0][ NumBanks-1:0] held_waddr;
  quad_t      [NumGroups-1:0][ NumBanks-1:0] held_wdata;
  held_addr_t [NumGroups-1:0]                coef_waddr;
  logic       [NumGroups-1:0][CoefWords-1:0] coef_wdata;

  always_comb begin
    held_we    = '0;
    held_waddr = '0;
    held_wdata = '0;
    coef_waddr = '0;
    coef_wdata = '0;
    for (int group = 0; group < NumGroups; group++) begin
      for (int lane = RdoLanes - 1; lane >= 0; lane--) begin
        if (data_we_i[lane] && lane_group[lane] == 2'(group)) begin
          held_we[group]    = 1'b1;
          held_waddr[group] = lane_waddr[lane];
          held_wdata[group] = lane_wdata[lane];
          coef_waddr[group] = lane_coef_waddr[lane];
          coef_wdata[group] = data_i[lane].coef;
        end
      end
    end
  end

  // ===========================================================================
  // Edge capture
  // ===========================================================================

  dy_sample_t [ NumSets-1:0][RegionSize-1:0] set_bottom;
  dy_sample_t [ NumSets-1:0][RegionSize-1:0] set_right;
  logic       [RdoLanes-1:0][RegionSize-1:0] bottom_we;
  dy_sample_t [RdoLanes-1:0][RegionSize-1:0] bottom_val;
  logic       [RdoLanes-1:0][RegionSize-1:0] right_we;
  dy_sample_t [RdoLanes-1:0][RegionSize-1:0] right_val;

  // Bottom row and right column samples carried by one recon beat
  always_comb begin
    logic       [            4:0] row;
    logic       [            5:0] beat;
    dy_sample_t [LaneSamples-1:0] beat_val;
    bottom_we  = '0;
    bottom_val = '0;
    right_we   = '0;
    right_val  = '0;
    for (int lane = 0; lane < RdoLanes; lane++) begin
      beat_val = data_i[lane].recon;
      beat     = data_i[lane].beat;
      row      = '0;
      case (data_i[lane].level)
        Level4: begin
          for (int s = 0; s < 4; s++) begin
            bottom_we[lane][s]  = 1'b1;
            bottom_val[lane][s] = beat_val[12+s];
            right_we[lane][s]   = 1'b1;
            right_val[lane][s]  = beat_val[4*s+3];
          end
        end
        Level8: begin
          for (int s = 0; s < 8; s++) begin
            bottom_we[lane][s]  = (beat[1:0] == 2'd3);
            bottom_val[lane][s] = beat_val[8+s];
          end
          for (int k = 0; k < 2; k++) begin
            row                  = 5'({beat[1:0], 1'b0}) + 5'(k);
            right_we[lane][row]  = 1'b1;
            right_val[lane][row] = beat_val[8*k+7];
          end
        end
        Level16: begin
          for (int s = 0; s < 16; s++) begin
            bottom_we[lane][s]  = (beat[3:0] == 4'd15);
            bottom_val[lane][s] = beat_val[s];
          end
          row                  = 5'(beat[3:0]);
          right_we[lane][row]  = 1'b1;
          right_val[lane][row] = beat_val[15];
        end
        default: begin
          for (int s = 0; s < 16; s++) begin
            bottom_we[lane][{beat[0], 4'(s)}]  = (beat[5:1] == 5'd31);
            bottom_val[lane][{beat[0], 4'(s)}] = beat_val[s];
          end
          row                  = beat[5:1];
          right_we[lane][row]  = beat[0];
          right_val[lane][row] = beat_val[15];
        end
      endcase
    end
  end

  // Edge samples are data and are never read before a job writes them. Samples
  // past the span of a set read as zero, and no commit uses them.
  for (genvar set = 0; set < NumSets; set++) begin : g_edge
    localparam int unsigned Span = edge_span(set);

    if (set_used(set)) begin : g_used
      logic                  set_we;
      logic                  set_lane;
      dy_sample_t [Span-1:0] bottom_q;
      dy_sample_t [Span-1:0] right_q;

      assign set_lane = data_we_i[RdoLaneLarge] && (data_set_i[RdoLaneLarge] == 5'(set));
      assign set_we   = set_lane || (data_we_i[RdoLaneSmall] && (data_set_i[RdoLaneSmall] == 5'(set)));

      always_ff @(posedge clk_i) begin
        if (set_we) begin
          for (int s = 0; s < Span; s++) begin
            if (bottom_we[set_lane][s]) begin
              bottom_q[s] <= bottom_val[set_lane][s];
            end
            if (right_we[set_lane][s]) begin
              right_q[s] <= right_val[set_lane][s];
            end
          end
        end
      end

      assign set_bottom[set] = (RegionSize * SampleWidth)'(bottom_q);
      assign set_right[set]  = (RegionSize * SampleWidth)'(right_q);
    end else begin : g_unused
      assign set_bottom[set] = '0;
      assign set_right[set]  = '0;
    end
  end

  assign edge_bottom_o = set_bottom[edge_set_i];
  assign edge_right_o  = set_right[edge_set_i];

  // ===========================================================================
  // Copy queue
  // ===========================================================================

  typedef struct packed {
    logic [4:0] set;
    dy_plane_e  plane;
    dy_level_t  level;
    logic [2:0] x4;
    logic [2:0] y4;
    logic       buffer;
  } copy_t;

  copy_t                           copy_in;
  copy_t                           copy_head;
  logic                            head_valid;
  logic                            head_pop;
  logic  [$clog2(CopyDepth+1)-1:0] queue_count;
  logic  [                    5:0] beat_q;
  logic  [                    5:0] last_beat;
  logic                            copy_fire;

  assign copy_in = '{
          set: copy_set_i,
          plane: copy_plane_i,
          level: copy_level_i,
          x4: copy_x4_i,
          y4: copy_y4_i,
          buffer: copy_buffer_i
      };

  dy_fifo #(
      .data_t(copy_t),
      .Depth (CopyDepth)
  ) u_copy_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (copy_valid_i),
      .in_ready_o (copy_ready_o),
      .in_data_i  (copy_in),
      .out_valid_o(head_valid),
      .out_ready_i(head_pop),
      .out_data_o (copy_head),
      .count_o    (queue_count)
  );

  assign copy_fire = copy_valid_i && copy_ready_o;
  assign last_beat = 6'((1 << (2 * copy_head.level)) - 1);
  assign head_pop  = head_valid && (beat_q == last_beat);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_q <= '0;
    end else if (head_valid) begin
      beat_q <= head_pop ? '0 : beat_q + 6'd1;
    end
  end

  // Held reads of one beat, four quads and one coefficient word
  logic        [ NumBanks-1:0]      held_re;
  held_addr_t  [ NumBanks-1:0]      held_raddr;
  quad_t       [ NumBanks-1:0]      held_rdata;
  logic        [CoefWords-1:0]      coef_rdata;
  logic        [ NumBanks-1:0][1:0] final_bank;
  final_addr_t [ NumBanks-1:0]      final_addr;
  final_addr_t                      final_coef_addr;

  always_comb begin
    logic [7:0] rq;
    logic [4:0] row;
    logic [2:0] quad;
    logic [1:0] bank;
    logic [7:0] index;
    held_re    = '0;
    held_raddr = '0;
    final_bank = '0;
    final_addr = '0;
    for (int i = 0; i < NumBanks; i++) begin
      rq = beat_quad(copy_head.level, beat_q, i);
      bank = bank_of(rq[4:3], rq[1:0]);
      held_re[bank] = head_valid;
      held_raddr[bank] = set_base(copy_head.set) +
          held_addr_t'(local_index(copy_head.level, rq[7:3], rq[2:0]));

      // Same quad in region coordinates
      row = {copy_head.y4, 2'b00} + rq[7:3];
      quad = copy_head.x4 + rq[2:0];
      if (copy_head.plane == PlaneY) begin
        index = (8'(row) * 8'd8 + 8'(quad)) >> 2;
      end else begin
        index = (8'(row) * 8'd4 + 8'(quad)) >> 2;
      end
      final_bank[bank] = bank_of(row[1:0], quad[1:0]);
      final_addr[bank] = plane_base(copy_head.buffer, copy_head.plane) + final_addr_t'(index);
    end
    final_coef_addr = plane_base(copy_head.buffer, copy_head.plane) +
        final_addr_t'(zorder(copy_head.x4, copy_head.y4)) + final_addr_t'(beat_q);
  end

  // Write stage
  logic                            wr_valid_q;
  logic                            wr_last_q;
  logic        [         4:0]      wr_set_q;
  logic                            wr_buffer_q;
  logic        [NumBanks-1:0][1:0] wr_bank_q;
  final_addr_t [NumBanks-1:0]      wr_addr_q;
  final_addr_t                     wr_coef_addr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_valid_q     <= 1'b0;
      wr_last_q      <= 1'b0;
      wr_set_q       <= '0;
      wr_buffer_q    <= 1'b0;
      wr_bank_q      <= '0;
      wr_addr_q      <= '0;
      wr_coef_addr_q <= '0;
    end else begin
      wr_valid_q     <= head_valid;
      wr_last_q      <= head_pop;
      wr_set_q       <= copy_head.set;
      wr_buffer_q    <= copy_head.buffer;
      wr_bank_q      <= final_bank;
      wr_addr_q      <= final_addr;
      wr_coef_addr_q <= final_coef_addr;
    end
  end

  logic        [NumBanks-1:0] final_we;
  final_addr_t [NumBanks-1:0] final_waddr;
  quad_t       [NumBanks-1:0] final_wdata;

  always_comb begin
    final_we    = '0;
    final_waddr = '0;
    final_wdata = '0;
    for (int b = 0; b < NumBanks; b++) begin
      final_we[wr_bank_q[b]]    = wr_valid_q;
      final_waddr[wr_bank_q[b]] = wr_addr_q[b];
      final_wdata[wr_bank_q[b]] = held_rdata[b];
    end
  end

  assign retire_o     = wr_valid_q && wr_last_q;
  assign retire_set_o = wr_set_q;

  // Outstanding copies per final buffer, counted from enqueue to last write
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      copy_count_o <= '0;
    end else begin
      for (int b = 0; b < 2; b++) begin
        copy_count_o[b] <= copy_count_o[b]
                         + CountWidth'(copy_fire && (copy_buffer_i == b[0]))
                         - CountWidth'(retire_o && (wr_buffer_q == b[0]));
      end
    end
  end

  // ===========================================================================
  // Packer reads
  // ===========================================================================

  logic        [ NumBanks-1:0]      rd_re;
  final_addr_t [ NumBanks-1:0]      rd_addr;
  logic        [ NumBanks-1:0][1:0] rd_bank;
  logic        [ NumBanks-1:0][1:0] rd_bank_q;
  logic                             rd_coef_q;
  quad_t       [ NumBanks-1:0]      final_rdata;
  logic        [CoefWords-1:0]      final_coef_rdata;
  final_addr_t                      rd_coef_addr;

  always_comb begin
    logic [4:0] row;
    logic [2:0] quad;
    logic [7:0] index;
    rd_re   = '0;
    rd_addr = '0;
    rd_bank = '0;
    row     = {rd_i.y4, 2'b00} + 5'(rd_i.beat[1:0]);
    for (int i = 0; i < NumBanks; i++) begin
      quad = rd_i.x4 + 3'(i);
      if (rd_i.plane == PlaneY) begin
        index = (8'(row) * 8'd8 + 8'(quad)) >> 2;
      end else begin
        index = (8'(row) * 8'd4 + 8'(quad)) >> 2;
      end
      rd_bank[i] = bank_of(row[1:0], quad[1:0]);
      rd_re[bank_of(row[1:0], quad[1:0])] = rd_valid_i && !rd_i.is_coef;
      rd_addr[bank_of(row[1:0], quad[1:0])] = plane_base(rd_i.buffer, rd_i.plane) +
          final_addr_t'(index);
    end
    rd_coef_addr = plane_base(rd_i.buffer, rd_i.plane) + final_addr_t'(zorder(rd_i.x4, rd_i.y4)) +
        final_addr_t'(rd_i.beat);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_bank_q <= '0;
      rd_coef_q <= 1'b0;
    end else begin
      rd_bank_q <= rd_bank;
      rd_coef_q <= rd_i.is_coef;
    end
  end

  always_comb begin
    rd_rsp_o = '0;
    if (rd_coef_q) begin
      rd_rsp_o.data = final_coef_rdata;
    end else begin
      for (int i = 0; i < NumBanks; i++) begin
        for (int j = 0; j < 4; j++) begin
          rd_rsp_o.data[4*i+j] = CoefWidth'(final_rdata[rd_bank_q[i]][j*SampleWidth+:SampleWidth]);
        end
      end
    end
  end

  // ===========================================================================
  // RAMs
  // ===========================================================================

  quad_t [NumGroups-1:0][ NumBanks-1:0] group_rdata;
  logic  [NumGroups-1:0][CoefWords-1:0] group_coef_rdata;
  logic  [          1:0]                read_group;
  logic  [          1:0]                data_group;

  assign read_group = group_of(copy_head.set);
  assign data_group = group_of(wr_set_q);

  for (genvar g = 0; g < NumGroups; g++) begin : g_group
    localparam int unsigned Depth = group_depth(g);
    localparam int unsigned Aw = $clog2(Depth);

    logic group_re;

    assign group_re = head_valid && (read_group == 2'(g));

    for (genvar b = 0; b < NumBanks; b++) begin : g_held_bank
      dy_ram_1r1w #(
          .Depth(Depth),
          .Width(QuadWidth)
      ) u_held_recon (
          .clk_i  (clk_i),
          .we_i   (held_we[g]),
          .waddr_i(Aw'(held_waddr[g][b])),
          .wdata_i(held_wdata[g][b]),
          .re_i   (group_re && held_re[b]),
          .raddr_i(Aw'(held_raddr[b])),
          .rdata_o(group_rdata[g][b])
      );
    end

    dy_ram_1r1w #(
        .Depth(Depth),
        .Width(CoefWords)
    ) u_held_coef (
        .clk_i  (clk_i),
        .we_i   (held_we[g]),
        .waddr_i(Aw'(coef_waddr[g])),
        .wdata_i(coef_wdata[g]),
        .re_i   (group_re),
        .raddr_i(Aw'(set_base(copy_head.set) + held_addr_t'(beat_q))),
        .rdata_o(group_coef_rdata[g])
    );
  end

  assign held_rdata = group_rdata[data_group];
  assign coef_rdata = group_coef_rdata[data_group];

  for (genvar b = 0; b < NumBanks; b++) begin : g_bank
    dy_ram_1r1w #(
        .Depth(FinalDepth),
        .Width(QuadWidth)
    ) u_final_recon (
        .clk_i  (clk_i),
        .we_i   (final_we[b]),
        .waddr_i(final_waddr[b]),
        .wdata_i(final_wdata[b]),
        .re_i   (rd_re[b]),
        .raddr_i(rd_addr[b]),
        .rdata_o(final_rdata[b])
    );
  end

  dy_ram_1r1w #(
      .Depth(FinalDepth),
      .Width(CoefWords)
  ) u_final_coef (
      .clk_i  (clk_i),
      .we_i   (wr_valid_q),
      .waddr_i(wr_coef_addr_q),
      .wdata_i(coef_rdata),
      .re_i   (rd_valid_i && rd_i.is_coef),
      .raddr_i(rd_coef_addr),
      .rdata_o(final_coef_rdata)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  for (genvar lane = 0; lane < RdoLanes; lane++) begin : g_lane_check
    a_held_banks_distinct :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      data_we_i[lane] |-> (lane_we[lane] == '1));

    a_write_kept :
    assert property (@(posedge clk_i) disable iff (!rst_ni) data_we_i[lane] |-> set_used(
        32'(data_set_i[lane])
    ) && (4 << data_i[lane].level) <= edge_span(
        32'(data_set_i[lane])
    ));
  end

  // The lanes never meet on one group of RAMs
  a_one_writer_per_group :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    data_we_i == '1 |-> lane_group[RdoLaneSmall] != lane_group[RdoLaneLarge]);

  a_copy_banks_distinct :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_valid_q |-> (final_we == '1));

  a_read_banks_distinct :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rd_valid_i && !rd_i.is_coef |-> (rd_re == '1));

  a_count_no_underflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    retire_o |-> (copy_count_o[wr_buffer_q] != '0));

  a_queue_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(queue_count) <= CopyDepth);

  // Copies read only kept sets
  logic copy_kept;

  assign copy_kept = set_used(32'(copy_set_i));

  a_copy_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni) copy_valid_i |-> copy_kept);
`endif

endmodule
