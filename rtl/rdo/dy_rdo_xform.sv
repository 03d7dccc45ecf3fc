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
    input logic                                               dst_i,
    input dy_shift_t                                          shift_i,
    input logic                                               clip_i,
    input meta_t                                              meta_i,

    output logic                                 valid_o,
    output logic  [IndexWidth-1:0]               index_o,
    output logic                                 last_o,
    output logic  [   BlkSize-1:0][OutWidth-1:0] data_o,
    output meta_t                                meta_o
);

  localparam int unsigned ProdWidth = CoefWidth + TcoefWidth;
  localparam int unsigned AccWidth = ProdWidth + MaxLog2n;
  localparam int unsigned Latency = xform_latency(MaxLog2n) - 1;  // control stages
  localparam int unsigned Levels = MaxLog2n;

  typedef struct packed {
    logic                  valid;
    logic [IndexWidth-1:0] index;
    logic                  last;
    dy_shift_t             shift;
    logic                  clip;
    meta_t                 meta;
  } ctrl_t;

  // ===========================================================================
  // Strip hold and output counter
  // ===========================================================================

  logic      [ StripRows-1:0][MaxN-1:0][CoefWidth-1:0] held_q;
  dy_log2n_t                                           log2n_q;
  logic                                                dst_q;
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
      held_q  <= strip_i;
      log2n_q <= log2n_i;
      dst_q   <= dst_i;
      shift_q <= shift_i;
      clip_q  <= clip_i;
      meta_q  <= meta_i;
    end
  end

  // ===========================================================================
  // Operand and coefficient select
  // ===========================================================================

  // Packed on purpose, so synthesis keeps them as registers, not memories
  logic      [BlkSize-1:0][MaxN-1:0][CoefWidth-1:0] operand_q;
  dy_tcoef_t [BlkSize-1:0][MaxN-1:0]                coef_q;
  ctrl_t     [Latency-1:0]                          ctrl_q;

  logic      [        2:0]                          count_wide;

  always_comb begin
    count_wide                 = '0;
    count_wide[IndexWidth-1:0] = count_q;
  end

  for (genvar slot = 0; slot < BlkSize; slot++) begin : gen_select
    logic [1:0] vector;
    logic [4:0] freq;

    always_comb begin
      logic [6:0] position;
      if (RasterOut) begin
        position = {count_wide, 4'(slot)};
        vector   = 2'(position >> log2n_q);
        freq     = 5'(position & ((7'd1 << log2n_q) - 7'd1));
      end else begin
        position = {2'b0, count_wide, 2'(slot % 4)};
        vector   = 2'(slot / 4);
        freq     = 5'(position);
      end
    end

    // The N-point matrix is every (32 / N)-th row of the 32-point one. A
    // forward term walks down its column, an inverse term along its row.
    for (genvar term = 0; term < MaxN; term++) begin : gen_term
      localparam dy_tcoef_t [31:0] Column = DctColumns[term];
      localparam dy_tcoef_t [31:0] Row32 = DctMatrix[term];
      localparam dy_tcoef_t [31:0] Row16 = DctMatrix[(2*term)%32];
      localparam dy_tcoef_t [31:0] Row8 = DctMatrix[(4*term)%32];
      localparam dy_tcoef_t [31:0] Row4 = DctMatrix[(8*term)%32];
      localparam dy_tcoef_t [3:0] DstColumn = {
        DstMatrix[3][term%4], DstMatrix[2][term%4], DstMatrix[1][term%4], DstMatrix[0][term%4]
      };
      localparam dy_tcoef_t [3:0] DstRow = DstMatrix[term%4];

      dy_tcoef_t                                coef;
      logic      [StripRows-1:0][CoefWidth-1:0] candidates;

      always_comb begin
        coef = '0;
        if (!Inverse) begin
          case (log2n_q)
            4'd5: coef = Column[freq];
            4'd4: coef = (term < 16) ? Column[{freq[3:0], 1'b0}] : '0;
            4'd3: coef = (term < 8) ? Column[{freq[2:0], 2'b0}] : '0;
            default: begin
              if (term < 4) begin
                coef = dst_q ? DstColumn[freq[1:0]] : Column[{freq[1:0], 3'b0}];
              end
            end
          endcase
        end else begin
          case (log2n_q)
            4'd5: coef = Row32[freq];
            4'd4: coef = (term < 16) ? Row16[freq] : '0;
            4'd3: coef = (term < 8) ? Row8[freq] : '0;
            default: begin
              if (term < 4) begin
                coef = dst_q ? DstRow[freq[1:0]] : Row4[freq];
              end
            end
          endcase
        end
      end

      for (genvar row = 0; row < StripRows; row++) begin : gen_candidate
        assign candidates[row] = held_q[row][term];
      end

      always_ff @(posedge clk_i) begin
        operand_q[slot][term] <= candidates[vector];
        coef_q[slot][term]    <= coef;
      end
    end
  end

  // ===========================================================================
  // Products and adder tree
  // ===========================================================================

  logic [BlkSize-1:0][AccWidth-1:0] tree_out;

  for (genvar slot = 0; slot < BlkSize; slot++) begin : gen_slot
    logic [Levels:0][MaxN-1:0][AccWidth-1:0] tree_q;

    for (genvar term = 0; term < MaxN; term++) begin : gen_product
      always_ff @(posedge clk_i) begin
        tree_q[0][term] <= AccWidth'($signed(operand_q[slot][term]) * $signed(coef_q[slot][term]));
      end
    end

    for (genvar level = 0; level < Levels; level++) begin : gen_level
      for (genvar pair = 0; pair < (MaxN >> (level + 1)); pair++) begin : gen_pair
        always_ff @(posedge clk_i) begin
          tree_q[level+1][pair] <= tree_q[level][2*pair] + tree_q[level][2*pair+1];
        end
      end
      for (genvar unused = (MaxN >> (level + 1)); unused < MaxN; unused++) begin : gen_pad
        assign tree_q[level+1][unused] = '0;
      end
    end

    assign tree_out[slot] = tree_q[Levels][0];
  end

  // ===========================================================================
  // Rounding, shift and clip
  // ===========================================================================

  logic  [BlkSize-1:0][AccWidth-1:0] rounded_q;
  ctrl_t                             ctrl_in;

  assign ctrl_in = '{
          valid: busy_q,
          index: count_q,
          last: (count_q == count_last),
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

  for (genvar slot = 0; slot < BlkSize; slot++) begin : gen_round
    logic signed [AccWidth-1:0] shifted;

    always_ff @(posedge clk_i) begin
      rounded_q[slot] <= tree_out[slot] + (AccWidth'(1) << (ctrl_q[Latency-3].shift - 1'b1));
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
                                      load_i |-> (log2n_i >= 4'd2 && log2n_i <= 4'(MaxLog2n)));
  a_shift_nonzero :
  assert property (@(posedge clk_i) disable iff (!rst_ni) load_i |-> (shift_i != '0));
`endif

endmodule
