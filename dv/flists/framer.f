+incdir+rtl/include
rtl/imt_rx_framer_line.v
rtl/imt_rx_framer_search.v
rtl/imt_rx_framer_pick.v
rtl/imt_rx_framer_cand.v
rtl/imt_rx_framer_lock.v
rtl/imt_rx_framer_quality.v
rtl/imt_rx_framer.v
dv/checkers/imt_chk_pkg.sv
dv/checkers/imt_framer_checker.sv
dv/units/framer/tb_framer.sv
