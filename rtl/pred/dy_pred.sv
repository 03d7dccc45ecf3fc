// =============================================================================
// dy_pred.sv : intra predictor, SATD and shortlist
// =============================================================================

module dy_pred
  import dy_pkg::*;
#(
    parameter dy_cfg_t Cfg = DyCfg10bit
) (
    input logic clk_i,
    input logic rst_ni,

    input dy_ctu_ctx_t [NumTiles-1:0] ctu_ctx_i,
    // Only the mode-bit weights are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input dy_weights_t                weights_i,
    /* verilator lint_on UNUSEDSIGNAL */

    input  logic     pass_valid_i,
    output logic     pass_ready_o,
    input  dy_pass_t pass_i,

    output logic        ref_req_valid_o,
    output dy_ref_req_t ref_req_o,
    input  dy_ref_set_t ref_rsp_i,

    output logic       md_req_valid_o,
    input  logic       md_req_ready_i,
    output dy_md_req_t md_req_o,
    input  logic       md_rsp_valid_i,
    input  dy_md_rsp_t md_rsp_i,

    output logic        pred_wr_valid_o,
    output dy_pred_wr_t pred_wr_o,

    output logic        rmd_valid_o,
    output dy_rmd_rsp_t rmd_o,

    output logic     pass_done_valid_o,
    output dy_pass_t pass_done_o,

    output logic busy_o
);

  // ===========================================================================
  // Parameters and types
  // ===========================================================================

  localparam int unsigned NumLanes = PredSamples;
  localparam int unsigned HalfLanes = NumLanes / 2;
  localparam int unsigned MainLow = 32;  // main[-32..65]
  localparam int unsigned MainSize = 98;
  localparam int unsigned PairLow = 4;  // second 4x4 mode, main[-4..9]
  localparam int unsigned PairSize = 14;
  localparam int unsigned CtxDepth = 3;
  localparam int unsigned OutDepth = 6;
  localparam int unsigned OrigDepth = 12;
  localparam int unsigned RateWidth = LambdaSatdW;
  localparam int unsigned PartWidth = SampleWidth + 3;
  localparam int unsigned DcWidth = PartWidth + 4;
  localparam int unsigned ResidualWidth = SampleWidth + 1;
  localparam int unsigned NumRdoCand = Cfg.NumRdoCand;

  typedef logic [RateWidth-1:0] rate_t;
  typedef logic [PartWidth-1:0] part_t;
  typedef logic [ResidualWidth-1:0] residual_t;
  typedef logic [2:0] beat_index_t;

  typedef enum logic [1:0] {
    ShapeQuad    = 2'd0,  // 4x4
    ShapeEight   = 2'd1,  // 8 wide, 4 rows
    ShapeSixteen = 2'd2,  // 16 wide, 2 rows
    ShapeRow     = 2'd3   // 32 wide, 1 row
  } shape_e;

  typedef struct packed {
    logic              planar;
    logic              dc;
    logic              vertical;
    logic signed [6:0] angle;
  } mode_info_t;

  typedef struct packed {
    dy_pass_t         pass;
    logic             rmd;
    logic             quad;         // 4x4 RMD pass, two list entries
    logic             second;       // list entry cand + 1 exists
    shape_e           shape;
    beat_index_t      last_beat;
    logic             edge_filter;
    mode_info_t [1:0] mode_info;
    dy_mode_t [1:0]   mode;
    dy_sample_t       corner;
    dy_sample_t       top_right;
    dy_sample_t       bottom_left;
    dy_sample_t       dc_value;
    part_t [7:0]      dc_part;
    dy_lambda_satd_t  lambda_satd;
    dy_weight_t [1:0] bits;
    rate_t [1:0]      rate;
    dy_mode_t [2:0]   mpm;
    logic [2:0]       num;
  } pass_info_t;

  typedef struct packed {
    dy_sample_t [MainSize-1:0] main;
    dy_sample_t [PairSize-1:0] pair;
    pass_info_t                info;
  } ctx_t;

  typedef struct packed {
    pass_info_t info;
    logic [4:0] wr_beat;
    logic       last;
    logic       pair;
    logic       push;
    logic       bottom;
    logic       add_rate;
  } beat_t;

  typedef struct packed {
    dy_pass_t       pass;
    logic           rmd;
    logic           quad;
    logic           second;
    logic           accumulate;
    logic           add_rate;
    logic           last;
    dy_mode_t [1:0] mode;
    rate_t          rate;
    dy_mode_t [2:0] mpm;
    logic [2:0]     num;
  } satd_tag_t;

  // ===========================================================================
  // Pass accept and reference read
  // ===========================================================================

  logic               ctx_push;
  logic               ctx_pop;
  logic               ctx_valid;
  ctx_t               ctx_in;
  ctx_t               ctx_head;
  logic               fifo_valid;
  ctx_t               fifo_head;
  logic         [1:0] ctx_count;
  logic               request_valid_q;
  dy_pass_t           request_pass_q;
  dy_ref_slot_t       request_slot_q;
  dy_ref_slot_t       pass_slot;
  logic               build_valid_q;
  dy_pass_t           build_pass_q;
  logic               pass_accept;
  logic               ctx_ready;

  // The reference read leaves from a register in the cycle after the accept,
  // to keep pass_i off ref_req_o. The set is in the neighbor manager's
  // response register one cycle later, at the build.
  assign pass_ready_o = (32'(ctx_count) + 32'(build_valid_q) + 32'(request_valid_q)) < CtxDepth;
  assign pass_accept  = pass_valid_i && pass_ready_o;

  always_comb begin
    pass_slot = dy_ref_slot_t'(pass_i.level);
    if (pass_i.kind == PassChroma) begin
      pass_slot = (pass_i.plane == PlaneCb) ? dy_ref_slot_t'(SlotCb) : dy_ref_slot_t'(SlotCr);
    end
  end

  assign ref_req_valid_o = request_valid_q;
  assign ref_req_o.tile  = request_pass_q.tile;
  assign ref_req_o.slot  = request_slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      request_valid_q <= 1'b0;
      build_valid_q   <= 1'b0;
    end else begin
      request_valid_q <= pass_accept;
      build_valid_q   <= request_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (pass_accept) begin
      request_pass_q <= pass_i;
      request_slot_q <= pass_slot;
    end
    if (request_valid_q) begin
      build_pass_q <= request_pass_q;
    end
  end

  // ===========================================================================
  // Pass context build
  // ===========================================================================

  logic [1:0]      build_planar;
  logic [1:0]      build_dc;
  logic [1:0]      build_vertical;
  logic [1:0][6:0] build_angle;

  dy_pred_ctx #(
      .MainLow  (MainLow),
      .MainSize (MainSize),
      .PairLow  (PairLow),
      .PairSize (PairSize),
      .PartWidth(PartWidth)
  ) u_ctx (
      .kind_i        (build_pass_q.kind),
      .level_i       (build_pass_q.level),
      .cand_i        (build_pass_q.cand),
      .mode_i        (build_pass_q.mode),
      .ref_i         (ref_rsp_i),
      .weight_mpm0_i (weights_i.mpm0),
      .weight_mpm12_i(weights_i.mpm12),
      .weight_rem_i  (weights_i.rem),
      .main_o        (ctx_in.main),
      .pair_o        (ctx_in.pair),
      .rmd_o         (ctx_in.info.rmd),
      .quad_o        (ctx_in.info.quad),
      .second_o      (ctx_in.info.second),
      .edge_filter_o (ctx_in.info.edge_filter),
      .mode_o        (ctx_in.info.mode),
      .planar_o      (build_planar),
      .dc_o          (build_dc),
      .vertical_o    (build_vertical),
      .angle_o       (build_angle),
      .corner_o      (ctx_in.info.corner),
      .top_right_o   (ctx_in.info.top_right),
      .bottom_left_o (ctx_in.info.bottom_left),
      .dc_part_o     (ctx_in.info.dc_part),
      .bits_o        (ctx_in.info.bits)
  );

  always_comb begin
    ctx_in.info.pass        = build_pass_q;
    ctx_in.info.lambda_satd = ctu_ctx_i[build_pass_q.tile].lambda_satd;
    ctx_in.info.dc_value    = '0;
    ctx_in.info.rate        = '0;
    ctx_in.info.mpm         = ref_rsp_i.cand.mpm;
    ctx_in.info.num         = ref_rsp_i.cand.num;
    for (int h = 0; h < 2; h++) begin
      ctx_in.info.mode_info[h].planar   = build_planar[h];
      ctx_in.info.mode_info[h].dc       = build_dc[h];
      ctx_in.info.mode_info[h].vertical = build_vertical[h];
      ctx_in.info.mode_info[h].angle    = build_angle[h];
    end

    case (build_pass_q.level)
      Level4: begin
        ctx_in.info.shape     = ShapeQuad;
        ctx_in.info.last_beat = 3'd0;
      end
      Level8: begin
        ctx_in.info.shape     = ShapeEight;
        ctx_in.info.last_beat = 3'd1;
      end
      Level16: begin
        ctx_in.info.shape     = ctx_in.info.rmd ? ShapeEight : ShapeSixteen;
        ctx_in.info.last_beat = 3'd7;
      end
      default: begin
        ctx_in.info.shape     = ctx_in.info.rmd ? ShapeEight : ShapeRow;
        ctx_in.info.last_beat = 3'd7;
      end
    endcase
  end

  // A context built while the FIFO is empty can start in its build cycle
  assign ctx_valid = fifo_valid || build_valid_q;
  assign ctx_head  = fifo_valid ? fifo_head : ctx_in;
  assign ctx_push  = build_valid_q && !(ctx_pop && !fifo_valid);

  dy_fifo #(
      .data_t(ctx_t),
      .Depth (CtxDepth)
  ) u_ctx_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (ctx_push),
      .in_ready_o (ctx_ready),
      .in_data_i  (ctx_in),
      .out_valid_o(fifo_valid),
      .out_ready_i(ctx_pop && fifo_valid),
      .out_data_o (fifo_head),
      .count_o    (ctx_count)
  );

  // ===========================================================================
  // Beat issue
  // ===========================================================================

  logic                      issue;
  logic                      md_use;
  beat_t                     beat;
  logic       [         4:0] origin_x;
  logic       [         4:0] origin_y;
  dy_sample_t [MainSize-1:0] next_main_q;
  dy_sample_t [PairSize-1:0] next_pair_q;
  dy_sample_t [MainSize-1:0] main_q;
  dy_sample_t [PairSize-1:0] pair_q;

  dy_pred_issue #(
      .info_t  (pass_info_t),
      .beat_t   (beat_t),
      .OutDepth (OutDepth),
      .OrigDepth(OrigDepth)
  ) u_issue (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .ctx_valid_i   (ctx_valid),
      .ctx_info_i    (ctx_head.info),
      .ctx_pop_o     (ctx_pop),
      .md_req_valid_o(md_req_valid_o),
      .md_req_ready_i(md_req_ready_i),
      .md_req_o      (md_req_o),
      .md_use_i      (md_use),
      .issue_o       (issue),
      .beat_o        (beat),
      .origin_x_o    (origin_x),
      .origin_y_o    (origin_y)
  );

  // ===========================================================================
  // Beat pipeline
  // ===========================================================================

  // Stages: index (x), tap (m), product (p), sample (s), residual (r)
  logic x_valid_q;
  logic m_valid_q;
  logic p_valid_q;
  logic s_valid_q;
  logic r_valid_q;
  beat_t x_beat_q;
  logic [4:0] x_origin_x_q;
  logic [4:0] x_origin_y_q;
  beat_t m_beat_q;
  beat_t p_beat_q;
  beat_t s_beat_q;
  beat_t r_beat_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      x_valid_q <= 1'b0;
      m_valid_q <= 1'b0;
      p_valid_q <= 1'b0;
      s_valid_q <= 1'b0;
      r_valid_q <= 1'b0;
      busy_o    <= 1'b0;
    end else begin
      x_valid_q <= issue;
      m_valid_q <= x_valid_q;
      p_valid_q <= m_valid_q;
      s_valid_q <= p_valid_q;
      r_valid_q <= s_valid_q;
      busy_o    <= issue;
    end
  end

  // DC value and mode-bit rates of the pass, finished in the tap stage
  logic       [DcWidth-1:0] dc_sum;
  dy_sample_t               dc_value;
  rate_t      [        1:0] rate;

  always_comb begin
    dc_sum = DcWidth'(7'd4 << m_beat_q.info.pass.level);
    for (int part = 0; part < 8; part++) begin
      dc_sum = dc_sum + DcWidth'(m_beat_q.info.dc_part[part]);
    end
    dc_value = dy_sample_t'(dc_sum >> (3'(m_beat_q.info.pass.level) + 3'd3));

    for (int h = 0; h < 2; h++) begin
      logic [LambdaSatdW+WeightWidth-1:0] product;
      product = (LambdaSatdW + WeightWidth)'(m_beat_q.info.lambda_satd)
              * (LambdaSatdW + WeightWidth)'(m_beat_q.info.bits[h]);
      rate[h] = RateWidth'(product >> 12);
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue) begin
      x_beat_q     <= beat;
      x_origin_x_q <= origin_x;
      x_origin_y_q <= origin_y;
    end
    if (x_valid_q) begin
      m_beat_q <= x_beat_q;
    end
    if (m_valid_q) begin
      p_beat_q               <= m_beat_q;
      p_beat_q.info.dc_value <= dc_value;
      p_beat_q.info.rate     <= rate;
    end
    if (p_valid_q) begin
      s_beat_q <= p_beat_q;
    end
    if (s_valid_q) begin
      r_beat_q <= s_beat_q;
    end
  end

  // Pass references. The next pass can issue before the last beat of the
  // previous one reaches the tap stage, so its references wait one stage in
  // a second register.
  always_ff @(posedge clk_i) begin
    if (ctx_pop) begin
      next_main_q <= ctx_head.main;
      next_pair_q <= ctx_head.pair;
    end
    if (x_valid_q && x_beat_q.wr_beat[2:0] == '0) begin
      main_q <= next_main_q;
      pair_q <= next_pair_q;
    end
  end

  // ===========================================================================
  // Sample lanes
  // ===========================================================================

  logic       [NumLanes-1:0][4:0] lane_x;
  logic       [NumLanes-1:0][4:0] lane_y;
  dy_sample_t [NumLanes-1:0]      sample;

  always_comb begin
    for (int lane = 0; lane < NumLanes; lane++) begin
      case (x_beat_q.info.shape)
        ShapeQuad: begin
          lane_x[lane] = 5'(lane % 4);
          lane_y[lane] = 5'((lane % 16) / 4);
        end
        ShapeEight: begin
          lane_x[lane] = 5'(lane % 8);
          lane_y[lane] = 5'(lane / 8);
        end
        ShapeSixteen: begin
          lane_x[lane] = 5'(lane % 16);
          lane_y[lane] = 5'(lane / 16);
        end
        default: begin
          lane_x[lane] = 5'(lane);
          lane_y[lane] = 5'd0;
        end
      endcase
      lane_x[lane] = lane_x[lane] + x_origin_x_q;
      lane_y[lane] = lane_y[lane] + x_origin_y_q;
    end
  end

  dy_pred_array #(
      .Cfg     (Cfg),
      .MainLow (MainLow),
      .MainSize(MainSize),
      .PairLow (PairLow),
      .PairSize(PairSize)
  ) u_array (
      .clk_i         (clk_i),
      .index_en_i    (x_valid_q),
      .x_i           (lane_x),
      .y_i           (lane_y),
      .level_i       (x_beat_q.info.pass.level),
      .quad_i        (x_beat_q.info.quad),
      .planar_i      ({x_beat_q.info.mode_info[1].planar, x_beat_q.info.mode_info[0].planar}),
      .dc_i          ({x_beat_q.info.mode_info[1].dc, x_beat_q.info.mode_info[0].dc}),
      .vertical_i    ({x_beat_q.info.mode_info[1].vertical, x_beat_q.info.mode_info[0].vertical}),
      .angle_i       ({x_beat_q.info.mode_info[1].angle, x_beat_q.info.mode_info[0].angle}),
      .edge_filter_i (x_beat_q.info.edge_filter),
      .tap_en_i      (m_valid_q),
      .tap_quad_i    (m_beat_q.info.quad),
      .main_i        (main_q),
      .pair_i        (pair_q),
      .product_en_i  (p_valid_q),
      .top_right_i   (p_beat_q.info.top_right),
      .bottom_left_i (p_beat_q.info.bottom_left),
      .sample_en_i   (s_valid_q),
      .sample_level_i(s_beat_q.info.pass.level),
      .corner_i      (s_beat_q.info.corner),
      .dc_value_i    (s_beat_q.info.dc_value),
      .sample_o      (sample)
  );

  // ===========================================================================
  // Originals
  // ===========================================================================

  // Words arrive in beat order up to a pass ahead of their beat and wait in
  // a small buffer. A word that arrives in its own tap stage bypasses it.
  localparam int unsigned OrigPtrWidth = $clog2(OrigDepth);

  typedef logic [OrigPtrWidth-1:0] orig_ptr_t;

  dy_md_rsp_t [ OrigDepth-1:0] orig_buf_q;
  orig_ptr_t                   orig_wr_q;
  orig_ptr_t                   orig_rd_q;
  logic       [OrigPtrWidth:0] orig_count_q;
  dy_md_rsp_t                  orig_word;
  dy_md_rsp_t                  orig_p_q;
  dy_md_rsp_t                  orig_s_q;
  dy_md_rsp_t                  orig_r_q;

  assign md_use    = m_valid_q && m_beat_q.info.rmd;
  assign orig_word = (orig_count_q == '0) ? md_rsp_i : orig_buf_q[orig_rd_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      orig_wr_q    <= '0;
      orig_rd_q    <= '0;
      orig_count_q <= '0;
    end else begin
      if (md_rsp_valid_i) begin
        orig_wr_q <= (32'(orig_wr_q) == OrigDepth - 1) ? '0 : orig_wr_q + 1'b1;
      end
      if (md_use) begin
        orig_rd_q <= (32'(orig_rd_q) == OrigDepth - 1) ? '0 : orig_rd_q + 1'b1;
      end
      orig_count_q <= orig_count_q + (OrigPtrWidth + 1)'(md_rsp_valid_i)
                    - (OrigPtrWidth + 1)'(md_use);
    end
  end

  always_ff @(posedge clk_i) begin
    if (md_rsp_valid_i) begin
      orig_buf_q[orig_wr_q] <= md_rsp_i;
    end
    if (md_use) begin
      orig_p_q <= orig_word;
    end
    if (p_valid_q && p_beat_q.info.rmd) begin
      orig_s_q <= orig_p_q;
    end
    if (s_valid_q && s_beat_q.info.rmd) begin
      orig_r_q <= orig_s_q;
    end
  end

  // ===========================================================================
  // Residual and SATD
  // ===========================================================================

  residual_t [NumLanes-1:0] residual;
  satd_tag_t                satd_in_tag;
  satd_tag_t                satd_tag;
  // Only the accumulator fields of the next tag are read
  /* verilator lint_off UNUSEDSIGNAL */
  satd_tag_t                satd_tag_next;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                     satd_valid;
  dy_satd_t  [         1:0] satd;
  dy_satd_t  [         1:0] satd_bias;

  always_comb begin
    for (int lane = 0; lane < NumLanes; lane++) begin
      int unsigned position;
      position = lane;
      if (r_beat_q.info.shape == ShapeQuad) begin
        position = 8 * ((lane % 16) / 4) + 4 * int'(r_beat_q.info.pass.x4[0]) + lane % 4;
      end
      residual[lane] = '0;
      if (r_beat_q.info.rmd) begin
        residual[lane] = residual_t'(orig_r_q.samples[position]) - residual_t'(sample[lane]);
      end
    end

    satd_in_tag.pass       = r_beat_q.info.pass;
    satd_in_tag.rmd        = r_beat_q.info.rmd;
    satd_in_tag.quad       = r_beat_q.info.quad;
    satd_in_tag.second     = r_beat_q.info.second;
    satd_in_tag.accumulate = r_beat_q.info.rmd && (r_beat_q.info.quad || r_beat_q.bottom);
    satd_in_tag.add_rate   = r_beat_q.add_rate;
    satd_in_tag.last       = r_beat_q.last;
    satd_in_tag.mode       = r_beat_q.info.mode;
    satd_in_tag.rate       = r_beat_q.info.rate[0];
    satd_in_tag.mpm        = r_beat_q.info.mpm;
    satd_in_tag.num        = r_beat_q.info.num;

    // 4x4 RMD costs leave the SATD with their rates added
    for (int h = 0; h < 2; h++) begin
      satd_bias[h] = dy_satd_t'(1);
      if (r_beat_q.info.quad) begin
        satd_bias[h] = dy_satd_t'({r_beat_q.info.rate[h], 1'b1});
      end
    end
  end

  dy_satd #(
      .tag_t        (satd_tag_t),
      .ResidualWidth(ResidualWidth)
  ) u_satd (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .valid_i   (r_valid_q),
      .quad_i    (r_beat_q.info.shape == ShapeQuad || !r_beat_q.info.rmd),
      .bottom_i  (r_beat_q.bottom),
      .bias_i    (satd_bias),
      .tag_i     (satd_in_tag),
      .residual_i(residual),
      .valid_o   (satd_valid),
      .tag_o     (satd_tag),
      .tag_next_o(satd_tag_next),
      .satd_o    (satd)
  );

  // ===========================================================================
  // Prediction writes
  // ===========================================================================

  // pass_done leaves six cycles after the last beat enters this FIFO, and the
  // FIFO holds at most five writes, so pass_done never overtakes a write of
  // its own pass. Lengthening this path or deepening the FIFO breaks that.
  // A 4x4 pass leaves as one write, list entry cand in lanes 0..15 and
  // cand + 1 in lanes 16..31.
  dy_pred_wr_t       out_in;
  logic              out_push;
  logic              out_ready;
  logic        [2:0] out_count;

  always_comb begin
    out_in.tile    = r_beat_q.info.pass.tile;
    out_in.kind    = r_beat_q.info.pass.kind;
    out_in.level   = r_beat_q.info.pass.level;
    out_in.plane   = (r_beat_q.info.pass.kind == PassChroma) ? r_beat_q.info.pass.plane : PlaneY;
    out_in.cand    = r_beat_q.info.pass.cand;
    out_in.beat    = r_beat_q.wr_beat;
    out_in.pair    = r_beat_q.pair;
    out_in.samples = sample;
    if (r_beat_q.info.shape == ShapeQuad && !r_beat_q.pair) begin
      out_in.samples[NumLanes-1:HalfLanes] = '0;
    end
  end

  assign out_push = r_valid_q && r_beat_q.push;

  dy_fifo #(
      .data_t(dy_pred_wr_t),
      .Depth (OutDepth)
  ) u_out_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (out_push),
      .in_ready_o (out_ready),
      .in_data_i  (out_in),
      .out_valid_o(pred_wr_valid_o),
      .out_ready_i(pred_wr_valid_o),
      .out_data_o (pred_wr_o),
      .count_o    (out_count)
  );

  // ===========================================================================
  // Cost accumulators and shortlist
  // ===========================================================================

  dy_pred_short #(
      .Cfg      (Cfg),
      .RateWidth(RateWidth)
  ) u_short (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .block_valid_i     (satd_valid),
      .block_pass_i      (satd_tag.pass),
      .block_rmd_i       (satd_tag.rmd),
      .block_quad_i      (satd_tag.quad),
      .block_second_i    (satd_tag.second),
      .block_accumulate_i(satd_tag.accumulate),
      .block_add_rate_i  (satd_tag.add_rate),
      .block_last_i      (satd_tag.last),
      .block_mode_i      (satd_tag.mode),
      .block_rate_i      (satd_tag.rate),
      .block_mpm_i       (satd_tag.mpm),
      .block_num_i       (satd_tag.num),
      .satd_i            (satd),
      .next_tile_i       (satd_tag_next.pass.tile),
      .next_level_i      (satd_tag_next.pass.level),
      .next_cand_i       (satd_tag_next.pass.cand),
      .rmd_valid_o       (rmd_valid_o),
      .rmd_o             (rmd_o),
      .pass_done_valid_o (pass_done_valid_o),
      .pass_done_o       (pass_done_o)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // verilog_format: off
`ifndef SYNTHESIS
  a_pass_stable : assert property (@(posedge clk_i) disable iff (!rst_ni)
    pass_valid_i && !pass_ready_o |=> pass_valid_i && $stable(pass_i));
  a_ctx_room : assert property (@(posedge clk_i) disable iff (!rst_ni)
    ctx_push |-> ctx_ready);
  a_md_answer : assert property (@(posedge clk_i) disable iff (!rst_ni)
    md_use |-> orig_count_q != '0 || md_rsp_valid_i);
  a_orig_bound : assert property (@(posedge clk_i) disable iff (!rst_ni)
    32'(orig_count_q) <= OrigDepth);
  a_out_room : assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_push |-> out_ready);
  a_list_entry : assert property (@(posedge clk_i) disable iff (!rst_ni)
    build_valid_q && ctx_in.info.rmd |-> build_pass_q.cand < ref_rsp_i.cand.num);
  a_list_length : assert property (@(posedge clk_i) disable iff (!rst_ni)
    build_valid_q && ctx_in.info.rmd |-> ref_rsp_i.cand.num <= 3'(MaxCand)
                                     && 32'(ref_rsp_i.cand.num) >= NumRdoCand);
  a_out_bound : assert property (@(posedge clk_i) disable iff (!rst_ni)
    32'(out_count) <= OutDepth - 1);

  // A second write for cand + 1 would carry an odd list index
  a_quad_one_write : assert property (@(posedge clk_i) disable iff (!rst_ni)
    pred_wr_valid_o && pred_wr_o.kind == PassRmd && pred_wr_o.level == Level4
      |-> !pred_wr_o.cand[0] && pred_wr_o.beat == '0);
  a_pair_quad : assert property (@(posedge clk_i) disable iff (!rst_ni)
    pred_wr_valid_o && pred_wr_o.pair |-> pred_wr_o.kind == PassRmd && pred_wr_o.level == Level4);
  a_quad_pass_one_beat : assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_push && r_beat_q.info.quad |-> r_beat_q.last);

  // Writes pushed up to the last beat of each pass, checked at its pass_done
  int unsigned writes_in;
  int unsigned writes_out;
  int unsigned writes_at_last[$];
  int unsigned writes_now;

  assign writes_now = writes_in + (out_push ? 1 : 0);

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      writes_in  <= 0;
      writes_out <= 0;
      writes_at_last.delete();
    end else begin
      writes_in  <= writes_now;
      writes_out <= writes_out + (pred_wr_valid_o ? 1 : 0);
      if (r_valid_q && r_beat_q.last) begin
        writes_at_last.push_back(writes_now);
      end
      if (pass_done_valid_o) begin
        void'(writes_at_last.pop_front());
      end
    end
  end

  a_done_after_writes : assert property (@(posedge clk_i) disable iff (!rst_ni)
    pass_done_valid_o |-> writes_at_last.size() > 0 && writes_out >= writes_at_last[0]);
`endif
// verilog_format: on

endmodule
