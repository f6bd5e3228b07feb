# One working-block bank

UNIT_SOURCES = rtl/imt_blk_bank.v
UNIT_FILE_LIST = rtl/imt_decoder.f

# Keep the register array loose because every flop has a read mux behind it
export CORE_UTILIZATION = 40
export PLACE_DENSITY    = 0.55
