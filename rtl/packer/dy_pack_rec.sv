// =============================================================================
// dy_pack_rec.sv : recon stream and decoder QpY tracking
// =============================================================================

module dy_pack_rec
  import dy_pkg::*;
  import dy_pack_pkg::*;
#(
    parameter dy_cfg_t Cfg        = DyCfg10bit,
    parameter type     axis_req_t = dy_axis_req_t,
    parameter type     axis_rsp_t = dy_axis_rsp_t
) (
    input logic clk_i,
    input logic rst_ni,

    input dy_tag_t     job_tag_i,
    input dy_pic_dim_t width_i,
    input dy_pic_dim_t height_i,
    input dy_qp_t      pic_qp_i,
    input logic        start_i,

    input  logic            region_valid_i,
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

    output axis_req_t rec_req_o,
    input  axis_rsp_t rec_rsp_i
);

  // ===========================================================================
  // Types and sizes
  // ===========================================================================

  // verilog_format: off
  localparam int unsigned NumBlocks      = 16;
  localparam int unsigned QueueDepth     = 8;
  localparam int unsigned OutDepth       = 4;
  localparam bit          WideSamples    = (Cfg.BitDepth > 8);
  localparam int unsigned SampleBits     = WideSamples ? 16 : 8;
  localparam int unsigned SamplesPerBeat = StreamWidth / SampleBits;
  localparam int unsigned BeatLog2       = $clog2(SamplesPerBeat);
  localparam int unsigned LumaLog2       = 10;  // 32x32 samples
  localparam int unsigned ChromaLog2     = 8;  // 16x16 samples
  localparam int unsigned BeatCntWidth   = 7;
  localparam int unsigned QpyPos         = 7;
  localparam int unsigned RegionLog2     = 5;
  localparam int unsigned CtuLog2        = 6;
  localparam int unsigned RemWidth       = 6;  // 0 to 32
  // verilog_format: on

  typedef dy_pack_beat_t beat_t;
  typedef logic [BeatCntWidth-1:0] beat_cnt_t;
  typedef logic [RemWidth-1:0] rem_t;

  typedef struct packed {
    dy_pack_entry_t       head;
    logic [NumBlocks-1:0] in_pic;
    logic [NumBlocks-1:0] origin;
    logic [NumBlocks-1:0] coded;
  } entry_t;

  typedef enum logic [1:0] {
    StCtuHeader    = 2'd0,
    StRegionHeader = 2'd1,
    StSamples      = 2'd2
  } state_e;

  typedef enum logic [1:0] {
    BeatCtu     = 2'd0,
    BeatRegion  = 2'd1,
    BeatSamples = 2'd2
  } beat_e;

  // ===========================================================================
  // Region queue
  // ===========================================================================

  entry_t entry_in;
  // Occupancy is not needed, ready covers it
  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(QueueDepth+1)-1:0] queue_count;
  /* verilator lint_on UNUSEDSIGNAL */
  entry_t queued;
  dy_pack_entry_t entry;
  logic entry_valid;
  logic entry_pop;

  always_comb begin
    entry_in.head = pack_entry(region_i);
    for (int k = 0; k < NumBlocks; k++) begin
      entry_in.in_pic[k] = region_i.blk[k].in_pic;
      entry_in.origin[k] = region_i.blk[k].in_pic && region_i.blk[k].cu_origin;
      entry_in.coded[k]  = (region_i.blk[k].part_nxn ? (region_i.blk[k].cbf_luma != '0) :
                            region_i.blk[k].cbf_luma[0]) ||
                           region_i.blk[k].cbf_cb || region_i.blk[k].cbf_cr;
    end
  end

  dy_fifo #(
      .data_t(entry_t),
      .Depth (QueueDepth)
  ) u_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (region_valid_i),
      .in_ready_o (region_ready_o),
      .in_data_i  (entry_in),
      .out_valid_o(entry_valid),
      .out_ready_i(entry_pop),
      .out_data_o (queued),
      .count_o    (queue_count)
  );

  assign entry = queued.head;

  // ===========================================================================
  // Decoder QpY
  // ===========================================================================

  // CUs before the CTU's first coded CU take the predicted QP, which is the
  // QpY of the tile's previous CU in decoding order
  dy_qp_t                 pred_qp_q    [NumTiles];
  logic   [ NumTiles-1:0] coded_seen_q;

  logic                   seen_before;
  logic   [NumBlocks-1:0] coded_upto;
  dy_qp_t [NumBlocks-1:0] block_qpy;
  logic                   region_coded;

  assign seen_before = !entry.first && coded_seen_q[entry.tile];

  always_comb begin
    logic running;
    running = seen_before;
    for (int k = 0; k < NumBlocks; k++) begin
      running       = running || (queued.origin[k] && queued.coded[k]);
      coded_upto[k] = running;
      if (!queued.in_pic[k]) begin
        block_qpy[k] = '0;
      end else if (coded_upto[k]) begin
        block_qpy[k] = entry.qp;
      end else begin
        block_qpy[k] = pred_qp_q[entry.tile];
      end
    end
    region_coded = coded_upto[NumBlocks-1];
  end

  // ===========================================================================
  // Beat sequence
  // ===========================================================================

  state_e                                state_q;
  state_e                                state;
  dy_plane_e                             plane_q;
  beat_cnt_t                             beat_q;

  logic                                  credit;
  logic                                  issue;
  beat_e                                 issue_kind;
  logic                                  issue_end;
  logic                                  need_read;
  logic                                  plane_last;
  logic      [BeatCntWidth+BeatLog2-1:0] sample_index;
  logic      [                      4:0] row;
  logic      [                      4:0] col;
  logic                                  luma;

  logic                                  stage_valid_q;
  logic                                  stage_read_q;
  logic                                  stage_last_q;
  logic                                  stage_end_q;
  beat_e                                 stage_kind_q;
  beat_t                                 stage_header_q;
  dy_tile_t                              stage_tile_q;
  dy_plane_e                             stage_plane_q;
  logic      [                      4:0] stage_row_q;
  logic      [                      4:0] stage_col_q;
  rem_t                                  stage_rem_w_q;
  rem_t                                  stage_rem_h_q;


  // A CTU header goes out only before the CTU's first region
  assign state = ((state_q == StCtuHeader) && !entry.first) ? StRegionHeader : state_q;
  assign luma = (plane_q == PlaneY);
  assign sample_index = (BeatCntWidth + BeatLog2)'(beat_q) << BeatLog2;
  assign row = luma ? 5'(sample_index >> RegionLog2) : 5'(sample_index >> (RegionLog2 - 1));
  assign col = luma ? 5'(sample_index) : {1'b0, 4'(sample_index)};
  assign plane_last   = luma ? (beat_q == beat_cnt_t'((1 << (LumaLog2 - BeatLog2)) - 1)) :
                               (beat_q == beat_cnt_t'((1 << (ChromaLog2 - BeatLog2)) - 1));
  assign need_read = (state == StSamples) && (col[3:0] == 4'd0);

  always_comb begin
    issue      = 1'b0;
    issue_kind = BeatSamples;
    issue_end  = 1'b0;
    rd_want_o  = 1'b0;
    if (entry_valid && credit) begin
      case (state)
        StCtuHeader: begin
          issue      = 1'b1;
          issue_kind = BeatCtu;
        end
        StRegionHeader: begin
          issue      = 1'b1;
          issue_kind = BeatRegion;
        end
        default: begin
          rd_want_o = need_read;
          issue     = !need_read || rd_grant_i;
          issue_end = (plane_q == PlaneCr) && plane_last;
        end
      endcase
    end
  end

  assign entry_pop = issue && issue_end;

  always_comb begin
    rd_o         = '0;
    rd_o.tile    = entry.tile;
    rd_o.buffer  = entry.buffer;
    rd_o.is_coef = 1'b0;
    rd_o.plane   = plane_q;
    rd_o.level   = Level4;
    rd_o.x4      = col[4:2];
    rd_o.y4      = row[4:2];
    rd_o.beat    = {4'b0000, row[1:0]};
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= StCtuHeader;
      plane_q <= PlaneY;
      beat_q  <= '0;
    end else if (issue) begin
      case (state)
        StCtuHeader: begin
          state_q <= StRegionHeader;
        end
        StRegionHeader: begin
          state_q <= StSamples;
          plane_q <= PlaneY;
          beat_q  <= '0;
        end
        default: begin
          if (!plane_last) begin
            beat_q <= beat_q + beat_cnt_t'(1);
          end else begin
            beat_q <= '0;
            case (plane_q)
              PlaneY:  plane_q <= PlaneCb;
              PlaneCb: plane_q <= PlaneCr;
              default: begin
                plane_q <= PlaneY;
                state_q <= StCtuHeader;
              end
            endcase
          end
        end
      endcase
    end
  end

  // QpY state advances with each region header
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int t = 0; t < NumTiles; t++) begin
        pred_qp_q[t] <= '0;
      end
      coded_seen_q <= '0;
    end else if (start_i) begin
      for (int t = 0; t < NumTiles; t++) begin
        pred_qp_q[t] <= pic_qp_i;
      end
      coded_seen_q <= '0;
    end else if (issue && (issue_kind == BeatRegion)) begin
      coded_seen_q[entry.tile] <= region_coded;
      if (entry.last && region_coded) begin
        pred_qp_q[entry.tile] <= entry.qp;
      end
    end
  end

  // ===========================================================================
  // Headers and picture edge
  // ===========================================================================

  beat_t                 ctu_beat;
  beat_t                 region_beat;
  logic  [PicDimWidth:0] region_x;
  logic  [PicDimWidth:0] region_y;
  logic  [PicDimWidth:0] left_w;
  logic  [PicDimWidth:0] left_h;
  rem_t                  rem_w;
  rem_t                  rem_h;

  assign ctu_beat = ctu_header(job_tag_i, entry);

  always_comb begin
    region_beat = region_header(entry);
    for (int k = 0; k < NumBlocks; k++) begin
      region_beat[QpyPos+QpWidth*k+:QpWidth] = block_qpy[k];
    end
  end

  assign region_x = ((PicDimWidth+1)'(entry.ctu_x) << CtuLog2) +
                    ((PicDimWidth+1)'(entry.region[0]) << RegionLog2);
  assign region_y = ((PicDimWidth+1)'(entry.ctu_y) << CtuLog2) +
                    ((PicDimWidth+1)'(entry.region[1]) << RegionLog2);
  assign left_w = (PicDimWidth + 1)'(width_i) - region_x;
  assign left_h = (PicDimWidth + 1)'(height_i) - region_y;

  // Luma samples of the region inside the picture, saturated at the region size
  assign rem_w = (left_w[PicDimWidth] || (left_w == '0)) ? '0 :
                 (left_w >= (PicDimWidth+1)'(RegionSize)) ? rem_t'(RegionSize) : rem_t'(left_w);
  assign rem_h = (left_h[PicDimWidth] || (left_h == '0)) ? '0 :
                 (left_h >= (PicDimWidth+1)'(RegionSize)) ? rem_t'(RegionSize) : rem_t'(left_h);

  // ===========================================================================
  // Beat data, one cycle after issue
  // ===========================================================================

  logic  [LaneSamples-1:0][CoefWidth-1:0] held_q;
  logic  [LaneSamples-1:0][CoefWidth-1:0] source;
  beat_t                                  sample_beat;
  rem_t                                   plane_w;
  rem_t                                   plane_h;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q  <= 1'b0;
      stage_read_q   <= 1'b0;
      stage_last_q   <= 1'b0;
      stage_end_q    <= 1'b0;
      stage_kind_q   <= BeatSamples;
      stage_header_q <= '0;
      stage_tile_q   <= '0;
      stage_plane_q  <= PlaneY;
      stage_row_q    <= '0;
      stage_col_q    <= '0;
      stage_rem_w_q  <= '0;
      stage_rem_h_q  <= '0;
    end else begin
      stage_valid_q <= issue;
      if (issue) begin
        stage_read_q   <= rd_want_o;
        stage_last_q   <= issue_end && entry.last;
        stage_end_q    <= issue_end;
        stage_kind_q   <= issue_kind;
        stage_header_q <= (issue_kind == BeatCtu) ? ctu_beat : region_beat;
        stage_tile_q   <= entry.tile;
        stage_plane_q  <= plane_q;
        stage_row_q    <= row;
        stage_col_q    <= col;
        stage_rem_w_q  <= rem_w;
        stage_rem_h_q  <= rem_h;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (stage_valid_q && stage_read_q) begin
      held_q <= rd_rsp_i.data;
    end
  end

  assign source  = stage_read_q ? rd_rsp_i.data : held_q;
  assign plane_w = (stage_plane_q == PlaneY) ? stage_rem_w_q : (stage_rem_w_q >> 1);
  assign plane_h = (stage_plane_q == PlaneY) ? stage_rem_h_q : (stage_rem_h_q >> 1);

  // Samples outside the picture go out as zero
  always_comb begin
    logic [3:0] lane;
    sample_beat = '0;
    for (int j = 0; j < SamplesPerBeat; j++) begin
      lane = 4'(stage_col_q) + 4'(j);
      if (((32'(stage_col_q) + j) < 32'(plane_w)) && (32'(stage_row_q) < 32'(plane_h))) begin
        sample_beat[SampleBits*j+:Cfg.BitDepth] = source[lane][Cfg.BitDepth-1:0];
      end
    end
  end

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
      .beat_data_i ((stage_kind_q == BeatSamples) ? sample_beat : stage_header_q),
      .beat_last_i (stage_last_q),
      .beat_dest_i (stage_tile_q),
      .beat_first_i(stage_kind_q == BeatCtu),
      .credit_o    (credit),
      .req_o       (rec_req_o),
      .rsp_i       (rec_rsp_i)
  );

  // The region store is no longer read once the last beat is formed
  assign done_o = stage_valid_q && stage_end_q;

`ifndef SYNTHESIS
  a_read_wanted :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_grant_i |-> rd_want_o);
  a_first_ctu :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                                   issue && (issue_kind == BeatCtu) |-> entry.first);
  a_region_pic :
  assert property (@(posedge clk_i) disable iff (!rst_ni) entry_valid |-> queued.in_pic[0]);
`endif

endmodule
