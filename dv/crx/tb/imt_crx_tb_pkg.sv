// Receiver top-level testbench package

package imt_crx_tb_pkg;
  import imt_crx_model_pkg::*;
  import imt_crx_chan_pkg::*;
  `include "imt_crx_params.vh"
  `include "imt_crx_regmap.vh"
  `include "imt_crx_apb_agent.sv"
  `include "imt_crx_driver.sv"
  `include "imt_crx_cov.sv"
  `include "imt_crx_scoreboard.sv"
  `include "imt_crx_random.sv"
  `include "imt_crx_env.sv"
  `include "imt_crx_test_base.sv"
  `include "imt_crx_tests.sv"
endpackage
