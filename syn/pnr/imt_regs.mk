# Registers

UNIT_SOURCES = rtl/imt_regs.v
UNIT_FILE_LIST = rtl/imt_out_regs.f

export CORE_UTILIZATION = 50
export PLACE_DENSITY    = 0.60
