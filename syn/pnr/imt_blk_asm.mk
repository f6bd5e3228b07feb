# Row assembler

UNIT_SOURCES = rtl/imt_blk_asm.v
UNIT_FILE_LIST = rtl/imt_decoder.f

export CORE_UTILIZATION = 45
export PLACE_DENSITY    = 0.60
