// =============================================================================
// dy_pack_copy.sv : syntax beats of one region into the spill buffer
// =============================================================================

module dy_pack_copy
  import dy_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic            region_valid_i,
    output logic            region_ready_o,
    // CTU fields go to the header path
    /* verilator lint_off UNUSEDSIGNAL */
    input  dy_region_info_t region_i,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic              rd_want_o,
    output dy_region_rd_t     rd_o,
    input  logic              rd_grant_i,
    input  dy_region_rd_rsp_t rd_rsp_i,

    input  logic     [   NumTiles-1:0] space_i,
    output logic                       wr_valid_o,
    output dy_tile_t                   wr_tile_o,
    output logic     [StreamWidth-1:0] wr_data_o,
    output logic                       wr_end_o,
    output logic                       wr_last_o
);

  // ===========================================================================
  // Types
  // ===========================================================================

  // verilog_format: off
  localparam int unsigned NumBlocks = 16;
  localparam int unsigned NumTus    = 6;  // luma 0 to 3, Cb, Cr
  localparam int unsigned TuCb      = 4;
  localparam int unsigned TuCr      = 5;
  localparam int unsigned PuBits    = 16;
  localparam int unsigned PuOffset  = 24;
  localparam int unsigned ReadWidth = 6;
  localparam int unsigned HalfCoefs = LaneSamples / 2;
  // verilog_format: on

  typedef enum logic {
    StBlock = 1'b0,
    StTu    = 1'b1
  } state_e;

  typedef enum logic [1:0] {
    BeatCu     = 2'd0,
    BeatCoefLo = 2'd1,
    BeatCoefHi = 2'd2
  } beat_e;

  typedef logic [StreamWidth-1:0] beat_t;

  typedef struct packed {
    dy_tile_t            tile;
    logic                buffer;
    logic [1:0]          region;
    logic                last;
    dy_blk_info_t [15:0] blk;
  } work_t;

  // ===========================================================================
  // Walk state
  // ===========================================================================

  logic                         busy_q;
  state_e                       state_q;
  work_t                        info_q;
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
  logic                         space;

  assign blk = info_q.blk[blk_q];

  always_comb begin
    for (int k = 0; k < NumBlocks; k++) begin
      origin_mask[k] = info_q.blk[k].in_pic && info_q.blk[k].cu_origin;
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
  assign space = space_i[info_q.tile];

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
    rd_o.tile    = info_q.tile;
    rd_o.buffer  = info_q.buffer;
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

  assign rd_want_o = busy_q && (state_q == StTu) && tu_coded && !half_q && space;

  // ===========================================================================
  // CU beat
  // ===========================================================================

  // The position flags of the block are checked before a CU beat is issued
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic beat_t cu_beat(dy_blk_info_t b, logic [1:0] region, logic [3:0] index);
    /* verilator lint_on UNUSEDSIGNAL */
    beat_t beat;
    beat        = '0;
    beat[2:0]   = {region[0], index[2], index[0]};
    beat[5:3]   = {region[1], index[3], index[1]};
    beat[7:6]   = b.log2_size_m3;
    beat[8]     = b.part_nxn;
    beat[12:9]  = b.part_nxn ? b.cbf_luma : {3'b000, b.cbf_luma[0]};
    beat[13]    = b.cbf_cb;
    beat[14]    = b.cbf_cr;
    beat[17:15] = b.chroma_ipm;
    beat[23:18] = b.chroma_mode;
    for (int k = 0; k < 4; k++) begin
      if ((k == 0) || b.part_nxn) begin
        beat[PuOffset+PuBits*k+:PuBits] = {
          2'b00, b.rem_mode[k], b.mpm_idx[k], b.mpm_flag[k], b.luma_mode[k]
        };
      end
    end
    return beat;
  endfunction

  // ===========================================================================
  // Beat issue
  // ===========================================================================

  logic  emit;
  beat_e emit_kind;
  logic  emit_end;
  logic  tu_last_read;

  assign tu_last_read = (read_q == reads_m1);

  always_comb begin
    emit      = 1'b0;
    emit_kind = BeatCu;
    emit_end  = 1'b0;
    if (busy_q && space) begin
      if (state_q == StBlock) begin
        emit      = origin;
        emit_kind = BeatCu;
        emit_end  = (coded_mask == '0) && !later_blocks;
      end else if (tu_coded) begin
        emit      = half_q || rd_grant_i;
        emit_kind = half_q ? BeatCoefHi : BeatCoefLo;
        emit_end  = half_q && tu_last_read && !tu_later && !later_blocks;
      end
    end
  end

  assign region_ready_o = !busy_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q  <= 1'b0;
      state_q <= StBlock;
      info_q  <= '0;
      blk_q   <= '0;
      tu_q    <= '0;
      read_q  <= '0;
      half_q  <= 1'b0;
    end else if (!busy_q) begin
      if (region_valid_i) begin
        busy_q <= 1'b1;
        state_q <= StBlock;
        info_q <= '{
            tile: region_i.tile,
            buffer: region_i.buffer,
            region: region_i.region,
            last: region_i.last,
            blk: region_i.blk
        };
        blk_q <= '0;
        tu_q <= '0;
        read_q <= '0;
        half_q <= 1'b0;
      end
    end else if (emit && emit_end) begin
      busy_q <= 1'b0;
    end else if (state_q == StBlock) begin
      if (!origin) begin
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
    end else begin
      if (!tu_coded || (emit && half_q && tu_last_read)) begin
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
  end

  // ===========================================================================
  // Beat data, one cycle after issue
  // ===========================================================================

  logic     data_valid_q;
  beat_e    data_kind_q;
  dy_tile_t data_tile_q;
  logic     data_end_q;
  logic     data_last_q;
  beat_t    data_cu_q;
  beat_t    coef_hi_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      data_valid_q <= 1'b0;
      data_kind_q  <= BeatCu;
      data_tile_q  <= '0;
      data_end_q   <= 1'b0;
      data_last_q  <= 1'b0;
      data_cu_q    <= '0;
    end else begin
      data_valid_q <= emit;
      if (emit) begin
        data_kind_q <= emit_kind;
        data_tile_q <= info_q.tile;
        data_end_q  <= emit_end;
        data_last_q <= emit_end && info_q.last;
        if (emit_kind == BeatCu) begin
          data_cu_q <= cu_beat(blk, info_q.region, blk_q);
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (data_valid_q && (data_kind_q == BeatCoefLo)) begin
      coef_hi_q <= rd_rsp_i.data[LaneSamples-1:HalfCoefs];
    end
  end

  always_comb begin
    case (data_kind_q)
      BeatCoefLo: wr_data_o = rd_rsp_i.data[HalfCoefs-1:0];
      BeatCoefHi: wr_data_o = coef_hi_q;
      default:    wr_data_o = data_cu_q;
    endcase
  end

  assign wr_valid_o = data_valid_q;
  assign wr_tile_o  = data_tile_q;
  assign wr_end_o   = data_end_q;
  assign wr_last_o  = data_last_q;

`ifndef SYNTHESIS
  a_region_ends :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                                        busy_q && (state_q == StBlock) && (blk_q == 4'd15) |->
                                        origin);
  a_read_granted :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_grant_i |-> rd_want_o);
  a_hi_follows_lo :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                                        wr_valid_o && (data_kind_q == BeatCoefHi) |->
                                        $past(
      data_kind_q
  ) == BeatCoefLo);
  a_coded_region_pic :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                                        region_valid_i && region_ready_o |->
                                        region_i.blk[0].in_pic);
`endif

endmodule
