// =============================================================================
// dy_tb_pkg.sv : top-level testbench classes
// =============================================================================

package dy_tb_pkg;

  import dy_pkg::*;
  import dy_model_pkg::*;

`ifdef DY_VARIANT_10B
  localparam dy_cfg_t TbCfg = DyCfg10bit;
`else
  localparam dy_cfg_t TbCfg = DyCfg8bit;
`endif

  localparam int unsigned MaxOutstandingBursts = TbCfg.MaxOutstanding;

  `include "dy_tb_picture.svh"
  `include "dy_tb_job.svh"
  `include "dy_tb_reach.svh"
  `include "dy_tb_records.svh"
  `include "dy_tb_cov.svh"
  `include "dy_tb_apb_agent.svh"
  `include "dy_tb_axi_slave.svh"
  `include "dy_tb_axis_sink.svh"
  `include "dy_tb_scoreboard.svh"
  `include "dy_tb_replay.svh"
  `include "dy_tb_chain.svh"
  `include "dy_tb_env.svh"

endpackage
