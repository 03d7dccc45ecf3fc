// =============================================================================
// dy_tile_geom.sv : picture size in CTUs and uniform tile columns
// =============================================================================

module dy_tile_geom
  import dy_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input dy_pic_dim_t width_i,
    input dy_pic_dim_t height_i,
    input logic [2:0] tile_cols_i,

    output dy_pic_geom_t geom_o
);

  // ===========================================================================
  // Widths and constants
  // ===========================================================================

  // verilog_format: off
  localparam int unsigned CtuLog2     = 6;
  localparam int unsigned CtuCntWidth = 7;
  localparam int unsigned ProdWidth   = 8;  // t * PicWidthInCtbs, t <= 3
  localparam int unsigned RecipWidth  = 17;
  localparam int unsigned ExactCols   = (2 ** ProdWidth - 1) / 3;
  // verilog_format: on

  // x / 3 is taken as (x * 171) >> 9, exact for x below 512
  // verilog_format: off
  localparam logic [RecipWidth-1:0] RecipThree = RecipWidth'(171);
  localparam int unsigned           RecipShift = 9;
  // verilog_format: on

  typedef logic [CtuCntWidth-1:0] ctu_cnt_t;
  typedef logic [ProdWidth-1:0] prod_t;

  // ===========================================================================
  // Stage 1: CTU counts and column products
  // ===========================================================================

  ctu_cnt_t       cols_d;
  ctu_cnt_t       rows_d;
  logic           tiles_ok_d;

  ctu_cnt_t       cols_q;
  ctu_cnt_t       rows_q;
  logic     [2:0] tiles_q;
  prod_t          prod1_q;
  prod_t          prod2_q;
  prod_t          prod3_q;

  assign cols_d = width_i[PicDimWidth-1:CtuLog2] + ctu_cnt_t'(width_i[CtuLog2-1:0] != '0);
  assign rows_d = height_i[PicDimWidth-1:CtuLog2] + ctu_cnt_t'(height_i[CtuLog2-1:0] != '0);
  assign tiles_ok_d = (tile_cols_i >= 3'd1) && (tile_cols_i <= 3'(NumTiles));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cols_q  <= '0;
      rows_q  <= '0;
      tiles_q <= '0;
      prod1_q <= '0;
      prod2_q <= '0;
      prod3_q <= '0;
    end else begin
      cols_q  <= cols_d;
      rows_q  <= rows_d;
      tiles_q <= tiles_ok_d ? tile_cols_i : 3'd0;
      prod1_q <= prod_t'(cols_d);
      prod2_q <= prod_t'(cols_d) << 1;
      prod3_q <= (prod_t'(cols_d) << 1) + prod_t'(cols_d);
    end
  end

  // ===========================================================================
  // Stage 2: column boundaries colBd[t] = (t * cols) / tiles
  // ===========================================================================

  function automatic ctu_cnt_t divide_by_tiles(prod_t value, logic [2:0] tiles);
    logic [RecipWidth-1:0] scaled;
    scaled = RecipWidth'(value) * RecipThree;
    case (tiles)
      3'd2:    divide_by_tiles = ctu_cnt_t'(value >> 1);
      3'd3:    divide_by_tiles = ctu_cnt_t'(scaled >> RecipShift);
      3'd4:    divide_by_tiles = ctu_cnt_t'(value >> 2);
      default: divide_by_tiles = ctu_cnt_t'(value);
    endcase
  endfunction

  ctu_cnt_t [NumTiles:0] bound_q;
  ctu_cnt_t              pic_cols_q;
  ctu_cnt_t              pic_rows_q;
  logic     [       2:0] num_tiles_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bound_q     <= '0;
      pic_cols_q  <= '0;
      pic_rows_q  <= '0;
      num_tiles_q <= '0;
    end else begin
      bound_q[0]  <= '0;
      bound_q[1]  <= divide_by_tiles(prod1_q, tiles_q);
      bound_q[2]  <= divide_by_tiles(prod2_q, tiles_q);
      bound_q[3]  <= divide_by_tiles(prod3_q, tiles_q);
      bound_q[4]  <= cols_q;
      pic_cols_q  <= cols_q;
      pic_rows_q  <= rows_q;
      num_tiles_q <= tiles_q;
    end
  end

  // ===========================================================================
  // Tile columns
  // ===========================================================================

  always_comb begin
    geom_o.pic_ctu_cols = pic_cols_q;
    geom_o.pic_ctu_rows = pic_rows_q;
    geom_o.num_tiles    = num_tiles_q;
    for (int t = 0; t < NumTiles; t++) begin
      geom_o.tile[t] = '0;
      if (3'(t) < num_tiles_q) begin
        geom_o.tile[t].first_col = dy_ctu_coord_t'(bound_q[t]);
        if (3'(t + 1) == num_tiles_q) begin
          geom_o.tile[t].num_cols = bound_q[NumTiles] - bound_q[t];
        end else begin
          geom_o.tile[t].num_cols = bound_q[t+1] - bound_q[t];
        end
      end
    end
  end

`ifndef SYNTHESIS
  a_tiles_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni) num_tiles_q <= 3'(NumTiles));
  // The products wrap above ExactCols columns. The descriptor check rejects
  // such widths at START, but the registers may hold them while idle.
  a_bound_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                                   (num_tiles_q == 3'(NumTiles)) && (pic_cols_q <= CtuCntWidth'(ExactCols)) |->
                                   (bound_q[1] <= bound_q[2]) && (bound_q[2] <= bound_q[3]) &&
                                   (bound_q[3] <= bound_q[4]));
`endif

endmodule
