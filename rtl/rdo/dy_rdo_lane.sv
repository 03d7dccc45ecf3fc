// =============================================================================
// dy_rdo_lane.sv : one in-order RDO lane with its buffers
// =============================================================================

module dy_rdo_lane
  import dy_pkg::*;
  import dy_rdo_pkg::*;
#(
    parameter  dy_cfg_t     Cfg       = DyCfg10bit,
    parameter  bit          LargeLane = 1'b0,
    localparam int unsigned MaxLog2n  = LargeLane ? 5 : 3
) (
    input logic clk_i,
    input logic rst_ni,

    input dy_weights_t weights_i,

    input logic        pred_wr_valid_i,
    input dy_pred_wr_t pred_wr_i,

    input  logic        req_valid_i,
    output logic        req_ready_o,
    input  dy_rdo_job_t req_i,

    output logic             orig_req_valid_o,
    output dy_rdo_orig_req_t orig_req_o,
    input  dy_rdo_orig_rsp_t orig_rsp_i,

    output logic         data_valid_o,
    output dy_rdo_data_t data_o,

    output logic        rsp_valid_o,
    output dy_rdo_rsp_t rsp_o
);

  localparam int unsigned BitDepth = Cfg.BitDepth;
  localparam int unsigned NumRdoCand = Cfg.NumRdoCand;
  localparam int unsigned MaxN = 1 << MaxLog2n;
  localparam int unsigned MaxBlocks = MaxN / 4;
  localparam int unsigned HalfDepth = MaxBlocks * MaxBlocks;
  // Slots are sized so that a lane runs back-to-back TUs of its largest size
  // at one beat per cycle. A slot lives from its first write to its last
  // read: a 32x32 TU holds a first-buffer slot about 145 cycles, a
  // second-buffer slot about 180 and a side slot about 255, and an 8x8 TU
  // about 25, 50 and 65.
  localparam int unsigned T1Slots = LargeLane ? 3 : 8;
  localparam int unsigned T2Slots = LargeLane ? 3 : 16;
  localparam int unsigned SideSlots = LargeLane ? 5 : 20;
  localparam int unsigned T1SlotWidth = $clog2(T1Slots);
  localparam int unsigned T2SlotWidth = $clog2(T2Slots);
  localparam int unsigned SideSlotWidth = $clog2(SideSlots + 1);
  localparam int unsigned T1Depth = T1Slots * HalfDepth;
  localparam int unsigned T1AddrWidth = $clog2(T1Depth);
  localparam int unsigned BufDepth = T2Slots * HalfDepth;
  localparam int unsigned BufAddrWidth = $clog2(BufDepth);
  localparam int unsigned SideDepth = SideSlots * HalfDepth;
  localparam int unsigned SideAddrWidth = $clog2(SideDepth);
  localparam int unsigned SideWordWidth = 2 * LaneSamples * BitDepth;
  localparam int unsigned PredWordWidth = PredSamples * BitDepth;
  localparam int unsigned BlockWidth = BlkSize * CoefWidth;
  localparam int unsigned BeatPlanDepth = FastBeatDelay + 1;
  localparam int unsigned RspPlanDepth = FastRspDelay + 1;

  // ===========================================================================
  // Prediction buffer map
  // ===========================================================================

  // Small lane: luma 4x4 and 8x8 list entries, chroma 4x4 candidates.
  // Large lane: luma 16x16 and 32x32 RDO slots, chroma 8x8 and 16x16 candidates.
  // A 4x4 word holds list entries 2k and 2k + 1 in samples 0..15 and 16..31,
  // so a 4x4 pass writes both in one beat.
  localparam int unsigned SmallL0Pairs = 4;
  localparam int unsigned SmallL0Base = 0;
  localparam int unsigned SmallL1Base = NumTiles * SmallL0Pairs;
  localparam int unsigned SmallChBase = SmallL1Base + NumTiles * 8 * 2;
  localparam int unsigned SmallDepth = SmallChBase + NumTiles * 4;
  localparam int unsigned LargeL2Base = 0;
  localparam int unsigned LargeL3Base = NumTiles * NumRdoCand * 8;
  localparam int unsigned LargeChBase = LargeL3Base + NumTiles * NumRdoCand * 32;
  localparam int unsigned LargeDepth = LargeChBase + NumTiles * 4 * 8;
  localparam int unsigned PredDepth = LargeLane ? LargeDepth : SmallDepth;
  localparam int unsigned PredAddrWidth = $clog2(PredDepth);

  typedef logic [PredAddrWidth-1:0] pred_addr_t;

  function automatic logic pred_slot_base(input dy_pass_kind_e kind, input dy_level_t level,
                                          input dy_plane_e plane, input dy_tile_t tile,
                                          input dy_cand_idx_t cand, output pred_addr_t base);
    int   chroma_slot;
    logic hit;
    chroma_slot = int'(tile) * 4 + ((plane == PlaneCr) ? 2 : 0) + int'(cand[0]);
    base        = '0;
    hit         = 1'b0;
    if (!LargeLane) begin
      if (kind == PassRmd && level == Level4) begin
        base = pred_addr_t'(SmallL0Base + int'(tile) * SmallL0Pairs + int'(cand[2:1]));
        hit  = 1'b1;
      end
      if (kind == PassRmd && level == Level8) begin
        base = pred_addr_t'(SmallL1Base + (int'(tile) * 8 + int'(cand)) * 2);
        hit  = 1'b1;
      end
      if (kind == PassChroma && level == Level4) begin
        base = pred_addr_t'(SmallChBase + chroma_slot);
        hit  = 1'b1;
      end
    end else begin
      if (kind == PassRdo && level == Level16) begin
        base = pred_addr_t'(LargeL2Base + (int'(tile) * NumRdoCand + int'(cand)) * 8);
        hit  = 1'b1;
      end
      if (kind == PassRdo && level == Level32) begin
        base = pred_addr_t'(LargeL3Base + (int'(tile) * NumRdoCand + int'(cand)) * 32);
        hit  = 1'b1;
      end
      if (kind == PassChroma && (level == Level8 || level == Level16)) begin
        base = pred_addr_t'(LargeChBase + chroma_slot * 8);
        hit  = 1'b1;
      end
    end
    return hit;
  endfunction

  // ===========================================================================
  // Prediction buffer
  // ===========================================================================

  pred_addr_t                     pred_wr_base;
  logic                           pred_wr_hit;
  logic       [PredWordWidth-1:0] pred_wdata;
  logic                           pred_re;
  pred_addr_t                     pred_raddr;
  logic       [PredWordWidth-1:0] pred_rdata;
  logic                           load_pred_re;
  pred_addr_t                     load_pred_raddr;

  always_comb begin
    pred_wr_hit = pred_slot_base(pred_wr_i.kind, pred_wr_i.level, pred_wr_i.plane, pred_wr_i.tile,
                                 pred_wr_i.cand, pred_wr_base);
    for (int idx = 0; idx < PredSamples; idx++) begin
      pred_wdata[idx*BitDepth+:BitDepth] = pred_wr_i.samples[idx][BitDepth-1:0];
    end
  end

  dy_ram_1r1w #(
      .Depth(PredDepth),
      .Width(PredWordWidth)
  ) u_pred_ram (
      .clk_i  (clk_i),
      .we_i   (pred_wr_valid_i && pred_wr_hit),
      .waddr_i(pred_wr_base + pred_addr_t'(pred_wr_i.beat)),
      .wdata_i(pred_wdata),
      .re_i   (pred_re),
      .raddr_i(pred_raddr),
      .rdata_o(pred_rdata)
  );

  // ===========================================================================
  // 4x4 fast path
  // ===========================================================================

  // Small-lane 4x4 TUs take the fast path, every other TU the buffered stages
  logic                                 to_fast;
  logic                                 slow_req_ready;
  logic                                 fast_req_ready;
  logic                                 fast_pending;
  logic                                 fast_issue;
  // Only the tags and prediction slot of the issued job are read here
  /* verilator lint_off UNUSEDSIGNAL */
  dy_rdo_job_t                          fast_job;
  /* verilator lint_on UNUSEDSIGNAL */
  pred_addr_t                           fast_base;
  logic                                 fast_base_hit;
  logic                                 load_orig_valid;
  dy_rdo_orig_req_t                     load_orig_req;
  logic                                 slow_data_valid;
  dy_rdo_data_t                         slow_data;
  logic                                 slow_rsp_valid;
  dy_rdo_rsp_t                          slow_rsp;
  logic                                 fast_data_valid;
  dy_rdo_data_t                         fast_data;
  logic                                 fast_rsp_valid;
  dy_rdo_rsp_t                          fast_rsp;
  // The large lane has no fast path to read the schedule
  /* verilator lint_off UNUSEDSIGNAL */
  logic             [BeatPlanDepth-1:0] beat_plan;
  logic             [ RspPlanDepth-1:0] rsp_plan;
  /* verilator lint_on UNUSEDSIGNAL */

  assign to_fast     = !LargeLane && req_i.log2n == 4'd2;
  assign req_ready_o = to_fast ? fast_req_ready : slow_req_ready;

  always_comb begin
    fast_base_hit = pred_slot_base(
      (fast_job.req.plane == PlaneY) ? PassRmd : PassChroma,
      Level4,
      fast_job.req.plane,
      fast_job.req.tile,
      fast_job.req.pred_slot,
      fast_base
    );
  end

  if (!LargeLane) begin : gen_fast
    dy_rdo_fast #(
        .Cfg(Cfg)
    ) u_fast (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .weights_i    (weights_i),
        .req_valid_i  (req_valid_i && to_fast),
        .req_ready_o  (fast_req_ready),
        .req_i        (req_i),
        .pending_o    (fast_pending),
        .shared_busy_i(load_orig_valid),
        .beat_taken_i (beat_plan[FastBeatDelay]),
        .rsp_taken_i  (rsp_plan[FastRspDelay]),
        .issue_o      (fast_issue),
        .issue_job_o  (fast_job),
        .pred_rdata_i (pred_rdata),
        .orig_rsp_i   (orig_rsp_i),
        .data_valid_o (fast_data_valid),
        .data_o       (fast_data),
        .rsp_valid_o  (fast_rsp_valid),
        .rsp_o        (fast_rsp)
    );
  end else begin : gen_no_fast
    assign fast_req_ready  = 1'b0;
    assign fast_pending    = 1'b0;
    assign fast_issue      = 1'b0;
    assign fast_job        = '0;
    assign fast_data_valid = 1'b0;
    assign fast_data       = '0;
    assign fast_rsp_valid  = 1'b0;
    assign fast_rsp        = '0;
  end

  // The buffered stages read only while their load is busy, and the fast
  // path issues only outside those cycles
  assign pred_re = load_pred_re || fast_issue;
  assign pred_raddr = fast_issue ? fast_base : load_pred_raddr;
  assign orig_req_valid_o = load_orig_valid || fast_issue;
  always_comb begin
    orig_req_o = load_orig_req;
    if (fast_issue) begin
      orig_req_o.tile  = fast_job.req.tile;
      orig_req_o.plane = fast_job.req.plane;
      orig_req_o.x4    = fast_job.req.x4;
      orig_req_o.y4    = fast_job.req.y4;
    end
  end

  assign data_valid_o = slow_data_valid || fast_data_valid;
  assign data_o = fast_data_valid ? fast_data : slow_data;
  assign rsp_valid_o = slow_rsp_valid || fast_rsp_valid;
  assign rsp_o = fast_rsp_valid ? fast_rsp : slow_rsp;

  // ===========================================================================
  // Request queue and buffer ownership
  // ===========================================================================

  logic                     job_valid;
  dy_rdo_job_t              job_head;
  logic        [       1:0] req_count;
  logic                     load_start;
  logic        [MaxLog2n:2] load_size_ready;
  logic                     load_ready;
  pred_addr_t               load_base;
  logic                     load_base_hit;

  dy_fifo #(
      .data_t(dy_rdo_job_t),
      .Depth (2)
  ) u_req_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (req_valid_i && !to_fast),
      .in_ready_o (slow_req_ready),
      .in_data_i  (req_i),
      .out_valid_o(job_valid),
      .out_ready_i(load_start),
      .out_data_o (job_head),
      .count_o    (req_count)
  );

  dy_pass_kind_e head_kind;
  logic          load_upper;

  assign head_kind = (job_head.req.plane != PlaneY) ? PassChroma :
                     (job_head.req.level <= Level8) ? PassRmd : PassRdo;
  assign load_upper = !LargeLane && head_kind == PassRmd && job_head.req.level == Level4 &&
                      job_head.req.pred_slot[0];

  always_comb begin
    load_base_hit = pred_slot_base(
      head_kind,
      job_head.req.level,
      job_head.req.plane,
      job_head.req.tile,
      job_head.req.pred_slot,
      load_base
    );
  end

  logic          [      T1Slots-1:0] t1_busy_q;
  logic          [      T1Slots-1:0] t1_full_q;
  logic          [  T1SlotWidth-1:0] t1_wr_q;
  logic          [  T1SlotWidth-1:0] t1_rd_q;
  logic          [      T2Slots-1:0] t2_busy_q;
  logic          [      T2Slots-1:0] t2_full_q;
  logic          [      T2Slots-1:0] rate_ok_q;
  logic          [  T2SlotWidth-1:0] t2_wr_q;
  logic          [  T2SlotWidth-1:0] t2_rd_q;
  dy_side_slot_t                     side_wr_q;
  logic          [SideSlotWidth-1:0] side_count_q;
  dy_rdo_job_t                       job1_q         [T1Slots];
  dy_rdo_job_t                       job2_q         [T2Slots];
  dy_rdo_rate_t                      rate_q         [T2Slots];
  dy_rdo_job_t                       load_job;

  logic                              col_start;
  logic                              col_ready;
  logic                              out_start;
  logic                              out_ready;
  logic                              t1_done;
  logic          [  T1SlotWidth-1:0] t1_done_half;
  logic                              t1_free;
  logic          [  T1SlotWidth-1:0] t1_free_half;
  logic                              t2_done;
  logic          [  T2SlotWidth-1:0] t2_done_half;
  logic                              rate_valid;
  logic          [  T2SlotWidth-1:0] rate_half;
  dy_rdo_rate_t                      rate;
  logic                              side_free;
  logic                              half_free;
  logic          [  T2SlotWidth-1:0] half_free_half;

  function automatic logic [T1SlotWidth-1:0] next_t1(input logic [T1SlotWidth-1:0] slot);
    return (32'(slot) == T1Slots - 1) ? '0 : slot + 1'b1;
  endfunction

  function automatic logic [T2SlotWidth-1:0] next_t2(input logic [T2SlotWidth-1:0] slot);
    return (32'(slot) == T2Slots - 1) ? '0 : slot + 1'b1;
  endfunction

  always_comb begin
    load_ready = 1'b0;
    for (int size = 2; size <= int'(MaxLog2n); size++) begin
      if (int'(job_head.log2n) == size) begin
        load_ready = load_size_ready[size];
      end
    end
  end

  // A waiting 4x4 holds back the next load, so that it finds the shared
  // reads free
  assign load_start = job_valid && load_ready && !t1_busy_q[t1_wr_q] &&
                      (side_count_q < SideSlotWidth'(SideSlots)) && !fast_pending;
  logic t1_ready;
  logic t2_ready;

  // A stage may start in the cycle its buffer half fills, because the last
  // block written is read a cycle later. Output also needs the rate in place.
  assign t1_ready = t1_full_q[t1_rd_q] || (t1_done && t1_done_half == t1_rd_q);
  assign t2_ready  = t2_full_q[t2_rd_q] ||
                     (t2_done && t2_done_half == t2_rd_q && rate_ok_q[t2_rd_q]);
  assign col_start = col_ready && t1_ready && !t2_busy_q[t2_wr_q];
  assign out_start = out_ready && t2_ready;

  always_comb begin
    load_job           = job_head;
    load_job.side_slot = side_wr_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      t1_busy_q    <= '0;
      t1_full_q    <= '0;
      t1_wr_q      <= '0;
      t1_rd_q      <= '0;
      t2_busy_q    <= '0;
      t2_full_q    <= '0;
      rate_ok_q    <= '0;
      t2_wr_q      <= '0;
      t2_rd_q      <= '0;
      side_wr_q    <= '0;
      side_count_q <= '0;
    end else begin
      if (load_start) begin
        t1_busy_q[t1_wr_q] <= 1'b1;
        t1_wr_q            <= next_t1(t1_wr_q);
        side_wr_q          <= (side_wr_q == 5'(SideSlots - 1)) ? '0 : side_wr_q + 1'b1;
      end
      if (t1_done) begin
        t1_full_q[t1_done_half] <= 1'b1;
      end
      if (col_start) begin
        t1_full_q[t1_rd_q] <= 1'b0;
        t1_rd_q            <= next_t1(t1_rd_q);
        t2_busy_q[t2_wr_q] <= 1'b1;
        t2_wr_q            <= next_t2(t2_wr_q);
      end
      if (t1_free) begin
        t1_busy_q[t1_free_half] <= 1'b0;
      end
      if (rate_valid) begin
        rate_ok_q[rate_half] <= 1'b1;
      end
      if (t2_done) begin
        t2_full_q[t2_done_half] <= 1'b1;
      end
      if (out_start) begin
        t2_full_q[t2_rd_q] <= 1'b0;
        rate_ok_q[t2_rd_q] <= 1'b0;
        t2_rd_q            <= next_t2(t2_rd_q);
      end
      if (half_free) begin
        t2_busy_q[half_free_half] <= 1'b0;
      end
      side_count_q <= side_count_q + SideSlotWidth'(load_start) - SideSlotWidth'(side_free);
    end
  end

  always_ff @(posedge clk_i) begin
    if (load_start) begin
      job1_q[t1_wr_q] <= load_job;
    end
    if (col_start) begin
      job2_q[t2_wr_q] <= job1_q[t1_rd_q];
    end
    if (rate_valid) begin
      rate_q[rate_half] <= rate;
    end
  end

  // ===========================================================================
  // Lane buffers
  // ===========================================================================

  logic                     t1_we;
  logic [  T1AddrWidth-1:0] t1_waddr;
  logic [   BlockWidth-1:0] t1_wdata;
  logic                     t1_re;
  logic [  T1AddrWidth-1:0] t1_raddr;
  logic [   BlockWidth-1:0] t1_rdata;
  logic                     t2_we;
  logic [ BufAddrWidth-1:0] t2_waddr;
  logic [   BlockWidth-1:0] t2_wdata;
  logic                     t2_re;
  logic [ BufAddrWidth-1:0] t2_raddr;
  logic [   BlockWidth-1:0] t2_rdata;
  logic                     coef_we;
  logic [ BufAddrWidth-1:0] coef_waddr;
  logic [   BlockWidth-1:0] coef_wdata;
  logic                     coef_re;
  logic [ BufAddrWidth-1:0] coef_raddr;
  logic [   BlockWidth-1:0] coef_rdata;
  logic                     side_we;
  logic [SideAddrWidth-1:0] side_waddr;
  logic [SideWordWidth-1:0] side_wdata;
  logic                     side_re;
  logic [SideAddrWidth-1:0] side_raddr;
  logic [SideWordWidth-1:0] side_rdata;

  dy_ram_1r1w #(
      .Depth(T1Depth),
      .Width(BlockWidth)
  ) u_t1_ram (
      .clk_i  (clk_i),
      .we_i   (t1_we),
      .waddr_i(t1_waddr),
      .wdata_i(t1_wdata),
      .re_i   (t1_re),
      .raddr_i(t1_raddr),
      .rdata_o(t1_rdata)
  );

  dy_ram_1r1w #(
      .Depth(BufDepth),
      .Width(BlockWidth)
  ) u_t2_ram (
      .clk_i  (clk_i),
      .we_i   (t2_we),
      .waddr_i(t2_waddr),
      .wdata_i(t2_wdata),
      .re_i   (t2_re),
      .raddr_i(t2_raddr),
      .rdata_o(t2_rdata)
  );

  dy_ram_1r1w #(
      .Depth(BufDepth),
      .Width(BlockWidth)
  ) u_coef_ram (
      .clk_i  (clk_i),
      .we_i   (coef_we),
      .waddr_i(coef_waddr),
      .wdata_i(coef_wdata),
      .re_i   (coef_re),
      .raddr_i(coef_raddr),
      .rdata_o(coef_rdata)
  );

  dy_ram_1r1w #(
      .Depth(SideDepth),
      .Width(SideWordWidth)
  ) u_side_ram (
      .clk_i  (clk_i),
      .we_i   (side_we),
      .waddr_i(side_waddr),
      .wdata_i(side_wdata),
      .re_i   (side_re),
      .raddr_i(side_raddr),
      .rdata_o(side_rdata)
  );

  // ===========================================================================
  // Stages
  // ===========================================================================

  dy_rdo_load #(
      .Cfg      (Cfg),
      .MaxLog2n (MaxLog2n),
      .PredDepth(PredDepth),
      .SideDepth(SideDepth),
      .T1Slots  (T1Slots)
  ) u_load (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .start_i         (load_start),
      .ready_o         (load_size_ready),
      .job_i           (load_job),
      .slot_i          (t1_wr_q),
      .pred_base_i     (load_base),
      .pred_upper_i    (load_upper),
      .pred_re_o       (load_pred_re),
      .pred_raddr_o    (load_pred_raddr),
      .pred_rdata_i    (pred_rdata),
      .orig_req_valid_o(load_orig_valid),
      .orig_req_o      (load_orig_req),
      .orig_rsp_i      (orig_rsp_i),
      .t1_we_o         (t1_we),
      .t1_waddr_o      (t1_waddr),
      .t1_wdata_o      (t1_wdata),
      .t1_done_o       (t1_done),
      .t1_done_slot_o  (t1_done_half),
      .side_we_o       (side_we),
      .side_waddr_o    (side_waddr),
      .side_wdata_o    (side_wdata)
  );

  dy_rdo_col #(
      .Cfg     (Cfg),
      .MaxLog2n(MaxLog2n),
      .T1Slots (T1Slots),
      .T2Slots (T2Slots)
  ) u_col (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .weights_i     (weights_i),
      .start_i       (col_start),
      .ready_o       (col_ready),
      .job_i         (job1_q[t1_rd_q]),
      .t1_half_i     (t1_rd_q),
      .t2_half_i     (t2_wr_q),
      .t1_re_o       (t1_re),
      .t1_raddr_o    (t1_raddr),
      .t1_rdata_i    (t1_rdata),
      .t1_free_o     (t1_free),
      .t1_free_half_o(t1_free_half),
      .coef_we_o     (coef_we),
      .coef_waddr_o  (coef_waddr),
      .coef_wdata_o  (coef_wdata),
      .t2_we_o       (t2_we),
      .t2_waddr_o    (t2_waddr),
      .t2_wdata_o    (t2_wdata),
      .t2_done_o     (t2_done),
      .t2_done_half_o(t2_done_half),
      .rate_valid_o  (rate_valid),
      .rate_half_o   (rate_half),
      .rate_o        (rate)
  );

  // ===========================================================================
  // Inverse row transform and results
  // ===========================================================================

  // An out entry lives from its start to its response, about 20 cycles, so
  // the small lane keeps more of them for back-to-back 4x4 and 8x8 TUs.
  localparam int unsigned OutEntries = LargeLane ? 8 : 16;

  dy_rdo_out #(
      .Cfg          (Cfg),
      .MaxLog2n     (MaxLog2n),
      .SideDepth    (SideDepth),
      .T2Slots      (T2Slots),
      .NumEntries   (OutEntries),
      .BeatPlanDepth(BeatPlanDepth),
      .RspPlanDepth (RspPlanDepth)
  ) u_out (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .start_i         (out_start),
      .ready_o         (out_ready),
      .job_i           (job2_q[t2_rd_q]),
      .rate_i          (rate_q[t2_rd_q]),
      .half_i          (t2_rd_q),
      .t2_re_o         (t2_re),
      .t2_raddr_o      (t2_raddr),
      .t2_rdata_i      (t2_rdata),
      .side_re_o       (side_re),
      .side_raddr_o    (side_raddr),
      .side_rdata_i    (side_rdata),
      .side_free_o     (side_free),
      .coef_re_o       (coef_re),
      .coef_raddr_o    (coef_raddr),
      .coef_rdata_i    (coef_rdata),
      .half_free_o     (half_free),
      .half_free_half_o(half_free_half),
      .data_valid_o    (slow_data_valid),
      .data_o          (slow_data),
      .rsp_valid_o     (slow_rsp_valid),
      .rsp_o           (slow_rsp),
      .beat_plan_o     (beat_plan),
      .rsp_plan_o      (rsp_plan)
  );

`ifndef SYNTHESIS
  a_pred_slot_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) job_valid |-> load_base_hit);
  a_rate_before_t2 :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                                       t2_done |-> rate_ok_q[t2_done_half] ||
                                       (rate_valid && rate_half == t2_done_half));
  a_side_no_under :
  assert property (@(posedge clk_i) disable iff (!rst_ni) side_free |-> side_count_q != '0);
  a_req_fifo_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_count <= 2'd2);
  a_t1_done_owned :
  assert property (@(posedge clk_i) disable iff (!rst_ni) t1_done |-> t1_busy_q[t1_done_half]);
  a_half_free_owned :
  assert property (@(posedge clk_i) disable iff (!rst_ni) half_free |-> t2_busy_q[half_free_half]);
  // A 4x4 word is written whole, so it must come from one pass with an even list index
  a_quad_write_even :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                                       pred_wr_valid_i && pred_wr_i.kind == PassRmd &&
                                       pred_wr_i.level == Level4 |->
                                       !pred_wr_i.cand[0] && pred_wr_i.beat == '0);
  a_fast_read_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fast_issue |-> !load_orig_valid);
  a_fast_pred_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fast_issue |-> fast_base_hit);
  a_fast_beat_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(fast_data_valid && slow_data_valid));
  a_fast_rsp_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(fast_rsp_valid && slow_rsp_valid));
  a_slow_not_quad :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                                       load_start |-> LargeLane || job_head.log2n == 4'd3);
  a_pair_write_quad :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                                       pred_wr_valid_i && pred_wr_i.pair |->
                                       pred_wr_i.kind == PassRmd && pred_wr_i.level == Level4);
`endif

endmodule
