# One SISO lane

UNIT_SOURCES = rtl/imt_siso_merge.v rtl/imt_siso_lrp.v rtl/imt_siso_cand.v \
               rtl/imt_siso_ext.v rtl/imt_siso_lane.v
UNIT_FILE_LIST = rtl/imt_siso_lane.f

export CORE_UTILIZATION = 45
export PLACE_DENSITY    = 0.60
