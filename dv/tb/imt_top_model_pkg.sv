// Block-level reference model package

package imt_top_model_pkg;
  import imt_model_pkg::*;
  `include "imt_params.vh"
  `include "imt_regmap.vh"
  `include "imt_reg_model.sv"
  `include "imt_tx_model.sv"
  `include "imt_rx_model.sv"
endpackage
