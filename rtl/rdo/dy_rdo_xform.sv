// =============================================================================
// dy_rdo_xform.sv : 1-D transform of a four-vector strip
// =============================================================================

module dy_rdo_xform
  import dy_pkg::*;
  import dy_rdo_pkg::*;
#(
    parameter  int unsigned MaxLog2n   = 5,
    parameter  bit          Inverse    = 1'b0,
    parameter  bit          RasterOut  = 1'b0,
    parameter  int unsigned OutWidth   = CoefWidth,
    parameter  type         meta_t     = logic,
    localparam int unsigned MaxN       = 1 << MaxLog2n,
    localparam int unsigned MaxBlocks  = MaxN / 4,
    localparam int unsigned IndexWidth = (MaxBlocks > 1) ? $clog2(MaxBlocks) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                                               load_i,
    input logic      [StripRows-1:0][MaxN-1:0][CoefWidth-1:0] strip_i,
    input dy_log2n_t                                          log2n_i,
    input dy_shift_t                                          shift_i,
    input logic                                               clip_i,
    input meta_t                                              meta_i,

    output logic                                 valid_o,
    output logic  [IndexWidth-1:0]               index_o,
    output logic                                 last_o,
    output logic  [   BlkSize-1:0][OutWidth-1:0] data_o,
    output meta_t                                meta_o
);

  localparam int unsigned AccWidth = CoefWidth + TcoefWidth + MaxLog2n;
  localparam int unsigned Latency = xform_latency(MaxLog2n) - 1;  // control stages

  // The large lane runs two vectors a cycle, the first pair straight from
  // strip_i in the load cycle and the second from the hold a cycle later. A
  // strip then needs two cycles, so its smallest size is 8. The small lane
  // runs all four vectors a cycle from the hold. Neither lane builds 4-point
  // outputs or the DST, because every 4x4 TU takes the fast path.
  localparam int unsigned Groups = (MaxLog2n > 3) ? 2 : 1;
  localparam int unsigned GroupRows = StripRows / Groups;
  localparam int unsigned MinLog2n = 3;
  localparam int unsigned HoldStage = MaxLog2n;  // control stage that fills the hold
  localparam int unsigned SelectStage = Latency - 3;
  localparam int unsigned NumCandidates = MaxBlocks * 2 - (1 << (MinLog2n - 2));

  typedef struct packed {
    logic                  valid;
    logic [IndexWidth-1:0] index;
    logic                  last;
    dy_log2n_t             log2n;
    dy_shift_t             shift;
    logic                  clip;
    meta_t                 meta;
  } ctrl_t;

  // ===========================================================================
  // Output order
  // ===========================================================================

  // Candidate k of a slot is one (size, output cycle) pair, smallest size first
  function automatic int candidate_size(input int candidate);
    int first;
    int result;
    first  = 0;
    result = MaxLog2n;
    for (int size = MinLog2n; size <= MaxLog2n; size++) begin
      if (candidate >= first && candidate < first + (1 << (size - 2))) begin
        result = size;
      end
      first += 1 << (size - 2);
    end
    return result;
  endfunction

  function automatic int candidate_count(input int candidate);
    int first;
    first = 0;
    for (int size = MinLog2n; size < candidate_size(candidate); size++) begin
      first += 1 << (size - 2);
    end
    return candidate - first;
  endfunction

  function automatic int slot_row(input int slot, input int size, input int count);
    return RasterOut ? ((16 * count + slot) >> size) : (slot / 4);
  endfunction

  function automatic int slot_position(input int slot, input int size, input int count);
    return RasterOut ? ((16 * count + slot) % (1 << size)) : (4 * count + slot % 4);
  endfunction

  // Forward engine output that carries frequency freq of a 2**size-point DCT
  function automatic int forward_element(input int size, input int freq);
    int zeros;
    int element;
    element = 0;
    if (freq != 0) begin
      zeros = 0;
      while ((freq >> zeros) % 2 == 0) begin
        zeros++;
      end
      element = (1 << (size - zeros - 1)) + (freq >> (zeros + 1));
    end
    return element;
  endfunction

  function automatic int slot_element(input int slot, input int size, input int count);
    return Inverse ? slot_position(slot, size, count) :
        forward_element(size, slot_position(slot, size, count));
  endfunction

  // ===========================================================================
  // Strip hold and output counter
  // ===========================================================================

  logic      [ GroupRows-1:0][MaxN-1:0][CoefWidth-1:0] held_q;
  dy_log2n_t                                           log2n_q;
  dy_shift_t                                           shift_q;
  logic                                                clip_q;
  meta_t                                               meta_q;
  logic                                                busy_q;
  logic      [IndexWidth-1:0]                          count_q;
  logic      [IndexWidth-1:0]                          count_last;

  assign count_last = IndexWidth'((1 << (log2n_q - 2)) - 1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q  <= 1'b0;
      count_q <= '0;
    end else if (load_i) begin
      busy_q  <= 1'b1;
      count_q <= '0;
    end else if (busy_q) begin
      busy_q  <= (count_q != count_last);
      count_q <= count_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (load_i) begin
      held_q  <= strip_i[StripRows-1-:GroupRows];
      log2n_q <= log2n_i;
      shift_q <= shift_i;
      clip_q  <= clip_i;
      meta_q  <= meta_i;
    end
  end

  ctrl_t [Latency-1:0] ctrl_q;
  ctrl_t               ctrl_in;

  assign ctrl_in = '{
          valid: busy_q,
          index: count_q,
          last: (count_q == count_last),
          log2n: log2n_q,
          shift: shift_q,
          clip: clip_q,
          meta: meta_q
      };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctrl_q <= '0;
    end else begin
      ctrl_q[0] <= ctrl_in;
      for (int stage = 1; stage < Latency; stage++) begin
        ctrl_q[stage] <= ctrl_q[stage-1];
      end
    end
  end

  // ===========================================================================
  // Butterfly engines
  // ===========================================================================

  logic      [GroupRows-1:0][MaxN-1:0][CoefWidth-1:0] engine_in;
  dy_log2n_t                                          engine_log2n;
  logic      [GroupRows-1:0][MaxN-1:0][ AccWidth-1:0] engine_out;

  // A lane of one size gives its engines a constant size, so their size
  // selects fold away
  always_comb begin
    if (Groups > 1 && load_i) begin
      engine_in    = strip_i[GroupRows-1:0];
      engine_log2n = log2n_i;
    end else begin
      engine_in    = held_q;
      engine_log2n = log2n_q;
    end
    if (MinLog2n == MaxLog2n) begin
      engine_log2n = dy_log2n_t'(MaxLog2n);
    end
  end

  for (genvar row = 0; row < GroupRows; row++) begin : gen_engine
    if (Inverse) begin : gen_inv
      dy_rdo_dct_inv #(
          .MaxLog2n(MaxLog2n),
          .InWidth (CoefWidth)
      ) u_dct (
          .clk_i  (clk_i),
          .x_i    (engine_in[row]),
          .log2n_i(engine_log2n),
          .y_o    (engine_out[row])
      );
    end else begin : gen_fwd
      dy_rdo_dct_fwd #(
          .MaxLog2n(MaxLog2n),
          .InWidth (CoefWidth)
      ) u_dct (
          .clk_i  (clk_i),
          .x_i    (engine_in[row]),
          .log2n_i(engine_log2n),
          .y_o    (engine_out[row])
      );
    end
  end

  // ===========================================================================
  // Result hold
  // ===========================================================================

  // Every result of a strip is held until its last output cycle has read it
  logic [StripRows-1:0][MaxN-1:0][AccWidth-1:0] hold_q;
  logic                                         hold_en;

  // Filled when the first output cycle of a strip reaches the hold stage
  assign hold_en = ctrl_q[HoldStage].valid && ctrl_q[HoldStage].index == '0;

  if (Groups > 1) begin : gen_hold_pair
    logic [GroupRows-1:0][MaxN-1:0][AccWidth-1:0] early_q;

    always_ff @(posedge clk_i) begin
      early_q <= engine_out;
      if (hold_en) begin
        hold_q <= {engine_out, early_q};
      end
    end

  end else begin : gen_hold_all
    always_ff @(posedge clk_i) begin
      if (hold_en) begin
        hold_q <= engine_out;
      end
    end
  end

  // ===========================================================================
  // Output select
  // ===========================================================================

  logic [BlkSize-1:0][AccWidth-1:0] selected;

  // Exactly one candidate matches the size and output cycle, so the select is
  // an AND-OR of one-hot picks rather than a priority chain
  for (genvar slot = 0; slot < BlkSize; slot++) begin : gen_select
    logic [NumCandidates-1:0][AccWidth-1:0] candidate;
    logic [NumCandidates-1:1]               hit;
    logic [NumCandidates-1:0]               pick;

    for (genvar index = 0; index < NumCandidates; index++) begin : gen_candidate
      localparam int Size = candidate_size(index);
      localparam int Count = candidate_count(index);

      localparam int Row = slot_row(slot, Size, Count);
      localparam int Element = slot_element(slot, Size, Count);

      assign candidate[index] = hold_q[Row][Element];

      if (index > 0) begin : gen_hit
        assign hit[index] = ctrl_q[SelectStage].log2n == dy_log2n_t'(Size) &&
            ctrl_q[SelectStage].index == IndexWidth'(Count);
      end
    end

    assign pick = {hit, ~|hit};

    always_comb begin
      selected[slot] = '0;
      for (int index = 0; index < NumCandidates; index++) begin
        selected[slot] |= candidate[index] & {AccWidth{pick[index]}};
      end
    end
  end

  // ===========================================================================
  // Rounding, shift and clip
  // ===========================================================================

  logic [BlkSize-1:0][AccWidth-1:0] rounded_q;

  for (genvar slot = 0; slot < BlkSize; slot++) begin : gen_round
    logic signed [AccWidth-1:0] shifted;

    always_ff @(posedge clk_i) begin
      rounded_q[slot] <= selected[slot] + (AccWidth'(1) << (ctrl_q[SelectStage].shift - 1'b1));
    end

    always_comb begin
      shifted = $signed(rounded_q[slot]) >>> ctrl_q[Latency-2].shift;
    end

    always_ff @(posedge clk_i) begin
      if (ctrl_q[Latency-2].clip && shifted > AccWidth'(32767)) begin
        data_o[slot] <= OutWidth'(32767);
      end else if (ctrl_q[Latency-2].clip && shifted < -AccWidth'(32768)) begin
        data_o[slot] <= OutWidth'(-32768);
      end else begin
        data_o[slot] <= OutWidth'(shifted);
      end
    end
  end

  assign valid_o = ctrl_q[Latency-1].valid;
  assign index_o = ctrl_q[Latency-1].index;
  assign last_o  = ctrl_q[Latency-1].last;
  assign meta_o  = ctrl_q[Latency-1].meta;

`ifndef SYNTHESIS
  a_load_when_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                                      load_i |-> (!busy_q || count_q == count_last));
  a_size_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                                      load_i |-> (log2n_i >= 4'(MinLog2n) && log2n_i <= 4'(MaxLog2n)));
  a_shift_nonzero :
  assert property (@(posedge clk_i) disable iff (!rst_ni) load_i |-> (shift_i != '0));
`endif

endmodule
