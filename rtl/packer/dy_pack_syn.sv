// =============================================================================
// dy_pack_syn.sv : syntax stream from the region store
// =============================================================================

module dy_pack_syn
  import dy_pkg::*;
  import dy_pack_pkg::*;
#(
    parameter type axis_req_t = dy_axis_req_t,
    parameter type axis_rsp_t = dy_axis_rsp_t
) (
    input logic clk_i,
    input logic rst_ni,

    input dy_tag_t job_tag_i,

    input  logic            region_valid_i,
    input  logic            region_fire_i,
    output logic            region_ready_o,
    // The last-CTU flag is not needed, CTUs are counted instead
    /* verilator lint_off UNUSEDSIGNAL */
    input  dy_region_info_t region_i,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic              rd_want_o,
    output dy_region_rd_t     rd_o,
    input  logic              rd_grant_i,
    input  dy_region_rd_rsp_t rd_rsp_i,

    output logic done_o,

    output axis_req_t syn_req_o,
    input  axis_rsp_t syn_rsp_i
);

  // ===========================================================================
  // Types and sizes
  // ===========================================================================

  // verilog_format: off
  localparam int unsigned NumBlocks  = 16;
  localparam int unsigned NumTus     = 6;  // luma 0 to 3, Cb, Cr
  localparam int unsigned TuCb       = 4;
  localparam int unsigned TuCr       = 5;
  localparam int unsigned PuBits     = 16;
  localparam int unsigned PuOffset   = 24;
  localparam int unsigned ReadWidth  = 6;
  localparam int unsigned HalfCoefs  = LaneSamples / 2;
  localparam int unsigned NumSlots   = 2 * NumTiles;
  localparam int unsigned QueueDepth = NumSlots;
  localparam int unsigned OutDepth   = 4;
  localparam int unsigned GroupBlks  = 4;
  localparam int unsigned NumGroups  = NumBlocks / GroupBlks;
  localparam int unsigned GroupBits  = $bits(dy_blk_info_t) * GroupBlks;
  // verilog_format: on

  typedef dy_pack_beat_t beat_t;
  typedef dy_blk_info_t [NumBlocks-1:0] blk_set_t;
  typedef logic [$clog2(NumGroups)-1:0] group_t;

  typedef enum logic [2:0] {
    StIdle   = 3'd0,
    StCtu    = 3'd1,
    StRegion = 3'd2,
    StBlock  = 3'd3,
    StTu     = 3'd4
  } state_e;

  typedef enum logic [2:0] {
    BeatCtu    = 3'd0,
    BeatRegion = 3'd1,
    BeatCu     = 3'd2,
    BeatCoefLo = 3'd3,
    BeatCoefHi = 3'd4
  } beat_e;

  // ===========================================================================
  // Region queue and block store
  // ===========================================================================

  dy_pack_entry_t entry_in;
  dy_pack_entry_t entry;
  logic entry_valid;
  logic entry_pop;
  logic queue_ready;
  // Occupancy is not needed, ready covers it
  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(QueueDepth+1)-1:0] queue_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign entry_in = pack_entry(region_i);

  dy_fifo #(
      .data_t(dy_pack_entry_t),
      .Depth (QueueDepth)
  ) u_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (region_fire_i),
      .in_ready_o (queue_ready),
      .in_data_i  (entry_in),
      .out_valid_o(entry_valid),
      .out_ready_i(entry_pop),
      .out_data_o (entry),
      .count_o    (queue_count)
  );

  // The block fields are kept per region buffer, whose slot the quadtree does
  // not reuse before the release, so no slot is written while it is walked.
  // They go in as four groups of four blocks over four cycles, which keeps
  // the store one macro deep. The offered region is held stable meanwhile.
  group_t                 store_group_q;
  logic                   store_we;
  logic                   load_start;
  logic                   load_busy_q;
  group_t                 load_group_q;
  logic                   blk_read;
  group_t                 read_group;
  logic   [GroupBits-1:0] blk_rdata;

  assign store_we       = region_valid_i && queue_ready;
  assign region_ready_o = queue_ready && (store_group_q == group_t'(NumGroups - 1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      store_group_q <= '0;
    end else if (region_fire_i) begin
      store_group_q <= '0;
    end else if (store_we && !region_ready_o) begin
      store_group_q <= store_group_q + group_t'(1);
    end
  end

  assign read_group = load_busy_q ? load_group_q : '0;
  assign blk_read   = load_start || load_busy_q;

  dy_ram_1r1w #(
      .Depth(NumSlots * NumGroups),
      .Width(GroupBits)
  ) u_blk_store (
      .clk_i  (clk_i),
      .we_i   (store_we),
      .waddr_i({region_i.tile, region_i.buffer, store_group_q}),
      .wdata_i(region_i.blk[GroupBlks*store_group_q+:GroupBlks]),
      .re_i   (blk_read),
      .raddr_i({entry.tile, entry.buffer, read_group}),
      .rdata_o(blk_rdata)
  );

  // ===========================================================================
  // Walk state
  // ===========================================================================

  state_e                       state_q;
  blk_set_t                     blks_q;
  logic                         fill_q;
  group_t                       fill_group_q;
  logic                         loaded;
  logic         [          3:0] blk_q;
  logic         [          2:0] tu_q;
  logic         [ReadWidth-1:0] read_q;
  logic                         half_q;

  dy_blk_info_t                 blk;
  logic                         origin;
  logic         [NumBlocks-1:0] origin_mask;
  logic                         later_blocks;
  logic         [   NumTus-1:0] coded_mask;
  logic                         tu_coded;
  logic                         tu_later;
  logic                         luma_tu;
  dy_level_t                    tu_level;
  logic         [ReadWidth-1:0] reads_m1;
  logic         [          1:0] blk_x8;
  logic         [          1:0] blk_y8;

  assign blk = blks_q[blk_q];

  always_comb begin
    for (int k = 0; k < NumBlocks; k++) begin
      origin_mask[k] = blks_q[k].in_pic && blks_q[k].cu_origin;
    end
  end

  assign origin = origin_mask[blk_q];
  assign later_blocks = |(origin_mask & (16'hFFFE << blk_q));
  assign coded_mask = {
    blk.cbf_cr, blk.cbf_cb, blk.part_nxn ? blk.cbf_luma : {3'b000, blk.cbf_luma[0]}
  };
  assign tu_coded = coded_mask[tu_q];
  assign tu_later = |(coded_mask & (6'b111110 << tu_q));
  assign luma_tu = (tu_q < 3'(TuCb));
  assign blk_x8 = {blk_q[2], blk_q[0]};
  assign blk_y8 = {blk_q[3], blk_q[1]};

  // A 4x4 TU is one read of 16 levels, each size up quadruples it
  always_comb begin
    if (blk.part_nxn) begin
      tu_level = Level4;
    end else if (luma_tu) begin
      tu_level = dy_level_t'(blk.log2_size_m3 + 2'd1);
    end else begin
      tu_level = dy_level_t'(blk.log2_size_m3);
    end
    reads_m1 = ReadWidth'((7'd1 << (2 * tu_level)) - 7'd1);
  end

  // ===========================================================================
  // Region store read
  // ===========================================================================

  always_comb begin
    rd_o         = '0;
    rd_o.tile    = entry.tile;
    rd_o.buffer  = entry.buffer;
    rd_o.is_coef = 1'b1;
    rd_o.level   = tu_level;
    rd_o.beat    = read_q;
    if (luma_tu) begin
      rd_o.plane = PlaneY;
      rd_o.x4    = {blk_x8, blk.part_nxn && tu_q[0]};
      rd_o.y4    = {blk_y8, blk.part_nxn && tu_q[1]};
    end else begin
      rd_o.plane = (tu_q == 3'(TuCr)) ? PlaneCr : PlaneCb;
      rd_o.x4    = {1'b0, blk_x8};
      rd_o.y4    = {1'b0, blk_y8};
    end
  end

  // ===========================================================================
  // Beat contents
  // ===========================================================================

  beat_t ctu_beat;
  beat_t region_beat;

  assign ctu_beat    = ctu_header(job_tag_i, entry);
  assign region_beat = region_header(entry);

  // The position flags of the block are checked before a CU beat is issued
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic beat_t cu_beat(dy_blk_info_t b, logic [1:0] region, logic [3:0] index);
    /* verilator lint_on UNUSEDSIGNAL */
    cu_beat        = '0;
    cu_beat[2:0]   = {region[0], index[2], index[0]};
    cu_beat[5:3]   = {region[1], index[3], index[1]};
    cu_beat[7:6]   = b.log2_size_m3;
    cu_beat[8]     = b.part_nxn;
    cu_beat[12:9]  = b.part_nxn ? b.cbf_luma : {3'b000, b.cbf_luma[0]};
    cu_beat[13]    = b.cbf_cb;
    cu_beat[14]    = b.cbf_cr;
    cu_beat[17:15] = b.chroma_ipm;
    cu_beat[23:18] = b.chroma_mode;
    for (int k = 0; k < 4; k++) begin
      if ((k == 0) || b.part_nxn) begin
        cu_beat[PuOffset+PuBits*k+:PuBits] = {
          2'b00, b.rem_mode[k], b.mpm_idx[k], b.mpm_flag[k], b.luma_mode[k]
        };
      end
    end
  endfunction

  // ===========================================================================
  // Beat issue
  // ===========================================================================

  logic     credit;
  logic     emit;
  beat_e    emit_kind;
  logic     emit_end;
  logic     tu_last_read;

  logic     stage_valid_q;
  beat_e    stage_kind_q;
  dy_tile_t stage_tile_q;
  logic     stage_end_q;
  logic     stage_last_q;
  beat_t    stage_beat_q;

  assign tu_last_read = (read_q == reads_m1);
  assign load_start   = (state_q == StIdle) && entry_valid;
  assign loaded       = !load_busy_q && !fill_q;

  always_comb begin
    emit      = 1'b0;
    emit_kind = BeatCu;
    emit_end  = 1'b0;
    rd_want_o = 1'b0;
    if (credit) begin
      case (state_q)
        StCtu: begin
          emit      = 1'b1;
          emit_kind = BeatCtu;
        end
        StRegion: begin
          emit      = 1'b1;
          emit_kind = BeatRegion;
        end
        StBlock: begin
          emit      = origin && loaded;
          emit_kind = BeatCu;
          emit_end  = (coded_mask == '0) && !later_blocks;
        end
        StTu: begin
          if (tu_coded) begin
            rd_want_o = !half_q;
            emit      = half_q || rd_grant_i;
            emit_kind = half_q ? BeatCoefHi : BeatCoefLo;
            emit_end  = half_q && tu_last_read && !tu_later && !later_blocks;
          end
        end
        default: ;
      endcase
    end
  end

  assign entry_pop = emit && emit_end;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= StIdle;
      blk_q   <= '0;
      tu_q    <= '0;
      read_q  <= '0;
      half_q  <= 1'b0;
    end else begin
      case (state_q)
        StIdle: begin
          if (entry_valid) begin
            state_q <= entry.first ? StCtu : StRegion;
          end
        end
        StCtu: begin
          if (emit) begin
            state_q <= StRegion;
          end
        end
        StRegion: begin
          if (emit) begin
            state_q <= StBlock;
            blk_q   <= '0;
            tu_q    <= '0;
            read_q  <= '0;
            half_q  <= 1'b0;
          end
        end
        StBlock: begin
          // Block fields still loading
          if (!loaded) begin
            state_q <= StBlock;
          end else if (emit && emit_end) begin
            state_q <= StIdle;
          end else if (!origin) begin
            blk_q <= blk_q + 4'd1;
          end else if (emit) begin
            if (coded_mask != '0) begin
              state_q <= StTu;
              tu_q    <= '0;
              read_q  <= '0;
              half_q  <= 1'b0;
            end else begin
              blk_q <= blk_q + 4'd1;
            end
          end
        end
        default: begin
          if (emit && emit_end) begin
            state_q <= StIdle;
          end else if (!tu_coded || (emit && half_q && tu_last_read)) begin
            read_q <= '0;
            half_q <= 1'b0;
            if (tu_q == 3'(TuCr)) begin
              state_q <= StBlock;
              blk_q   <= blk_q + 4'd1;
            end else begin
              tu_q <= tu_q + 3'd1;
            end
          end else if (emit) begin
            half_q <= !half_q;
            if (half_q) begin
              read_q <= read_q + ReadWidth'(1);
            end
          end
        end
      endcase
    end
  end

  // Block groups arrive one cycle after each read, while the headers go out
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_busy_q  <= 1'b0;
      load_group_q <= '0;
      fill_q       <= 1'b0;
      fill_group_q <= '0;
    end else begin
      if (load_start) begin
        load_busy_q  <= 1'b1;
        load_group_q <= group_t'(1);
      end else if (load_busy_q) begin
        load_busy_q  <= (load_group_q != group_t'(NumGroups - 1));
        load_group_q <= load_group_q + group_t'(1);
      end
      fill_q       <= blk_read;
      fill_group_q <= read_group;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      blks_q <= '0;
    end else if (fill_q) begin
      blks_q[GroupBlks*fill_group_q+:GroupBlks] <= blk_rdata;
    end
  end

  // ===========================================================================
  // Beat data, one cycle after issue
  // ===========================================================================

  logic  [HalfCoefs-1:0][CoefWidth-1:0] coef_hi_q;
  beat_t                                stage_data;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q <= 1'b0;
      stage_kind_q  <= BeatCu;
      stage_tile_q  <= '0;
      stage_end_q   <= 1'b0;
      stage_last_q  <= 1'b0;
      stage_beat_q  <= '0;
    end else begin
      stage_valid_q <= emit;
      if (emit) begin
        stage_kind_q <= emit_kind;
        stage_tile_q <= entry.tile;
        stage_end_q  <= emit_end;
        stage_last_q <= emit_end && entry.last;
        case (emit_kind)
          BeatCtu:    stage_beat_q <= ctu_beat;
          BeatRegion: stage_beat_q <= region_beat;
          default:    stage_beat_q <= cu_beat(blk, entry.region, blk_q);
        endcase
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (stage_valid_q && (stage_kind_q == BeatCoefLo)) begin
      coef_hi_q <= rd_rsp_i.data[LaneSamples-1:HalfCoefs];
    end
  end

  always_comb begin
    case (stage_kind_q)
      BeatCoefLo: stage_data = rd_rsp_i.data[HalfCoefs-1:0];
      BeatCoefHi: stage_data = coef_hi_q;
      default:    stage_data = stage_beat_q;
    endcase
  end

  // The region store is no longer read once the last beat is formed
  assign done_o = stage_valid_q && stage_end_q;

  // ===========================================================================
  // Output
  // ===========================================================================

  dy_pack_out #(
      .axis_req_t(axis_req_t),
      .axis_rsp_t(axis_rsp_t),
      .Depth     (OutDepth)
  ) u_out (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .beat_valid_i(stage_valid_q),
      .beat_data_i (stage_data),
      .beat_last_i (stage_last_q),
      .beat_dest_i (stage_tile_q),
      .beat_first_i(stage_kind_q == BeatCtu),
      .credit_o    (credit),
      .req_o       (syn_req_o),
      .rsp_i       (syn_rsp_i)
  );

`ifndef SYNTHESIS
  a_read_wanted :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_grant_i |-> rd_want_o);
  a_region_ends :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                                   (state_q == StBlock) && (blk_q == 4'd15) |-> origin);
  a_walk_has_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (state_q != StIdle) |-> entry_valid);
  a_ctu_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                                   emit && (emit_kind == BeatCtu) |-> entry.first);
  a_hi_follows_lo :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                                   stage_valid_q && (stage_kind_q == BeatCoefHi) |->
                                   $past(
      stage_kind_q
  ) == BeatCoefLo);
  a_region_pic :
  assert property (@(posedge clk_i) disable iff (!rst_ni) region_fire_i |-> region_i.blk[0].in_pic);
  a_fire_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) region_fire_i |-> region_ready_o);
  a_load_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) load_start |-> !load_busy_q && !fill_q);
`endif

endmodule
