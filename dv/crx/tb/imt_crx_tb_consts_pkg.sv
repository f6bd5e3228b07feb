// Receiver port timing for the top-level checks

package imt_crx_tb_consts_pkg;
  `include "imt_crx_demap.vh"

  // A word leaves the port one cycle after its release by the pilot unit plus the demapper's latency, so
  // crx_lock of that many cycles before the word shows the state the word was released in
  localparam int LOCK_LEAD = 1 + CRX_DEM_LAT;
endpackage
