// =============================================================================
// dy_sched_formal.sv : proof harness of the pass scheduler
// =============================================================================

module dy_sched_formal
  import dy_pkg::*;
#(
    parameter int unsigned NumReq = 2
) (
    input logic clk_i,
    input logic rst_ni,

    input logic start_i,

    input logic     [NumTiles-1:0][NumReq-1:0]      req_valid_i,
    input dy_pass_t [NumTiles-1:0][NumReq-1:0]      req_pass_i,
    input logic     [NumTiles-1:0][NumReq-1:0][1:0] req_class_i,
    input logic     [NumTiles-1:0][NumReq-1:0]      req_burst_i,

    input logic                     open_fire_i,
    input dy_tile_t                 open_tile_i,
    input dy_level_t                open_level_i,
    input logic                     open_chroma_i,
    input logic      [NumTiles-1:0] open_done_i,

    input logic pass_ready_i
);

  logic     [NumTiles-1:0][NumReq-1:0] grant;
  logic                                pass_valid;
  dy_pass_t                            pass;

  dy_sched #(
      .NumReq(NumReq)
  ) u_sched (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .start_i      (start_i),
      .req_valid_i  (req_valid_i),
      .req_pass_i   (req_pass_i),
      .req_class_i  (req_class_i),
      .req_burst_i  (req_burst_i),
      .grant_o      (grant),
      .open_fire_i  (open_fire_i),
      .open_tile_i  (open_tile_i),
      .open_level_i (open_level_i),
      .open_chroma_i(open_chroma_i),
      .open_done_i  (open_done_i),
      .pass_valid_o (pass_valid),
      .pass_ready_i (pass_ready_i),
      .pass_o       (pass)
  );

  // ===========================================================================
  // Environment
  // ===========================================================================

  // Reset in the first cycle
  logic started_q = 1'b0;

  always @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  // One capture per tile at a time, and a done pulse only for a capture in
  // progress, as the neighbor manager signals them. Every requester of tile
  // t asks for passes of tile t.
  logic [NumTiles-1:0] capture_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      capture_q <= '0;
    end else begin
      for (int t = 0; t < NumTiles; t++) begin
        if (open_done_i[t]) begin
          capture_q[t] <= 1'b0;
        end
        if (open_fire_i && open_tile_i == dy_tile_t'(t)) begin
          capture_q[t] <= 1'b1;
        end
      end
    end
  end

  always @* begin
    if (!started_q) begin
      assume (!rst_ni);
    end
    for (int t = 0; t < NumTiles; t++) begin
      for (int r = 0; r < NumReq; r++) begin
        assume (req_pass_i[t][r].tile == dy_tile_t'(t));
      end
    end
    if (rst_ni) begin
      assume (!open_fire_i || !capture_q[open_tile_i]);
      assume ((open_done_i & ~capture_q) == '0);
    end
  end

  // A pass can start
  always @* begin
    if (started_q && rst_ni) begin
      cover (pass_valid && pass_ready_i);
    end
  end

endmodule
