# Iteration controller

UNIT_SOURCES = rtl/imt_iter_term.v rtl/imt_iter_rel.v rtl/imt_iter_ctl.v
UNIT_FILE_LIST = rtl/imt_decoder.f

export CORE_UTILIZATION = 50
export PLACE_DENSITY    = 0.60
