// =============================================================================
// dy_rdo_dct_inv.sv : inverse DCT of one vector as partial butterflies
// =============================================================================

module dy_rdo_dct_inv
  import dy_rdo_pkg::*;
#(
    parameter  int unsigned MaxLog2n = 5,
    parameter  int unsigned InWidth  = 16,
    localparam int unsigned MaxN     = 1 << MaxLog2n,
    localparam int unsigned OutWidth = InWidth + MaxLog2n + 8
) (
    input logic clk_i,

    input logic      [MaxN-1:0][InWidth-1:0] x_i,
    input dy_log2n_t                         log2n_i,

    output logic [MaxN-1:0][OutWidth-1:0] y_o
);

  localparam int unsigned ProdWidth = InWidth + 7;
  localparam int unsigned ReconWidth = OutWidth + 1;

  // Entry of odd row m of the 2**level-point matrix
  function automatic int odd_entry(input int level, input int row, input int column);
    return int'(DctMatrix[(2*row+1)*(32>>level)][column]);
  endfunction

  // Magnitudes of one odd row, which one coefficient multiplies
  function automatic logic [15:0][6:0] row_consts(input int level, input int row);
    logic [15:0][6:0] consts;
    int               entry;
    consts = '0;
    for (int column = 0; column < (1 << (level - 1)); column++) begin
      entry          = odd_entry(level, row, column);
      consts[column] = 7'((entry < 0) ? -entry : entry);
    end
    return consts;
  endfunction

  function automatic logic [15:0] column_signs(input int level, input int column);
    logic [15:0] signs;
    signs = '0;
    for (int row = 0; row < (1 << (level - 1)); row++) begin
      signs[row] = (odd_entry(level, row, column) < 0);
    end
    return signs;
  endfunction

  // ===========================================================================
  // Odd coefficients of each stage
  // ===========================================================================

  // The 2**level-point stage of an N-point inverse takes every N/2**level-th
  // coefficient. Stages above the size see zeros, so they pass the smaller
  // transform through and every size leaves sample k on y_o[k].
  logic [MaxLog2n:1][MaxN/2-1:0][InWidth-1:0] odd_in;

  for (genvar level = 1; level <= MaxLog2n; level++) begin : gen_pick
    for (genvar row = 0; row < (1 << (level - 1)); row++) begin : gen_row
      always_comb begin
        odd_in[level][row] = '0;
        for (int size = level; size <= MaxLog2n; size++) begin
          if (log2n_i == dy_log2n_t'(size)) begin
            odd_in[level][row] = x_i[(2*row+1)<<(size-level)];
          end
        end
      end
    end

    for (genvar unused = 1 << (level - 1); unused < MaxN / 2; unused++) begin : gen_unused
      assign odd_in[level][unused] = '0;
    end
  end

  // ===========================================================================
  // DC and 2-point stage
  // ===========================================================================

  // Both multiply by 64 only and wait two cycles, in step with the MCM outputs
  logic [MaxLog2n:0][   MaxN-1:0][ReconWidth-1:0] recon;
  logic [       1:0][InWidth-1:0]                 dc_q;
  logic [       1:0][InWidth-1:0]                 odd1_q;

  always_ff @(posedge clk_i) begin
    dc_q[0]   <= x_i[0];
    dc_q[1]   <= dc_q[0];
    odd1_q[0] <= odd_in[1][0];
    odd1_q[1] <= odd1_q[0];
  end

  assign recon[0][0] = ReconWidth'($signed(dc_q[1])) <<< 6;

  for (genvar unused = 1; unused < MaxN; unused++) begin : gen_recon0
    assign recon[0][unused] = '0;
  end

  // ===========================================================================
  // Butterfly stages, smallest first
  // ===========================================================================

  for (genvar level = 1; level <= MaxLog2n; level++) begin : gen_level
    localparam int unsigned Size = 1 << level;
    localparam int unsigned Half = Size / 2;
    localparam int unsigned OddWidth = ProdWidth + level - 1;
    localparam int unsigned Width = InWidth + level + 8;

    logic [Half-1:0][OddWidth-1:0] odd;

    if (level == 1) begin : gen_two
      assign odd[0] = OddWidth'($signed(odd1_q[1])) <<< 6;

    end else begin : gen_odd
      logic [Half-1:0][Half-1:0][ProdWidth-1:0] product;

      for (genvar row = 0; row < Half; row++) begin : gen_mcm
        localparam logic [15:0][6:0] AllConsts = row_consts(level, row);
        localparam logic [Half-1:0][6:0] Consts = AllConsts[Half-1:0];

        dy_rdo_dct_mcm #(
            .InWidth(InWidth),
            .Count  (Half),
            .Consts (Consts)
        ) u_mcm (
            .clk_i    (clk_i),
            .x_i      ($signed(odd_in[level][row])),
            .product_o(product[row])
        );
      end

      for (genvar column = 0; column < Half; column++) begin : gen_column
        localparam logic [15:0] AllSigns = column_signs(level, column);
        localparam logic [Half-1:0] Signs = AllSigns[Half-1:0];

        logic [Half-1:0][ProdWidth-1:0] terms;

        for (genvar row = 0; row < Half; row++) begin : gen_term
          assign terms[row] = product[row][column];
        end

        dy_rdo_dct_sum #(
            .InWidth(ProdWidth),
            .Terms  (Half),
            .Negate (Signs),
            .Stages (level - 1)
        ) u_sum (
            .clk_i (clk_i),
            .term_i(terms),
            .sum_o (odd[column])
        );
      end
    end

    // Even half from the stage below, odd half from this one
    for (genvar index = 0; index < Half; index++) begin : gen_pair
      logic signed [Width-1:0] head;
      logic signed [Width-1:0] tail;
      logic signed [Width-1:0] even;

      assign even = Width'($signed(recon[level-1][index]));
      assign head = even + Width'($signed(odd[index]));
      assign tail = even - Width'($signed(odd[index]));

      if (level == MaxLog2n) begin : gen_comb
        assign recon[level][index]        = ReconWidth'(head);
        assign recon[level][Size-1-index] = ReconWidth'(tail);
      end else begin : gen_reg
        logic [Width-1:0] head_q;
        logic [Width-1:0] tail_q;

        always_ff @(posedge clk_i) begin
          head_q <= head;
          tail_q <= tail;
        end

        assign recon[level][index]        = ReconWidth'($signed(head_q));
        assign recon[level][Size-1-index] = ReconWidth'($signed(tail_q));
      end
    end

    for (genvar unused = Size; unused < MaxN; unused++) begin : gen_unused
      assign recon[level][unused] = '0;
    end
  end

  for (genvar sample = 0; sample < MaxN; sample ++) begin : gen_out
    assign y_o[sample] = OutWidth'(recon[MaxLog2n][sample]);
  end

endmodule
