// =============================================================================
// dy_rdo_dct_fwd.sv : forward DCT of one vector as partial butterflies
// =============================================================================

module dy_rdo_dct_fwd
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

  // Output order, the same for every size: y_o[0] is the DC term and
  // y_o[2**(level-1) + m] is odd term m of the 2**level-point stage. The
  // caller maps frequencies onto it.

  localparam int unsigned WideWidth = InWidth + MaxLog2n + 1;

  // Entry of odd row m of the 2**level-point matrix, read down its column
  function automatic int odd_entry(input int level, input int row, input int column);
    return int'(DctColumns[column][(2*row+1)*(32>>level)]);
  endfunction

  // Magnitudes of one column of the odd rows, which one sample multiplies
  function automatic logic [15:0][6:0] column_consts(input int level, input int column);
    logic [15:0][6:0] consts;
    int               entry;
    consts = '0;
    for (int row = 0; row < (1 << (level - 1)); row++) begin
      entry       = odd_entry(level, row, column);
      consts[row] = 7'((entry < 0) ? -entry : entry);
    end
    return consts;
  endfunction

  function automatic logic [15:0] row_signs(input int level, input int row);
    logic [15:0] signs;
    signs = '0;
    for (int column = 0; column < (1 << (level - 1)); column++) begin
      signs[column] = (odd_entry(level, row, column) < 0);
    end
    return signs;
  endfunction

  // ===========================================================================
  // Size pipeline
  // ===========================================================================

  dy_log2n_t [MaxLog2n-1:0] size;

  assign size[0] = log2n_i;

  for (genvar stage = 1; stage < MaxLog2n; stage++) begin : gen_size
    dy_log2n_t size_q;

    always_ff @(posedge clk_i) begin
      size_q <= size[stage-1];
    end

    assign size[stage] = size_q;
  end

  // ===========================================================================
  // Butterfly stages, largest first
  // ===========================================================================

  // Level ell holds the 2**ell samples that enter its butterfly. A size below
  // 2**ell passes its first half through unchanged, so smaller transforms use
  // the even part of the larger one.
  logic [MaxLog2n:1][MaxN-1:0][WideWidth-1:0] even;

  for (genvar sample = 0; sample < MaxN; sample ++) begin : gen_input
    assign even[MaxLog2n][sample] = WideWidth'($signed(x_i[sample]));
  end

  for (genvar level = MaxLog2n; level >= 1; level--) begin : gen_level
    localparam int unsigned Size = 1 << level;
    localparam int unsigned Half = Size / 2;
    localparam int unsigned InW = InWidth + MaxLog2n - level;
    localparam int unsigned Width = InW + 1;
    localparam int unsigned Stage = MaxLog2n - level;

    logic                       fold;
    logic [Half-1:0][Width-1:0] even_q;
    logic [Half-1:0][Width-1:0] odd_q;

    assign fold = (size[Stage] >= dy_log2n_t'(level));

    for (genvar index = 0; index < Half; index++) begin : gen_pair
      logic signed [Width-1:0] head;
      logic signed [Width-1:0] tail;

      assign head = Width'($signed(even[level][index]));
      assign tail = Width'($signed(even[level][Size-1-index]));

      always_ff @(posedge clk_i) begin
        even_q[index] <= head + (fold ? tail : '0);
        odd_q[index]  <= head - tail;
      end

      if (level > 1) begin : gen_next
        assign even[level-1][index] = WideWidth'($signed(even_q[index]));
      end
    end

    if (level > 1) begin : gen_unused
      for (genvar unused = Half; unused < MaxN; unused++) begin : gen_zero
        assign even[level-1][unused] = '0;
      end
    end

    // =========================================================================
    // Odd part
    // =========================================================================

    if (level >= 2) begin : gen_odd
      localparam int unsigned ProdWidth = Width + 7;
      localparam int unsigned SumWidth = ProdWidth + level - 1;

      logic [Half-1:0][Half-1:0][ProdWidth-1:0] product;

      for (genvar column = 0; column < Half; column++) begin : gen_mcm
        localparam logic [15:0][6:0] AllConsts = column_consts(level, column);
        localparam logic [Half-1:0][6:0] Consts = AllConsts[Half-1:0];

        dy_rdo_dct_mcm #(
            .InWidth(Width),
            .Count  (Half),
            .Consts (Consts)
        ) u_mcm (
            .clk_i    (clk_i),
            .x_i      ($signed(odd_q[column])),
            .product_o(product[column])
        );
      end

      for (genvar row = 0; row < Half; row++) begin : gen_row
        localparam logic [15:0] AllSigns = row_signs(level, row);
        localparam logic [Half-1:0] Signs = AllSigns[Half-1:0];

        logic [    Half-1:0][ProdWidth-1:0] terms;
        logic [SumWidth-1:0]                sum;

        for (genvar column = 0; column < Half; column++) begin : gen_term
          assign terms[column] = product[column][row];
        end

        dy_rdo_dct_sum #(
            .InWidth(ProdWidth),
            .Terms  (Half),
            .Negate (Signs),
            .Stages (level - 2)
        ) u_sum (
            .clk_i (clk_i),
            .term_i(terms),
            .sum_o (sum)
        );

        assign y_o[Half+row] = OutWidth'($signed(sum));
      end

    end else begin : gen_last
      // The 2-point stage multiplies by 64 only, so one register keeps it in
      // step with the MCM outputs of the larger stages
      logic [Width-1:0] dc_q;
      logic [Width-1:0] odd1_q;

      always_ff @(posedge clk_i) begin
        dc_q   <= even_q[0];
        odd1_q <= odd_q[0];
      end

      assign y_o[0] = OutWidth'($signed(dc_q)) <<< 6;
      assign y_o[1] = OutWidth'($signed(odd1_q)) <<< 6;
    end
  end

endmodule
