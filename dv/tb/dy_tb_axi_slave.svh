// =============================================================================
// dy_tb_axi_slave.svh : AXI4 read slave with latency and error injection
// =============================================================================

class dy_tb_axi_burst;
  bit              [ TagWidth-1:0] id;
  bit              [AddrWidth-1:0] addr;
  int unsigned                     len;
  longint unsigned                 due;
  int unsigned                     beat;
endclass

// Read beat that answers no burst, as left over from before a reset
class dy_tb_axi_stale;
  bit [   TagWidth-1:0] id;
  bit [            1:0] resp;
  bit                   last;
  bit [StreamWidth-1:0] data;
endclass

class dy_tb_axi_slave;

  virtual dy_tb_axi_if                vif;

  // Memory, bytes by address
  byte unsigned                       mem[bit                           [AddrWidth-1:0]];

  // Behaviour
  int unsigned                        latency                                             = 150;
  int unsigned                        gap_percent                                         = 10;
  int unsigned                        arready_percent                                     = 90;
  bit                  [TagWidth-1:0] expected_id;
  bit                  [         1:0] error_resp[longint unsigned];

  // State
  dy_tb_axi_burst                     pending                      [$];
  longint unsigned                    cycle;
  longint unsigned                    beats_sent;
  longint unsigned                    last_activity;
  bit                                 ar_ready_now;
  bit                                 r_valid_now;
  bit                                 stale_now;

  // Beats sent ahead of any burst beat, whatever the design asked for
  dy_tb_axi_stale                     stale_beats                  [$];
  int unsigned                        stale_sent;

  // Statistics
  int unsigned                        bursts;
  int unsigned                        max_outstanding;
  int unsigned                        crossings;
  int unsigned                        stray_reads;
  int unsigned                        errors_injected;
  dy_tb_axi_burst                     error_bursts                 [$];
  int unsigned                        errors;

  function new(virtual dy_tb_axi_if vif);
    this.vif = vif;
  endfunction

  // ===========================================================================
  // Memory image
  // ===========================================================================

  function void write_byte(bit [AddrWidth-1:0] addr, byte unsigned value);
    mem[addr] = value;
  endfunction

  // Rows of a plane, with the stride padding filled with noise so that a
  // design that uses padding bytes mismatches the model
  function void load_plane(dy_tb_picture picture, int p, bit [AddrWidth-1:0] base,
                           int unsigned stride, int unsigned sample_bytes);
    int unsigned row_bytes;
    int unsigned fill;
    shortint unsigned value;
    row_bytes = picture.plane_width(p) * sample_bytes;
    for (int unsigned y = 0; y < picture.plane_height(p); y++) begin
      fill = (y + 1 == picture.plane_height(p)) ? (row_bytes + 15) / 16 * 16 : stride;
      for (int unsigned b = 0; b < fill; b++) begin
        if (b < row_bytes) begin
          value = picture.get(p, b / sample_bytes, y);
          write_byte(base + y * stride + b,
                     byte'(sample_bytes == 2 && b % 2 == 1 ? value >> 8 : value));
        end else begin
          write_byte(base + y * stride + b, byte'($urandom));
        end
      end
    end
  endfunction

  // Bits 15:10 of a 10-bit sample are ignored by the design, so they carry
  // noise here
  function void dirty_high_bits(dy_tb_picture picture, int p, bit [AddrWidth-1:0] base,
                                int unsigned stride);
    bit [AddrWidth-1:0] addr;
    for (int unsigned y = 0; y < picture.plane_height(p); y++) begin
      for (int unsigned x = 0; x < picture.plane_width(p); x++) begin
        addr = base + y * stride + 2 * x + 1;
        mem[addr] = mem[addr] | byte'($urandom_range(63) << 2);
      end
    end
  endfunction

  function void load_qpmap(dy_tb_job job);
    int unsigned size;
    size = (job.qpmap.size() + 15) / 16 * 16;
    for (int unsigned i = 0; i < size; i++) begin
      write_byte(job.qpmap_base + i, i < job.qpmap.size() ? byte'(job.qpmap[i]) : byte'($urandom));
    end
  endfunction

  // ===========================================================================
  // Bus process
  // ===========================================================================

  function void idle();
    vif.cb.ar_ready <= 1'b0;
    vif.cb.r_valid  <= 1'b0;
    vif.cb.r_id     <= '0;
    vif.cb.r_data   <= '0;
    vif.cb.r_resp   <= '0;
    vif.cb.r_last   <= 1'b0;
    ar_ready_now = 0;
    r_valid_now  = 0;
    stale_now    = 0;
  endfunction

  function void add_stale_beat(bit [TagWidth-1:0] id, bit [1:0] resp, bit last);
    dy_tb_axi_stale beat;
    beat      = new();
    beat.id   = id;
    beat.resp = resp;
    beat.last = last;
    for (int w = 0; w < StreamWidth / 32; w++) beat.data[32*w+:32] = $urandom;
    stale_beats.push_back(beat);
  endfunction

  // True once the design has taken every stale beat
  function bit stale_drained();
    return stale_beats.size() == 0 && !(r_valid_now && stale_now);
  endfunction

  function bit [StreamWidth-1:0] beat_data(bit [AddrWidth-1:0] addr);
    bit [StreamWidth-1:0] data;
    for (int b = 0; b < StreamWidth / 8; b++) begin
      if (mem.exists(addr + b)) begin
        data[8*b+:8] = mem[addr+b];
      end else begin
        data[8*b+:8] = 8'hA5;
      end
    end
    return data;
  endfunction

  function void accept(dy_tb_axi_burst burst);
    bit [12:0] offset_end;
    int unsigned outstanding;
    bursts++;
    offset_end = {1'b0, burst.addr[11:0]} + 13'(16 * (burst.len + 1));
    if (offset_end > 13'h1000) crossings++;
    if (burst.id != expected_id) begin
      $display("ERROR: %s", $sformatf("AXI: ARID %0d, job tag %0d", burst.id, expected_id));
      errors++;
    end

    // The interface does not forbid reads outside the job's buffers, so they
    // are reported and answered with 0xA5 bytes, not failed
    for (int unsigned b = 0; b <= burst.len; b++) begin
      if (!mem.exists(burst.addr + 16 * b)) begin
        if (stray_reads < 4) begin
          $display("WARNING: AXI read of %h outside the picture and the QP map",
                   burst.addr + 16 * b);
        end
        stray_reads++;
        break;
      end
    end
    pending.push_back(burst);

    // Bursts of an earlier job still drain after a reset of the design, and
    // they no longer count against its limit
    outstanding = 0;
    foreach (pending[i]) if (pending[i].id == expected_id) outstanding++;
    if (outstanding > max_outstanding) max_outstanding = outstanding;
    if (outstanding > MaxOutstandingBursts) begin
      $display("ERROR: %s", $sformatf("AXI: %0d bursts outstanding", outstanding));
      errors++;
    end
  endfunction

  task run();
    dy_tb_axi_burst burst;
    dy_tb_axi_burst head;
    idle();
    forever begin
      @(vif.cb);
      cycle++;

      // Sampled handshakes of the cycle that just ended
      if (ar_ready_now && vif.cb.ar_valid) begin
        burst      = new();
        burst.id   = vif.cb.ar_id;
        burst.addr = vif.cb.ar_addr;
        burst.len  = vif.cb.ar_len;
        burst.due  = cycle + latency;
        burst.beat = 0;
        accept(burst);
        last_activity = cycle;
      end
      if (r_valid_now && vif.cb.r_ready && stale_now) begin
        void'(stale_beats.pop_front());
        stale_sent++;
        last_activity = cycle;
        r_valid_now = 0;
        stale_now = 0;
      end else if (r_valid_now && vif.cb.r_ready) begin
        head = pending[0];
        head.beat++;
        beats_sent++;
        last_activity = cycle;
        if (head.beat > head.len) void'(pending.pop_front());
        r_valid_now = 0;
      end

      // Next cycle
      ar_ready_now = $urandom_range(99) < arready_percent;
      vif.cb.ar_ready <= ar_ready_now;
      if (!r_valid_now && stale_beats.size() > 0) begin
        r_valid_now = 1;
        stale_now   = 1;
        vif.cb.r_id   <= stale_beats[0].id;
        vif.cb.r_data <= stale_beats[0].data;
        vif.cb.r_resp <= stale_beats[0].resp;
        vif.cb.r_last <= stale_beats[0].last;
      end else if (!r_valid_now) begin
        if (pending.size() > 0 && pending[0].due <= cycle && $urandom_range(
                99
            ) >= gap_percent) begin
          head = pending[0];
          r_valid_now = 1;
          vif.cb.r_id   <= head.id;
          vif.cb.r_data <= beat_data(head.addr + 16 * head.beat);
          vif.cb.r_last <= head.beat == head.len;
          if (error_resp.exists(beats_sent)) begin
            vif.cb.r_resp <= error_resp[beats_sent];
            errors_injected++;
            if (error_bursts.size() == 0 || error_bursts[$] != head) error_bursts.push_back(head);
          end else begin
            vif.cb.r_resp <= AxiRespOkay;
          end
        end
      end
      vif.cb.r_valid <= r_valid_now;
    end
  endtask

  function string summary();
    return $sformatf(
        {
          "AXI %0d bursts, %0d beats, %0d max outstanding, %0d crossings, ",
          "%0d errors injected, %0d stray reads, %0d stale beats"
        },
        bursts,
        beats_sent,
        max_outstanding,
        crossings,
        errors_injected,
        stray_reads,
        stale_sent
    );
  endfunction

endclass
