// =============================================================================
// dy_tb_records.svh : stream packet layout and field decoding
// =============================================================================

typedef bit [StreamWidth-1:0] dy_tb_beat_t;

typedef enum int {
  BeatHeader,
  BeatCu,
  BeatCoef,
  BeatRegion,
  BeatSynRegion,
  BeatSample
} dy_tb_beat_kind_e;

typedef enum int {
  StreamSyntax,
  StreamRecon
} dy_tb_stream_e;

class dy_tb_packet;
  dy_tb_stream_e stream;
  int unsigned tile;
  dy_tb_beat_t beat[$];
  dy_tb_beat_kind_e kind[$];
  int unsigned region_of_beat[$];
  string note[$];
  int unsigned switch_at[$];  // beat index where another tile cut in
  int unsigned layout_beats;  // packet length given by its own fields
  int unsigned ctu_x;
  int unsigned ctu_y;
endclass

class dy_tb_records;

  int unsigned width;
  int unsigned height;
  int unsigned bit_depth;
  int unsigned errors;

  function new(int unsigned width, int unsigned height, int unsigned bit_depth);
    this.width     = width;
    this.height    = height;
    this.bit_depth = bit_depth;
  endfunction

  // ===========================================================================
  // Geometry
  // ===========================================================================

  function int unsigned samples_per_beat();
    return bit_depth > 8 ? 8 : 16;
  endfunction

  function int unsigned region_beats();
    return (32 * 32 + 2 * 16 * 16) / samples_per_beat();
  endfunction

  function bit region_present(int unsigned ctu_x, int unsigned ctu_y, int unsigned region);
    return ctu_x * 64 + 32 * (region % 2) < width && ctu_y * 64 + 32 * (region / 2) < height;
  endfunction

  function int unsigned ctu_area(int unsigned ctu_x, int unsigned ctu_y);
    int unsigned w;
    int unsigned h;
    w = width - ctu_x * 64;
    h = height - ctu_y * 64;
    if (w > 64) w = 64;
    if (h > 64) h = 64;
    return w * h;
  endfunction

  static function int unsigned cu_size(dy_tb_beat_t beat);
    return 8 << beat[7:6];
  endfunction

  static function int unsigned cu_region(dy_tb_beat_t beat);
    return (beat[5:3] >= 4 ? 2 : 0) + (beat[2:0] >= 4 ? 1 : 0);
  endfunction

  // Coefficient beats that follow a CU beat
  static function int unsigned coef_beats(dy_tb_beat_t beat);
    int unsigned size;
    int unsigned count;
    size  = cu_size(beat);
    count = 0;
    if (beat[8]) begin
      for (int k = 0; k < 4; k++) count += beat[9+k] ? 2 : 0;
      count += (beat[13] ? 2 : 0) + (beat[14] ? 2 : 0);
    end else begin
      count += beat[9] ? size * size / 8 : 0;
      count += (beat[13] ? size * size / 32 : 0) + (beat[14] ? size * size / 32 : 0);
    end
    return count;
  endfunction

  // ===========================================================================
  // Splitting a flat beat list into packets
  // ===========================================================================

  // Returns the number of beats of the syntax packet that starts at index
  // start, filling in the kinds, or 0 when the list ends early
  function int unsigned region_area(int unsigned ctu_x, int unsigned ctu_y, int unsigned region);
    int unsigned x;
    int unsigned y;
    int unsigned w;
    int unsigned h;
    x = ctu_x * 64 + 32 * (region % 2);
    y = ctu_y * 64 + 32 * (region / 2);
    if (x >= width || y >= height) return 0;
    w = width - x;
    h = height - y;
    if (w > 32) w = 32;
    if (h > 32) h = 32;
    return w * h;
  endfunction

  // Header, then per present region a region beat and the CUs that cover
  // its in-picture area. Returns the packet length, or 0 when the list ends
  // early.
  function int unsigned layout_syntax(const ref dy_tb_beat_t beat[$], input int unsigned start,
                                      dy_tb_packet packet);
    int unsigned index;
    int unsigned area;
    int unsigned coefs;
    packet.ctu_x = beat[start][9:4];
    packet.ctu_y = beat[start][15:10];
    index = start;
    packet.kind.push_back(BeatHeader);
    packet.region_of_beat.push_back(0);
    index++;
    for (int unsigned r = 0; r < 4; r++) begin
      if (!region_present(packet.ctu_x, packet.ctu_y, r)) continue;
      if (index >= beat.size()) return 0;
      packet.kind.push_back(BeatSynRegion);
      packet.region_of_beat.push_back(r);
      index++;
      area = 0;
      while (area < region_area(
          packet.ctu_x, packet.ctu_y, r
      )) begin
        if (index >= beat.size()) return 0;
        packet.kind.push_back(BeatCu);
        packet.region_of_beat.push_back(r);
        area += cu_size(beat[index]) * cu_size(beat[index]);
        coefs = coef_beats(beat[index]);
        for (int unsigned i = 0; i < coefs; i++) begin
          packet.kind.push_back(BeatCoef);
          packet.region_of_beat.push_back(r);
        end
        index += 1 + coefs;
      end
    end
    if (index > beat.size()) return 0;
    return index - start;
  endfunction

  function int unsigned layout_recon(dy_tb_packet packet);
    int unsigned count;
    count = 1;
    packet.kind.push_back(BeatHeader);
    packet.region_of_beat.push_back(0);
    for (int unsigned r = 0; r < 4; r++) begin
      if (!region_present(packet.ctu_x, packet.ctu_y, r)) continue;
      packet.kind.push_back(BeatRegion);
      packet.region_of_beat.push_back(r);
      for (int unsigned i = 0; i < region_beats(); i++) begin
        packet.kind.push_back(BeatSample);
        packet.region_of_beat.push_back(r);
      end
      count += 1 + region_beats();
    end
    return count;
  endfunction

  // Packets of an expected stream, framed by its TLAST flags
  function void split(dy_tb_stream_e stream, int unsigned tile, const ref dy_tb_beat_t beat[$],
                      const ref bit last[$], const ref string note[$], ref dy_tb_packet packets[$]);
    dy_tb_packet packet;
    packet = null;
    foreach (beat[i]) begin
      if (packet == null) begin
        packet        = new();
        packet.stream = stream;
        packet.tile   = tile;
      end
      packet.beat.push_back(beat[i]);
      packet.note.push_back(i < note.size() ? note[i] : "");
      if (last[i]) begin
        classify(packet);
        if (packet.layout_beats != packet.beat.size()) begin
          $display(
              "ERROR: %s",
              $sformatf(
                  "records: expected %s packet of CTU (%0d,%0d) has %0d beats, its fields give %0d",
                  stream.name(), packet.ctu_x, packet.ctu_y, packet.beat.size(),
                  packet.layout_beats));
          errors++;
        end
        packets.push_back(packet);
        packet = null;
      end
    end
    if (packet != null) begin
      $display("ERROR: records: expected %s stream of tile %0d ends inside a packet",
               stream.name(), tile);
      errors++;
    end
  endfunction

  // Kinds of a received packet, laid out from its own contents
  function void classify(dy_tb_packet packet);
    dy_tb_beat_t list[$];
    packet.kind.delete();
    packet.region_of_beat.delete();
    packet.ctu_x = packet.beat[0][9:4];
    packet.ctu_y = packet.beat[0][15:10];
    if (packet.stream == StreamSyntax) begin
      list = packet.beat;
      packet.layout_beats = layout_syntax(list, 0, packet);
    end else begin
      packet.layout_beats = layout_recon(packet);
    end
    while (packet.kind.size() > packet.beat.size()) begin
      void'(packet.kind.pop_back());
      void'(packet.region_of_beat.pop_back());
    end
    while (packet.kind.size() < packet.beat.size()) begin
      packet.kind.push_back(BeatCoef);
      packet.region_of_beat.push_back(3);
    end
  endfunction

  // ===========================================================================
  // Field lists
  // ===========================================================================

  static function void header_fields(dy_tb_beat_t beat, ref string name[$], ref longint value[$]);
    name = '{"job tag", "CTU column", "CTU row", "tile", "CTU QP", "split64", "zero [127:26]"};
    value = '{
        beat[3:0],
        beat[9:4],
        beat[15:10],
        beat[17:16],
        longint'($signed(beat[24:18])),
        beat[25],
        longint'(|beat[127:26])
    };
  endfunction

  static function void syn_region_fields(dy_tb_beat_t beat, ref string name[$],
                                         ref longint value[$]);
    name  = '{"region", "split32", "split16", "zero [127:7]"};
    value = '{beat[1:0], beat[2], beat[6:3], longint'(|beat[127:7])};
  endfunction

  static function void cu_fields(dy_tb_beat_t beat, ref string name[$], ref longint value[$]);
    name = '{
        "CU x8",
        "CU y8",
        "log2 size - 3",
        "NxN",
        "cbf_luma",
        "cbf_cb",
        "cbf_cr",
        "intra_chroma_pred_mode",
        "chroma mode"
    };
    value = '{
        beat[2:0],
        beat[5:3],
        beat[7:6],
        beat[8],
        beat[12:9],
        beat[13],
        beat[14],
        beat[17:15],
        beat[23:18]
    };
    for (int k = 0; k < 4; k++) begin
      name.push_back($sformatf("PU%0d mode", k));
      value.push_back(beat[24+16*k+:6]);
      name.push_back($sformatf("PU%0d mpm flag", k));
      value.push_back(beat[30+16*k]);
      name.push_back($sformatf("PU%0d mpm_idx", k));
      value.push_back(beat[31+16*k+:2]);
      name.push_back($sformatf("PU%0d rem mode", k));
      value.push_back(beat[33+16*k+:5]);
      name.push_back($sformatf("PU%0d zero", k));
      value.push_back(beat[38+16*k+:2]);
    end
    name.push_back("zero [127:88]");
    value.push_back(longint'(|beat[127:88]));
  endfunction

  static function void region_fields(dy_tb_beat_t beat, ref string name[$], ref longint value[$]);
    name  = '{"region", "split32", "split16"};
    value = '{beat[1:0], beat[2], beat[6:3]};
    for (int k = 0; k < 16; k++) begin
      name.push_back($sformatf("QpY of 8x8 block %0d", k));
      value.push_back(longint'($signed(beat[7+7*k+:7])));
    end
    name.push_back("zero [127:119]");
    value.push_back(longint'(|beat[127:119]));
  endfunction

  function void lane_fields(dy_tb_beat_kind_e kind, dy_tb_beat_t beat, ref string name[$],
                            ref longint value[$]);
    int unsigned lanes;
    int unsigned bits;
    name.delete();
    value.delete();
    lanes = kind == BeatCoef ? 8 : samples_per_beat();
    bits  = StreamWidth / lanes;
    for (int i = 0; i < lanes; i++) begin
      name.push_back($sformatf("%s %0d", kind == BeatCoef ? "level" : "sample", i));
      if (kind == BeatCoef) value.push_back(longint'($signed(beat[16*i+:16])));
      else value.push_back(longint'((beat >> (bits * i)) & ((1 << bits) - 1)));
    end
  endfunction

  function void fields(dy_tb_beat_kind_e kind, dy_tb_beat_t beat, ref string name[$],
                       ref longint value[$]);
    case (kind)
      BeatHeader:    header_fields(beat, name, value);
      BeatCu:        cu_fields(beat, name, value);
      BeatRegion:    region_fields(beat, name, value);
      BeatSynRegion: syn_region_fields(beat, name, value);
      default:       lane_fields(kind, beat, name, value);
    endcase
  endfunction

  // One line per differing field
  function string diff(dy_tb_beat_kind_e kind, dy_tb_beat_t expected, dy_tb_beat_t actual);
    string  exp_name [$];
    longint exp_value[$];
    string  act_name [$];
    longint act_value[$];
    string  text;
    fields(kind, expected, exp_name, exp_value);
    fields(kind, actual, act_name, act_value);
    text = "";
    foreach (exp_name[i]) begin
      if (exp_value[i] != act_value[i]) begin
        text = {
          text,
          $sformatf("\n      %-24s expected %0d, got %0d", exp_name[i], exp_value[i], act_value[i])
        };
      end
    end
    return text;
  endfunction

endclass
