// Top-level testbench package

package imt_tb_pkg;
  import imt_model_pkg::*;
  import imt_top_model_pkg::*;
  `include "imt_params.vh"
  `include "imt_regmap.vh"
  `include "imt_apb_agent.sv"
  `include "imt_channel.sv"
  `include "imt_rx_driver.sv"
  `include "imt_tx_source.sv"
  `include "imt_env.sv"
  `include "imt_txn.sv"
  `include "imt_cov.sv"
  `include "imt_random.sv"
  `include "imt_erase_count.sv"
  `include "imt_erase_test.sv"
  `include "imt_drop_test.sv"
  `include "imt_test.sv"
endpackage
