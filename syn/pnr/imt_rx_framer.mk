# Receive framer

UNIT_SOURCES = rtl/imt_rx_framer_line.v rtl/imt_rx_framer_search.v \
               rtl/imt_rx_framer_pick.v rtl/imt_rx_framer_cand.v \
               rtl/imt_rx_framer_lock.v rtl/imt_rx_framer_quality.v \
               rtl/imt_rx_framer.v
UNIT_FILE_LIST = rtl/imt_frontend.f

export CORE_UTILIZATION = 45
export PLACE_DENSITY    = 0.60
