// =============================================================================
// dy_model_pkg.sv : transaction-level reference model of the engine
// =============================================================================
//
// Usage
//
//   dy_model_picture pic = new(width, height, Cfg.BitDepth);
//   dy_model_job     job = new();
//   dy_model         m   = new(Cfg);
//
//   void'(pic.load_yuv(file_name));            // or fill_flat, fill_ramp, fill_noise
//   job.set_picture(width, height, Cfg.BitDepth, tile_cols, pic_qp);
//   job.set_default_lambda(Cfg.BitDepth);      // or program job.lambda[], lambda_satd[]
//   job.set_default_weights();                 // or program job.weights
//   job.thresh = '0;                           // th32, th16, th8
//   job.desc.qpmap_en = 1; job.qp_map = ...;   // optional, one byte per CTU
//   m.search = DyModelFast;                    // or DyModelExhaustive
//   m.run(pic, job);
//
// After run, m.error is empty when the descriptor was accepted, and then
// m.syn_beats[tile] and m.rec_beats[tile] hold the expected stream beats of
// each tile in order, m.syn_notes and m.rec_notes name each beat, m.recon is
// the reconstructed picture before any loop filter, m.ctus[tile] holds a
// dy_model_ctu per CTU with its decisions, m.luma_mode_count counts the chosen
// modes per PU size, and m.luma_cost and m.chroma_cost sum the decided costs.
// m.describe_syntax(), m.describe_recon() and the static describe_*
// functions print the fields of a beat.
// m.with_pruner (on by default) puts the gradient-histogram modes of
// dy_model_pruner into the candidate list. With it off the list holds
// planar, DC and the MPMs only. A different pruner is added by extending
// dy_model and overriding pruner_modes().
// dy_model::save_syntax() and dy_model_picture::save_yuv() write the files
// that dy_hevc_stream.py turns into an H.265 stream for ffmpeg.
//
//   dy_model_decoder d = new(Cfg.BitDepth, Cfg.NumRdoCand);
//   d.decode(job, pic, syn_beats, rec_beats);  // pic may be null
//
// The decoder rebuilds the picture (d.pic) from syntax beats alone, checks the
// recon beats against it and counts faults in d.error_count. Given the
// original picture it also checks every fast-mode decision against the
// neighbors the decoder sees, with the pruner modes when d.with_pruner is
// set (the default). It accepts the beats of the design as well.
//
// dy_model_lib holds the block functions as static methods: reference
// substitution and filtering, prediction, MPM and candidate list, SATD and
// shortlist, forward and inverse transforms, quantization, scans, rate and
// cost. Blocks are dy_model_blk_t, sample (x, y) at index y * n + x.
// Reference sets are dy_model_refs_t with p[-1][y] at index y, the corner at
// ModelRefCorner and p[x][-1] at ModelRefTop + x.

package dy_model_pkg;

  import dy_pkg::*;

  // ===========================================================================
  // Types
  // ===========================================================================

  localparam int ModelMaxBlk = 1024;
  localparam int ModelMaxCand = 6;
  localparam int ModelMaxRefSide = 32;
  localparam int ModelRefCorner = 2 * ModelMaxRefSide;
  localparam int ModelRefTop = 2 * ModelMaxRefSide + 1;
  localparam int ModelRefSize = 4 * ModelMaxRefSide + 1;
  localparam int ModelBitsMax = (1 << BitsWidth) - 1;

  localparam int ScanDiag = 0;
  localparam int ScanHor = 1;
  localparam int ScanVer = 2;

  typedef int dy_model_blk_t[ModelMaxBlk];
  typedef int dy_model_refs_t[ModelRefSize];
  typedef bit dy_model_avail_t[ModelRefSize];

  typedef enum int {
    DyModelFast       = 0,
    DyModelExhaustive = 1
  } dy_model_search_e;

  // RDO outcome of one candidate block
  typedef struct {
    int            size;
    int            mode;
    longint        cost;
    longint        sse;
    int            bits;
    int            nonzero;
    int            mpm[3];
    bit            mpm_flag;
    int            mpm_idx;
    int            rem;
    int            scan;
    dy_model_blk_t scanned;
    dy_model_blk_t recon;
  } dy_model_result_t;

  typedef struct packed {
    logic [StreamWidth-1:0] tdata;
    logic                   tlast;
    logic                   tuser;
    logic [1:0]             tdest;
  } dy_model_beat_t;

  // ===========================================================================
  // Classes
  // ===========================================================================

  `include "dy_model_lib.svh"
  `include "dy_model_data.svh"
  `include "dy_model_pruner.svh"
  `include "dy_model_enc.svh"
  `include "dy_model_dec.svh"

endpackage
