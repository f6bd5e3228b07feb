// Reference model package

package imt_model_pkg;
  `include "imt_lane_model.sv"
endpackage
