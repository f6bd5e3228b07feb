# Transmit path

UNIT_SOURCES = rtl/imt_tx_enc.v rtl/imt_tx.v
UNIT_FILE_LIST = rtl/imt_tx.f

export CORE_UTILIZATION = 50
export PLACE_DENSITY    = 0.60
