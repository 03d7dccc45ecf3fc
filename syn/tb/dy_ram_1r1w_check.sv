// =============================================================================
// dy_ram_1r1w_check.sv : random check of one 1R1W RAM shape
// =============================================================================

module dy_ram_1r1w_check #(
    parameter int unsigned Depth = 64,
    parameter int unsigned Width = 64,
    parameter int unsigned Cycles = 4000,
    localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic clk_i,
    output logic done_o,
    output int   errors_o,
    output int   reads_o
);

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  logic                        we;
  logic        [AddrWidth-1:0] waddr;
  logic        [    Width-1:0] wdata;
  logic                        re;
  logic        [AddrWidth-1:0] raddr;
  logic        [    Width-1:0] rdata;
  int                          cycle;

  // Own xorshift generator, so both builds see the same stimulus
  int unsigned                 rng_state = 32'h2545_f491 ^ (Depth * 32'd977 + Width);

  function automatic int unsigned next_random();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 17;
    rng_state ^= rng_state << 5;
    return rng_state;
  endfunction

  function automatic int unsigned random_below(int unsigned limit);
    return next_random() % limit;
  endfunction

  function automatic logic [Width-1:0] random_word();
    logic [Width+31:0] word;
    for (int unsigned index = 0; index < (Width + 31) / 32; index++) begin
      word[32*index+:32] = next_random();
    end
    return word[Width-1:0];
  endfunction

  // Random address, often either side of a 32-word boundary, where rows of
  // 32, 64 and 128-word macros meet
  function automatic logic [AddrWidth-1:0] random_addr();
    int unsigned value;
    value = random_below(Depth);
    if (random_below(4) == 0) begin
      value = (value | 31) + random_below(2);
    end
    if (value >= Depth) begin
      value = Depth - 1;
    end
    return AddrWidth'(value);
  endfunction

  // Fill every word, run random traffic with read-write collisions, then
  // read every word back
  initial begin
    we     = 1'b0;
    waddr  = '0;
    wdata  = '0;
    re     = 1'b0;
    raddr  = '0;
    done_o = 1'b0;
    for (cycle = 0; cycle < 2 * Depth + Cycles; cycle++) begin
      @(negedge clk_i);
      if (cycle < Depth) begin
        we    = 1'b1;
        waddr = AddrWidth'(cycle);
        wdata = random_word();
        re    = 1'b0;
      end else if (cycle < Depth + Cycles) begin
        we    = (random_below(2) != 0);
        waddr = random_addr();
        wdata = random_word();
        re    = (random_below(5) < 3);
        raddr = (random_below(5) == 0) ? waddr : random_addr();
      end else begin
        we    = 1'b0;
        re    = 1'b1;
        raddr = AddrWidth'(cycle - Depth - Cycles);
      end
    end
    @(negedge clk_i);
    we = 1'b0;
    re = 1'b0;
    @(negedge clk_i);
    done_o = 1'b1;
  end

  // ===========================================================================
  // Device under test
  // ===========================================================================

  dy_ram_1r1w #(
      .Depth(Depth),
      .Width(Width)
  ) u_ram (
      .clk_i  (clk_i),
      .we_i   (we),
      .waddr_i(waddr),
      .wdata_i(wdata),
      .re_i   (re),
      .raddr_i(raddr),
      .rdata_o(rdata)
  );

  // ===========================================================================
  // Reference and check
  // ===========================================================================

  logic [Width-1:0] ref_mem   [Depth];
  logic [Width-1:0] expected;
  logic             read_seen;

  int               trace_fd;

  initial begin
    trace_fd  = $fopen($sformatf("%s_%0dx%0d.trace", "1r1w", Depth, Width), "w");
    errors_o  = 0;
    reads_o   = 0;
    read_seen = 1'b0;
    expected  = '0;
  end

  // Read before write, so a collision returns the old word
  always @(posedge clk_i) begin
    if (read_seen) begin
      $fdisplay(trace_fd, "1r1w %0dx%0d %h", Depth, Width, rdata);
      if (rdata !== expected) begin
        errors_o++;
        $error("dy_ram_1r1w %0dx%0d: read data %h, expected %h", Depth, Width, rdata, expected);
      end
    end
    if (re) begin
      expected  = ref_mem[raddr];
      read_seen = 1'b1;
      reads_o++;
    end
    if (we) begin
      ref_mem[waddr] = wdata;
    end
  end

endmodule
