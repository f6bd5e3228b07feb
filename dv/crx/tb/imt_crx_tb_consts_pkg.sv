// Receiver port timing for the top-level checks

package imt_crx_tb_consts_pkg;

  // crx_lock travels with the output words and shows the state each word was released in, so it leads them by
  // no cycle
  localparam int LOCK_LEAD = 0;
endpackage
