// Receiver channel generator package

package imt_crx_chan_pkg;
  import imt_crx_model_pkg::*;
  `include "imt_crx_channel.sv"
  `include "imt_crx_ideal_rx.sv"
  `include "imt_crx_theory.sv"
endpackage
