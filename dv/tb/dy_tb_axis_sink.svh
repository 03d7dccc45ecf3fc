// =============================================================================
// dy_tb_axis_sink.svh : AXI4-Stream sink with backpressure and framing checks
// =============================================================================

typedef class dy_tb_scoreboard;

class dy_tb_axis_sink;

  virtual dy_tb_axis_if vif;
  dy_tb_stream_e        stream;
  dy_tb_scoreboard      scoreboard;

  // Behaviour
  int unsigned          ready_percent                                                       = 100;
  longint unsigned      stall_from;
  longint unsigned      stall_until;
  int unsigned          stall_min;  // repeated stalls when stall_max is nonzero
  int unsigned          stall_max;
  int unsigned          stall_gap_min;
  int unsigned          stall_gap_max;
  bit                   drop_cut;  // a cut packet is expected after a reset

  // State
  longint unsigned      cycle;
  longint unsigned      last_activity;
  bit                   ready_now;
  dy_tb_packet          open                                                    [NumTiles];
  int                   last_tile                                                           = -1;

  // Statistics
  longint unsigned      beats;
  longint unsigned      stalled_valid;  // stall cycles with TVALID high
  int unsigned          stalls;
  int unsigned          packets;
  int unsigned          cut_packets;
  int unsigned          errors;

  function new(virtual dy_tb_axis_if vif, dy_tb_stream_e stream, dy_tb_scoreboard scoreboard);
    this.vif        = vif;
    this.stream     = stream;
    this.scoreboard = scoreboard;
  endfunction

  function void error(string text);
    $display("ERROR: %s", $sformatf("%s stream: %s", stream.name(), text));
    errors++;
  endfunction

  // ===========================================================================
  // Beat handling
  // ===========================================================================

  function void take(dy_tb_beat_t data, bit last, int unsigned tile, bit first);
    beats++;
    last_activity = cycle;

    if (first) begin
      if (open[tile] != null) begin
        if (drop_cut) begin
          cut_packets++;
        end else begin
          error($sformatf(
                "TUSER inside an open packet of tile %0d (beat %0d)", tile, open[tile].beat.size()
                ));
        end
      end
      open[tile]        = new();
      open[tile].stream = stream;
      open[tile].tile   = tile;
      scoreboard.packet_start(stream, tile, data[15:10]);
    end else if (open[tile] == null) begin
      error($sformatf("beat of tile %0d outside a packet (TUSER missing)", tile));
      return;
    end

    // Another tile's packet is open: it was cut at this point
    if (last_tile >= 0 && last_tile != int'(tile) && open[last_tile] != null) begin
      open[last_tile].switch_at.push_back(open[last_tile].beat.size());
    end
    last_tile = tile;

    open[tile].beat.push_back(data);
    if (last) begin
      packets++;
      scoreboard.receive(open[tile]);
      open[tile] = null;
    end
  endfunction

  // Packets cut by a reset are dropped, and the sink starts afresh
  function void flush_after_reset();
    foreach (open[t]) begin
      if (open[t] != null) cut_packets++;
      open[t] = null;
    end
    last_tile = -1;
  endfunction

  function bit idle();
    foreach (open[t]) if (open[t] != null) return 0;
    return 1;
  endfunction

  task run();
    vif.cb.tready <= 1'b0;
    ready_now = 0;
    forever begin
      @(vif.cb);
      cycle++;
      if (ready_now && vif.cb.tvalid) begin
        take(vif.cb.tdata, vif.cb.tlast, vif.cb.tdest, vif.cb.tuser);
      end
      if (!ready_now && vif.cb.tvalid && cycle > stall_from && cycle <= stall_until)
        stalled_valid++;
      if (stall_max != 0 && cycle >= stall_until) begin
        stall_from  = cycle + $urandom_range(stall_gap_max, stall_gap_min);
        stall_until = stall_from + $urandom_range(stall_max, stall_min);
        stalls++;
      end
      ready_now = $urandom_range(99) < ready_percent;
      if (cycle >= stall_from && cycle < stall_until) ready_now = 0;
      vif.cb.tready <= ready_now;
    end
  endtask

endclass
