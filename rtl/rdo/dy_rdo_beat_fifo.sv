// =============================================================================
// dy_rdo_beat_fifo.sv : RAM-backed beat FIFO with a flop head
// =============================================================================

module dy_rdo_beat_fifo #(
    parameter  type         data_t     = logic,
    parameter  int unsigned Depth      = 32,
    localparam int unsigned PtrWidth   = $clog2(Depth),
    localparam int unsigned CountWidth = $clog2(Depth + 3)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic  in_valid_i,
    input data_t in_data_i,

    output logic  out_valid_o,
    input  logic  out_ready_i,
    output data_t out_data_o,

    output logic [CountWidth-1:0] count_o
);

  localparam int unsigned Width = $bits(data_t);
  localparam int unsigned HeadDepth = 2;

  // ===========================================================================
  // RAM body
  // ===========================================================================

  logic [  PtrWidth-1:0] wr_ptr_q;
  logic [  PtrWidth-1:0] rd_ptr_q;
  logic [CountWidth-1:0] ram_count_q;
  logic                  read;
  logic                  read_pending_q;
  logic [     Width-1:0] ram_rdata;
  logic [           1:0] head_count_q;
  logic                  pop;

  // Read ahead only while the head has room for the word in flight
  assign read = (ram_count_q != '0) && (32'(head_count_q) + 32'(read_pending_q) < HeadDepth);
  assign pop  = out_valid_o && out_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q       <= '0;
      rd_ptr_q       <= '0;
      ram_count_q    <= '0;
      read_pending_q <= 1'b0;
    end else begin
      if (in_valid_i) begin
        wr_ptr_q <= wr_ptr_q + 1'b1;
      end
      if (read) begin
        rd_ptr_q <= rd_ptr_q + 1'b1;
      end
      ram_count_q    <= ram_count_q + CountWidth'(in_valid_i) - CountWidth'(read);
      read_pending_q <= read;
    end
  end

  dy_ram_1r1w #(
      .Depth(Depth),
      .Width(Width)
  ) u_ram (
      .clk_i  (clk_i),
      .we_i   (in_valid_i),
      .waddr_i(wr_ptr_q),
      .wdata_i(in_data_i),
      .re_i   (read),
      .raddr_i(rd_ptr_q),
      .rdata_o(ram_rdata)
  );

  // ===========================================================================
  // Two-entry head
  // ===========================================================================

  data_t head_q[HeadDepth];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_count_q <= '0;
    end else begin
      head_count_q <= head_count_q + 2'(read_pending_q) - 2'(pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (pop) begin
      head_q[0] <= head_q[1];
    end
    if (read_pending_q) begin
      if (head_count_q == 2'd0 || (head_count_q == 2'd1 && pop)) begin
        head_q[0] <= data_t'(ram_rdata);
      end else if (head_count_q == 2'd1 || pop) begin
        head_q[1] <= data_t'(ram_rdata);
      end
    end
  end

  assign out_valid_o = (head_count_q != '0);
  assign out_data_o  = head_q[0];
  assign count_o     = ram_count_q + CountWidth'(read_pending_q) + CountWidth'(head_count_q);

`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                                   in_valid_i |-> count_o < CountWidth'(Depth));
  a_head_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) head_count_q <= 2'(HeadDepth));
  a_out_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                                   out_valid_o && !out_ready_i |=> out_valid_o &&
                                   $stable(
      out_data_o
  ));
`endif

endmodule
