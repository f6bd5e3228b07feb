# LLR conditioning

UNIT_SOURCES = rtl/imt_llr_cond.v
UNIT_FILE_LIST = rtl/imt_frontend.f

export CORE_UTILIZATION = 50
export PLACE_DENSITY    = 0.60
