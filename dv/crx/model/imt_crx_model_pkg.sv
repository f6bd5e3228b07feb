// Receiver reference model package

package imt_crx_model_pkg;
  `include "imt_crx_params.vh"
  `include "imt_crx_regmap.vh"
  `include "imt_crx_demap.vh"
  `include "imt_crx_bps.vh"
  `include "imt_crx_conv.sv"
  `include "imt_crx_cfg.sv"
  `include "imt_crx_words.sv"
  `include "imt_crx_regs_model.sv"
  `include "imt_crx_in_model.sv"
  `include "imt_crx_fir_model.sv"
  `include "imt_crx_nco_model.sv"
  `include "imt_crx_bps_model.sv"
  `include "imt_crx_pilot_model.sv"
  `include "imt_crx_step_source.sv"
  `include "imt_crx_acq_model.sv"
  `include "imt_crx_adapt_model.sv"
  `include "imt_crx_demap_model.sv"
  `include "imt_crx_model.sv"
endpackage
