// =============================================================================
// dy_pack_out.sv : output FIFO of one AXI4-Stream
// =============================================================================

module dy_pack_out
  import dy_pkg::*;
  import dy_pack_pkg::*;
#(
    parameter type         axis_req_t = dy_axis_req_t,
    parameter type         axis_rsp_t = dy_axis_rsp_t,
    parameter int unsigned Depth      = 4
) (
    input logic clk_i,
    input logic rst_ni,

    // Beat of the stage register
    input logic          beat_valid_i,
    input dy_pack_beat_t beat_data_i,
    input logic          beat_last_i,
    input dy_tile_t      beat_dest_i,
    input logic          beat_first_i,

    // Room for a beat issued in this cycle
    output logic credit_o,

    output axis_req_t req_o,
    input  axis_rsp_t rsp_i
);

  typedef struct packed {
    dy_pack_beat_t data;
    logic          last;
    dy_tile_t      dest;
    logic          first;
  } out_beat_t;

  out_beat_t                       beat_in;
  out_beat_t                       head;
  logic                            head_valid;
  logic                            fifo_ready;
  logic      [$clog2(Depth+1)-1:0] count;

  assign beat_in.data  = beat_data_i;
  assign beat_in.last  = beat_last_i;
  assign beat_in.dest  = beat_dest_i;
  assign beat_in.first = beat_first_i;

  // The beat in the stage register already holds a place
  assign credit_o      = (32'(count) + 32'(beat_valid_i)) < Depth;

  dy_fifo #(
      .data_t(out_beat_t),
      .Depth (Depth)
  ) u_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (beat_valid_i),
      .in_ready_o (fifo_ready),
      .in_data_i  (beat_in),
      .out_valid_o(head_valid),
      .out_ready_i(rsp_i.tready),
      .out_data_o (head),
      .count_o    (count)
  );

  always_comb begin
    req_o        = '0;
    req_o.tdata  = head.data;
    req_o.tlast  = head.last;
    req_o.tdest  = head.dest;
    req_o.tuser  = head.first;
    req_o.tvalid = head_valid;
  end

`ifndef SYNTHESIS
  // ===========================================================================
  // Assertions
  // ===========================================================================

  a_out_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) beat_valid_i |-> fifo_ready);

  a_tvalid_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    req_o.tvalid && !rsp_i.tready |=> req_o.tvalid && $stable(
      req_o.tdata
  ) && $stable(
      req_o.tlast
  ) && $stable(
      req_o.tdest
  ) && $stable(
      req_o.tuser
  ));
`endif

endmodule
