// Checker controls

package imt_chk_pkg;

  // A testbench sets this while a random start state has not been reset yet
  bit startup_hold = 1'b0;

endpackage
