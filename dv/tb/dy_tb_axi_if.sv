// =============================================================================
// dy_tb_axi_if.sv : AXI4 read slave signals, clocking and checks
// =============================================================================

interface dy_tb_axi_if (
    input logic clk,
    input logic rst_n
);

  import dy_pkg::*;

  localparam int unsigned PageBytes = 4096;
  localparam int unsigned BeatBytes = StreamWidth / 8;

  // Read address
  logic [   TagWidth-1:0] ar_id;
  logic [  AddrWidth-1:0] ar_addr;
  logic [            7:0] ar_len;
  logic [            2:0] ar_size;
  logic [            1:0] ar_burst;
  logic                   ar_lock;
  logic [            3:0] ar_cache;
  logic [            2:0] ar_prot;
  logic [            3:0] ar_qos;
  logic                   ar_valid;
  logic                   ar_ready;

  // Read data
  logic [   TagWidth-1:0] r_id;
  logic [StreamWidth-1:0] r_data;
  logic [            1:0] r_resp;
  logic                   r_last;
  logic                   r_valid;
  logic                   r_ready;

  clocking cb @(posedge clk);
    default input #1step output #1;
    input ar_id, ar_addr, ar_len, ar_size, ar_burst, ar_lock, ar_cache;
    input ar_prot, ar_qos, ar_valid, r_ready;
    output ar_ready, r_id, r_data, r_resp, r_last, r_valid;
  endclocking

  // ===========================================================================
  // Protocol checks
  // ===========================================================================

`ifndef SYNTHESIS
  int unsigned failures = 0;

  logic [12:0] burst_end;
  assign burst_end = {1'b0, ar_addr[11:0]} + 13'((32'(ar_len) + 1) << ar_size);

  assert property (@(posedge clk) disable iff (!rst_n) ar_valid |-> burst_end <= 13'(PageBytes))
  else begin
    failures++;
    if (failures <= 10)
      $display("ERROR: %s", $sformatf("AXI: burst at %h, ARLEN %0d crosses 4 KB", ar_addr, ar_len));
  end

  assert property (@(posedge clk) disable iff (!rst_n) ar_valid |-> ar_size == 3'($clog2(
      BeatBytes
  )))
  else begin
    failures++;
    if (failures <= 10) $display("ERROR: %s", $sformatf("AXI: ARSIZE %0d", ar_size));
  end

  assert property (@(posedge clk) disable iff (!rst_n) ar_valid |-> ar_burst == AxiBurstIncr)
  else begin
    failures++;
    if (failures <= 10) $display("ERROR: %s", $sformatf("AXI: ARBURST %0d", ar_burst));
  end

  assert property (@(posedge clk) disable iff (!rst_n) ar_valid |-> ar_len <= 8'd7)
  else begin
    failures++;
    if (failures <= 10) $display("ERROR: %s", $sformatf("AXI: ARLEN %0d above 7", ar_len));
  end

  assert property (@(posedge clk) disable iff (!rst_n) ar_valid |-> ar_addr[3:0] == 4'd0)
  else begin
    failures++;
    if (failures <= 10)
      $display("ERROR: %s", $sformatf("AXI: ARADDR %h not beat aligned", ar_addr));
  end

  assert property (@(posedge clk) disable iff (!rst_n)
                   ar_valid |-> {ar_lock, ar_cache, ar_prot, ar_qos} == '0)
  else begin
    failures++;
    if (failures <= 10)
      $display("ERROR: %s", $sformatf("AXI: ARLOCK, ARCACHE, ARPROT or ARQOS nonzero"));
  end

  assert property (@(posedge clk) disable iff (!rst_n) ar_valid && !ar_ready |=> ar_valid)
  else begin
    failures++;
    if (failures <= 10) $display("ERROR: %s", $sformatf("AXI: ARVALID withdrawn before ARREADY"));
  end

  assert property (@(posedge clk) disable iff (!rst_n) ar_valid && !ar_ready |=> $stable(
      {ar_id, ar_addr, ar_len, ar_size, ar_burst}
  ))
  else begin
    failures++;
    if (failures <= 10) $display("ERROR: %s", $sformatf("AXI: AR payload changed before ARREADY"));
  end

  assert property (@(posedge clk) !rst_n |-> !ar_valid && !r_ready)
  else begin
    failures++;
    if (failures <= 10) $display("ERROR: %s", $sformatf("AXI: ARVALID or RREADY high in reset"));
  end

  // RREADY high from the third cycle after reset, behind the synchronizer
  assert property (@(posedge clk) disable iff (!rst_n)
                   $past(rst_n, 1) && $past(rst_n, 2) && $past(rst_n, 3) |-> r_ready)
  else begin
    failures++;
    if (failures <= 10) $display("ERROR: %s", $sformatf("AXI: RREADY low outside reset"));
  end

  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(ar_valid))
  else begin
    failures++;
    if (failures <= 10) $display("ERROR: %s", $sformatf("AXI: ARVALID unknown"));
  end
`endif

endinterface
