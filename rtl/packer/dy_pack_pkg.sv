// =============================================================================
// dy_pack_pkg.sv : region entries and headers of both streams
// =============================================================================

package dy_pack_pkg;
  import dy_pkg::*;

  // ===========================================================================
  // Types
  // ===========================================================================

  typedef logic [StreamWidth-1:0] dy_pack_beat_t;

  // Region fields that both streams queue
  typedef struct packed {
    dy_tile_t      tile;
    logic          buffer;
    dy_ctu_coord_t ctu_x;
    dy_ctu_coord_t ctu_y;
    dy_qp_t        qp;
    logic [1:0]    region;
    logic          first;
    logic          last;
    logic          split32;
    logic [3:0]    split16;
  } dy_pack_entry_t;

  // ===========================================================================
  // Functions
  // ===========================================================================

  // A 16x16 split flag is kept only for a 16x16 inside the picture
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic dy_pack_entry_t pack_entry(dy_region_info_t info);
    /* verilator lint_on UNUSEDSIGNAL */
    pack_entry.tile    = info.tile;
    pack_entry.buffer  = info.buffer;
    pack_entry.ctu_x   = info.ctu_x;
    pack_entry.ctu_y   = info.ctu_y;
    pack_entry.qp      = info.qp;
    pack_entry.region  = info.region;
    pack_entry.first   = info.first;
    pack_entry.last    = info.last;
    pack_entry.split32 = info.split32;
    for (int k = 0; k < 4; k++) begin
      pack_entry.split16[k] = info.split16[k] && info.blk[4*k].in_pic;
    end
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic dy_pack_beat_t ctu_header(dy_tag_t tag, dy_pack_entry_t entry);
    /* verilator lint_on UNUSEDSIGNAL */
    ctu_header        = '0;
    ctu_header[3:0]   = tag;
    ctu_header[9:4]   = entry.ctu_x;
    ctu_header[15:10] = entry.ctu_y;
    ctu_header[17:16] = entry.tile;
    ctu_header[24:18] = entry.qp;
    ctu_header[25]    = 1'b1;
  endfunction

  // The recon stream adds the QpY of each block above bit 6
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic dy_pack_beat_t region_header(dy_pack_entry_t entry);
    /* verilator lint_on UNUSEDSIGNAL */
    region_header      = '0;
    region_header[1:0] = entry.region;
    region_header[2]   = entry.split32;
    region_header[6:3] = entry.split16;
  endfunction

endpackage
