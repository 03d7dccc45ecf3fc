// =============================================================================
// dy_tb_replay.svh : stream source that plays expected beats back
// =============================================================================

// Drives the model's beats into the sinks in place of the design, to check
// the sinks, the scoreboard and the structural checks against the model
class dy_tb_replay;

  virtual dy_tb_axis_src_if vif;
  dy_model_beat_t           beat         [NumTiles][$];
  int unsigned              valid_percent               = 80;
  int                       tile                        = -1;
  bit                       offered;

  function new(virtual dy_tb_axis_src_if vif);
    this.vif = vif;
  endfunction

  function bit empty();
    foreach (beat[t]) if (beat[t].size() != 0) return 0;
    return !offered;
  endfunction

  // Another tile is picked at packet boundaries only, among the tiles whose
  // next CTU is in the lowest row left, so no tile leads by two rows
  function int pick();
    int list[$];
    int row;
    row = 1 << 30;
    foreach (beat[t]) begin
      if (beat[t].size() != 0 && int'(beat[t][0].tdata[15:10]) < row) row = beat[t][0].tdata[15:10];
    end
    foreach (beat[t]) begin
      if (beat[t].size() != 0 && int'(beat[t][0].tdata[15:10]) == row) list.push_back(t);
    end
    if (list.size() == 0) return -1;
    return list[$urandom_range(list.size()-1)];
  endfunction

  task run();
    dy_model_beat_t head;
    vif.cb.tvalid <= 1'b0;
    offered = 0;
    forever begin
      @(vif.cb);
      if (offered && vif.cb.tready) begin
        head = beat[tile].pop_front();
        if (head.tlast) tile = -1;
        offered = 0;
      end
      if (!offered && $urandom_range(99) < valid_percent) begin
        if (tile < 0) tile = pick();
        if (tile >= 0) begin
          head    = beat[tile][0];
          offered = 1;
          vif.cb.tdata <= head.tdata;
          vif.cb.tlast <= head.tlast;
          vif.cb.tuser <= head.tuser;
          vif.cb.tdest <= head.tdest;
        end
      end
      vif.cb.tvalid <= offered;
    end
  endtask

endclass
