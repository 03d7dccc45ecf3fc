// =============================================================================
// dy_rdo_out.sv : inverse row transform, recon, SSE and beats
// =============================================================================

module dy_rdo_out
  import dy_pkg::*;
  import dy_rdo_pkg::*;
#(
    parameter  dy_cfg_t     Cfg           = DyCfg10bit,
    parameter  int unsigned MaxLog2n      = 5,
    parameter  int unsigned SideDepth     = 64,
    parameter  int unsigned T2Slots       = 2,
    parameter  int unsigned NumEntries    = 8,
    parameter  int unsigned BeatPlanDepth = 1,
    parameter  int unsigned RspPlanDepth  = 1,
    localparam int unsigned BitDepth      = Cfg.BitDepth,
    localparam int unsigned MaxN          = 1 << MaxLog2n,
    localparam int unsigned MaxBlocks     = MaxN / 4,
    localparam int unsigned HalfDepth     = MaxBlocks * MaxBlocks,
    localparam int unsigned SlotWidth     = $clog2(T2Slots),
    localparam int unsigned BufAddrWidth  = $clog2(T2Slots * HalfDepth),
    localparam int unsigned SideAddrWidth = $clog2(SideDepth),
    localparam int unsigned SideWordWidth = 2 * LaneSamples * BitDepth
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic                         start_i,
    output logic                         ready_o,
    input  dy_rdo_job_t                  job_i,
    input  dy_rdo_rate_t                 rate_i,
    input  logic         [SlotWidth-1:0] half_i,

    output logic                                   t2_re_o,
    output logic [BufAddrWidth-1:0]                t2_raddr_o,
    input  logic [     BlkSize-1:0][CoefWidth-1:0] t2_rdata_i,

    output logic                     side_re_o,
    output logic [SideAddrWidth-1:0] side_raddr_o,
    input  logic [SideWordWidth-1:0] side_rdata_i,
    output logic                     side_free_o,

    output logic                                   coef_re_o,
    output logic [BufAddrWidth-1:0]                coef_raddr_o,
    input  logic [     BlkSize-1:0][CoefWidth-1:0] coef_rdata_i,
    output logic                                   half_free_o,
    output logic [   SlotWidth-1:0]                half_free_half_o,

    output logic         data_valid_o,
    output dy_rdo_data_t data_o,

    output logic        rsp_valid_o,
    output dy_rdo_rsp_t rsp_o,

    // Beats and responses already scheduled, bit j for j cycles from now
    output logic [BeatPlanDepth-1:0] beat_plan_o,
    output logic [ RspPlanDepth-1:0] rsp_plan_o
);

  localparam int unsigned IndexWidth = (MaxBlocks > 1) ? $clog2(MaxBlocks) : 1;
  localparam int unsigned BeatWidth = 6;
  localparam int unsigned XformLatency = xform_latency(MaxLog2n);
  localparam int unsigned DelayOut = MaxBlocks + XformLatency;
  localparam int unsigned PushDelay = DelayOut + 2;
  localparam int unsigned SlotStages = PushDelay + 5;
  localparam int unsigned EntryWidth = $clog2(NumEntries);
  localparam int unsigned ReconWidth = 18;
  localparam int unsigned SquareWidth = 2 * BitDepth + 2;

  typedef logic [IndexWidth-1:0] index_t;
  typedef logic [BeatWidth-1:0] beat_t;
  typedef logic [BlkSize-1:0][CoefWidth-1:0] block_t;

  typedef struct packed {
    logic                  valid;
    beat_t                 beat;
    logic [EntryWidth-1:0] entry;
    logic                  first;
    logic                  last;
  } slot_t;

  typedef struct packed {
    logic [EntryWidth-1:0] entry;
    dy_log2n_t log2n;
  } row_meta_t;

  // ===========================================================================
  // TU entries
  // ===========================================================================

  dy_rdo_job_t                   entry_job_q       [NumEntries];
  dy_rdo_rate_t                  entry_rate_q      [NumEntries];
  logic         [ SlotWidth-1:0] entry_half_q      [NumEntries];
  logic         [EntryWidth-1:0] entry_wr_q;
  logic                          rsp_push;
  logic         [NumEntries-1:0] entry_live_q;
  logic         [NumEntries-1:0] entry_rsp_done_q;
  logic         [NumEntries-1:0] entry_data_done_q;
  logic         [EntryWidth-1:0] rsp_entry;
  logic                          data_end;
  logic         [EntryWidth-1:0] data_entry;

  // ===========================================================================
  // Slot sequencer
  // ===========================================================================

  logic                          issue_recon;
  logic                          seq_ready;
  dy_log2n_t                     tu_log2n;
  index_t                        strip_index;
  index_t                        block_index;
  logic                          strip_last;
  logic                          seq_last;
  logic         [EntryWidth-1:0] entry_q;
  slot_t                         slot_in;
  slot_t                         slot_q            [SlotStages];

  // Recon beat b and coefficient beat b issue together, so a TU leaves at
  // one beat of each per cycle and the port never pushes back.
  dy_rdo_seq #(
      .MaxLog2n(MaxLog2n),
      .GapScale(1)
  ) u_seq (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .start_i     (start_i),
      .log2n_i     (job_i.log2n),
      .ready_o     (seq_ready),
      .busy_o      (issue_recon),
      .log2n_o     (tu_log2n),
      .strip_o     (strip_index),
      .block_o     (block_index),
      .strip_last_o(strip_last),
      .last_o      (seq_last)
  );

  assign ready_o = seq_ready && !entry_live_q[entry_wr_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_q <= '0;
    end else if (start_i) begin
      entry_q <= entry_wr_q;
    end
  end

  // An entry stays live until both its response and its last beat are out,
  // whichever comes later, because both read the entry's tags.
  logic [NumEntries-1:0] rsp_done;
  logic [NumEntries-1:0] data_done;

  always_comb begin
    for (int idx = 0; idx < NumEntries; idx++) begin
      rsp_done[idx]  = entry_rsp_done_q[idx] || (rsp_push && rsp_entry == EntryWidth'(idx));
      data_done[idx] = entry_data_done_q[idx] || (data_end && data_entry == EntryWidth'(idx));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_wr_q        <= '0;
      entry_live_q      <= '0;
      entry_rsp_done_q  <= '0;
      entry_data_done_q <= '0;
    end else begin
      if (start_i) begin
        entry_wr_q <= entry_wr_q + 1'b1;
      end
      for (int idx = 0; idx < NumEntries; idx++) begin
        if (start_i && entry_wr_q == EntryWidth'(idx)) begin
          entry_live_q[idx]      <= 1'b1;
          entry_rsp_done_q[idx]  <= 1'b0;
          entry_data_done_q[idx] <= 1'b0;
        end else if (rsp_done[idx] && data_done[idx]) begin
          entry_live_q[idx]      <= 1'b0;
          entry_rsp_done_q[idx]  <= 1'b0;
          entry_data_done_q[idx] <= 1'b0;
        end else begin
          entry_rsp_done_q[idx]  <= rsp_done[idx];
          entry_data_done_q[idx] <= data_done[idx];
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      entry_job_q[entry_wr_q]  <= job_i;
      entry_rate_q[entry_wr_q] <= rate_i;
      entry_half_q[entry_wr_q] <= half_i;
    end
  end

  logic [SlotWidth-1:0] entry_half;

  assign entry_half = entry_half_q[entry_q];
  assign t2_re_o = issue_recon;
  assign t2_raddr_o = BufAddrWidth'(int'(entry_half) * HalfDepth +
                                 int'(strip_index) * MaxBlocks + int'(block_index));

  assign slot_in = '{
          valid: issue_recon,
          beat: beat_t'((int'(strip_index) << (tu_log2n - 2)) + int'(block_index)),
          entry: entry_q,
          first: issue_recon && strip_index == '0 && block_index == '0,
          last: seq_last
      };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int stage = 0; stage < SlotStages; stage++) begin
        slot_q[stage] <= '0;
      end
    end else begin
      slot_q[0] <= slot_in;
      for (int stage = 1; stage < SlotStages; stage++) begin
        slot_q[stage] <= slot_q[stage-1];
      end
    end
  end

  // ===========================================================================
  // Inverse row transform
  // ===========================================================================

  logic                                                      t2_valid_q;
  index_t                                                    t2_index_q;
  logic                                                      t2_last_q;
  logic      [EntryWidth-1:0]                                t2_entry_q;
  logic      [ StripRows-1:0][      MaxN-1:0][CoefWidth-1:0] row_strip;
  logic                                                      row_valid;
  logic      [   BlkSize-1:0][ReconWidth-1:0]                row_data;
  // Beat order follows the slot schedule, so index, last and entry go unread
  /* verilator lint_off UNUSEDSIGNAL */
  index_t                                                    row_index;
  logic                                                      row_last;
  row_meta_t                                                 row_meta;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      t2_valid_q <= 1'b0;
    end else begin
      t2_valid_q <= issue_recon;
    end
  end

  always_ff @(posedge clk_i) begin
    t2_index_q <= block_index;
    t2_last_q  <= strip_last;
    t2_entry_q <= entry_q;
  end

  dy_rdo_gather #(
      .MaxLog2n (MaxLog2n),
      .Transpose(1'b0)
  ) u_gather (
      .clk_i  (clk_i),
      .valid_i(t2_valid_q),
      .index_i(t2_index_q),
      .block_i(t2_rdata_i),
      .strip_o(row_strip)
  );

  dy_rdo_xform #(
      .MaxLog2n (MaxLog2n),
      .Inverse  (1'b1),
      .RasterOut(1'b1),
      .OutWidth (ReconWidth),
      .meta_t   (row_meta_t)
  ) u_row (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .load_i (t2_valid_q && t2_last_q),
      .strip_i(row_strip),
      .log2n_i(entry_job_q[t2_entry_q].log2n),
      .shift_i(dy_shift_t'(20 - BitDepth)),
      .clip_i (1'b0),
      .meta_i ('{entry: t2_entry_q, log2n: entry_job_q[t2_entry_q].log2n}),
      .valid_o(row_valid),
      .index_o(row_index),
      .last_o (row_last),
      .data_o (row_data),
      .meta_o (row_meta)
  );

  // Smaller TUs wait out the difference so every beat lands PushDelay after its slot
  logic [  BlkSize-1:0][ReconWidth-1:0] delay_data_q  [MaxBlocks];
  logic [MaxBlocks-1:0]                 delay_valid_q;
  logic [  BlkSize-1:0][ReconWidth-1:0] residual;
  int                                   row_delay;

  assign row_delay = MaxBlocks - (1 << (row_meta.log2n - 2));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      delay_valid_q <= '0;
    end else begin
      for (int stage = 0; stage < MaxBlocks; stage++) begin
        if (row_valid && row_delay == stage + 1) begin
          delay_valid_q[stage] <= 1'b1;
        end else begin
          delay_valid_q[stage] <= (stage + 1 < MaxBlocks) ? delay_valid_q[(stage+1)%MaxBlocks] :
                                                            1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int stage = 0; stage < MaxBlocks; stage++) begin
      if (row_valid && row_delay == stage + 1) begin
        delay_data_q[stage] <= row_data;
      end else if (stage + 1 < MaxBlocks) begin
        delay_data_q[stage] <= delay_data_q[(stage+1)%MaxBlocks];
      end
    end
  end

  assign residual = (row_valid && row_delay == 0) ? row_data : delay_data_q[0];

  // ===========================================================================
  // Side read and coefficient read
  // ===========================================================================

  // Each slot tap reads only the fields its stage needs
  /* verilator lint_off UNUSEDSIGNAL */
  slot_t side_slot;
  slot_t coef_slot;
  /* verilator lint_on UNUSEDSIGNAL */

  assign side_slot = slot_q[DelayOut-2];
  assign side_re_o = side_slot.valid;
  assign side_raddr_o = SideAddrWidth'(int'(entry_job_q[side_slot.entry].side_slot) * HalfDepth +
                                       int'(side_slot.beat));
  assign side_free_o = side_re_o && side_slot.last;

  assign coef_slot = slot_q[DelayOut-1];

  // The coefficient address is formed from the side slot, a stage ahead, and
  // registered, because the scan table lookup and the sum are too deep for
  // the buffer port.
  logic [BufAddrWidth-1:0] coef_raddr_q;
  logic [   SlotWidth-1:0] coef_half_q;

  always_ff @(posedge clk_i) begin
    logic [5:0] block_raster;
    logic [2:0] width_log2;
    width_log2   = 3'(entry_job_q[side_slot.entry].log2n - 4'd2);
    block_raster = ScanFwd[width_log2][entry_job_q[side_slot.entry].scan_idx][side_slot.beat];
    if (side_slot.valid) begin
      coef_raddr_q <= BufAddrWidth'(int'(entry_half_q[side_slot.entry]) * HalfDepth +
                                    (int'(block_raster) >> width_log2) * MaxBlocks +
                                    (int'(block_raster) & ((1 << width_log2) - 1)));
      coef_half_q <= entry_half_q[side_slot.entry];
    end
  end

  assign coef_re_o        = coef_slot.valid;
  assign coef_raddr_o     = coef_raddr_q;
  assign half_free_o      = coef_re_o && coef_slot.last;
  assign half_free_half_o = coef_half_q;

  // ===========================================================================
  // Reconstruction and beats
  // ===========================================================================

  /* verilator lint_off UNUSEDSIGNAL */
  slot_t                                    sum_slot;
  slot_t                                    push_slot;
  /* verilator lint_on UNUSEDSIGNAL */
  logic   [    BlkSize-1:0][ReconWidth-1:0] sum_q;
  logic   [LaneSamples-1:0][  BitDepth-1:0] orig1_q;
  logic   [LaneSamples-1:0][  BitDepth-1:0] recon_q;
  logic   [LaneSamples-1:0][  BitDepth-1:0] orig2_q;
  block_t                                   coef_beat_q;
  localparam int unsigned MaxSample = (1 << BitDepth) - 1;

  assign sum_slot  = slot_q[DelayOut];
  assign push_slot = slot_q[PushDelay-1];

  always_ff @(posedge clk_i) begin
    for (int idx = 0; idx < LaneSamples; idx++) begin
      sum_q[idx]   <= residual[idx] + ReconWidth'(side_rdata_i[idx*BitDepth+:BitDepth]);
      orig1_q[idx] <= side_rdata_i[(LaneSamples+idx)*BitDepth+:BitDepth];
    end
  end

  always_ff @(posedge clk_i) begin
    for (int idx = 0; idx < LaneSamples; idx++) begin
      if (sum_q[idx][ReconWidth-1]) begin
        recon_q[idx] <= '0;
      end else if (sum_q[idx] > ReconWidth'(MaxSample)) begin
        recon_q[idx] <= BitDepth'(MaxSample);
      end else begin
        recon_q[idx] <= BitDepth'(sum_q[idx]);
      end
      orig2_q[idx] <= orig1_q[idx];
    end
  end

  // Read data belongs to the slot one stage on
  always_ff @(posedge clk_i) begin
    for (int idx = 0; idx < BlkSize; idx++) begin
      coef_beat_q[idx] <= coef_rdata_i[ScanFwd[2][entry_job_q[sum_slot.entry].scan_idx][idx]];
    end
  end

  always_comb begin
    data_valid_o    = push_slot.valid;
    data_o.tile     = entry_job_q[push_slot.entry].req.tile;
    data_o.plane    = entry_job_q[push_slot.entry].req.plane;
    data_o.level    = entry_job_q[push_slot.entry].req.level;
    data_o.x4       = entry_job_q[push_slot.entry].req.x4;
    data_o.y4       = entry_job_q[push_slot.entry].req.y4;
    data_o.rdo_cand = entry_job_q[push_slot.entry].req.rdo_cand;
    data_o.epoch    = entry_job_q[push_slot.entry].req.epoch;
    data_o.beat     = push_slot.beat;
    for (int idx = 0; idx < LaneSamples; idx++) begin
      data_o.recon[idx]               = '0;
      data_o.recon[idx][BitDepth-1:0] = recon_q[idx];
      data_o.coef[idx]                = coef_beat_q[idx];
    end
  end

  // ===========================================================================
  // Distortion and response
  // ===========================================================================

  logic         [SquareWidth-1:0] square_q    [LaneSamples];
  logic         [   SseWidth-1:0] quad_q      [          4];
  logic         [   SseWidth-1:0] beat_sse_q;
  logic         [   SseWidth-1:0] sse_acc_q;
  logic         [   SseWidth-1:0] sse_total;
  logic         [  CostWidth-1:0] lambda_q;
  logic         [  CostWidth-1:0] cost_acc_q;
  logic         [  CostWidth-1:0] cost_total;
  /* verilator lint_off UNUSEDSIGNAL */
  slot_t                          lambda_slot;
  slot_t                          beat_slot;
  slot_t                          final_slot;
  dy_rdo_job_t                    beat_job;
  dy_rdo_rate_t                   beat_rate;
  /* verilator lint_on UNUSEDSIGNAL */
  dy_rdo_rsp_t                    rsp_q;

  assign lambda_slot = slot_q[PushDelay+1];
  assign beat_slot   = slot_q[PushDelay+2];
  assign final_slot  = slot_q[PushDelay+3];

  always_ff @(posedge clk_i) begin
    for (int idx = 0; idx < LaneSamples; idx++) begin
      logic signed [BitDepth:0] diff;
      diff = $signed({1'b0, orig2_q[idx]}) - $signed({1'b0, recon_q[idx]});
      square_q[idx] <= SquareWidth'(diff * diff);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int group = 0; group < 4; group++) begin
      quad_q[group] <= SseWidth'(square_q[4*group]) + SseWidth'(square_q[4*group+1]) +
                       SseWidth'(square_q[4*group+2]) + SseWidth'(square_q[4*group+3]);
    end
    beat_sse_q <= quad_q[0] + quad_q[1] + quad_q[2] + quad_q[3];
  end

  // The cost sum starts from the TU's lambda term, fetched a stage ahead, so
  // the response leaves from a register. The SSE of a 32x32 TU stays below
  // 2**32, so the sum equals the SSE plus the lambda term.
  always_ff @(posedge clk_i) begin
    if (lambda_slot.valid && lambda_slot.first) begin
      lambda_q <= entry_rate_q[lambda_slot.entry].lambda_term;
    end
  end

  assign sse_total  = (beat_slot.first ? '0 : sse_acc_q) + beat_sse_q;
  assign cost_total = (beat_slot.first ? lambda_q : cost_acc_q) + CostWidth'(beat_sse_q);
  assign beat_job   = entry_job_q[beat_slot.entry];
  assign beat_rate  = entry_rate_q[beat_slot.entry];

  always_ff @(posedge clk_i) begin
    if (beat_slot.valid) begin
      sse_acc_q  <= sse_total;
      cost_acc_q <= cost_total;
    end
  end

  // Response register
  always_ff @(posedge clk_i) begin
    if (beat_slot.valid && beat_slot.last) begin
      rsp_q.tile     <= beat_job.req.tile;
      rsp_q.plane    <= beat_job.req.plane;
      rsp_q.level    <= beat_job.req.level;
      rsp_q.x4       <= beat_job.req.x4;
      rsp_q.y4       <= beat_job.req.y4;
      rsp_q.rdo_cand <= beat_job.req.rdo_cand;
      rsp_q.epoch    <= beat_job.req.epoch;
      rsp_q.sse      <= sse_total;
      rsp_q.bits     <= beat_rate.bits;
      rsp_q.cost     <= cost_total;
      rsp_q.cbf      <= beat_rate.cbf;
    end
  end

  assign rsp_o       = rsp_q;
  assign rsp_valid_o = final_slot.valid && final_slot.last;
  assign rsp_entry   = final_slot.entry;

  assign data_end    = push_slot.valid && push_slot.last;
  assign data_entry  = push_slot.entry;

  assign rsp_push    = rsp_valid_o;

  // ===========================================================================
  // Port schedule
  // ===========================================================================

  // A TU starting now issues its first slot next cycle, so the slot stages
  // hold every beat of the next PushDelay cycles and every response of the
  // next PushDelay + 4
  for (genvar ahead = 0; ahead < BeatPlanDepth; ahead++) begin : gen_beat_plan
    assign beat_plan_o[ahead] = slot_q[PushDelay-1-ahead].valid;
  end

  for (genvar ahead = 0; ahead < RspPlanDepth; ahead++) begin : gen_rsp_plan
    assign rsp_plan_o[ahead] = slot_q[PushDelay+3-ahead].valid && slot_q[PushDelay+3-ahead].last;
  end

  if (BeatPlanDepth > PushDelay) begin : gen_beat_plan_check
    $error("dy_rdo_out: the beat schedule reaches %0d cycles ahead", PushDelay);
  end
  if (RspPlanDepth > PushDelay + 4) begin : gen_rsp_plan_check
    $error("dy_rdo_out: the response schedule reaches %0d cycles ahead", PushDelay + 4);
  end

`ifndef SYNTHESIS
  a_cost_sum :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   rsp_valid_o |-> rsp_o.cost ==
                   CostWidth'(rsp_o.sse) + entry_rate_q[final_slot.entry].lambda_term);
  a_start_when_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> ready_o);
  a_recon_aligned :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sum_slot.valid |-> $past(
      row_valid && row_delay == 0
  ) || $past(
      delay_valid_q[0]
  ));
  a_delay_no_clash :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                                        row_valid && row_delay > 0 |->
                                        !(row_delay < MaxBlocks &&
                                          delay_valid_q[row_delay % MaxBlocks]));
`endif

endmodule
