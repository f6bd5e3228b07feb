+incdir+rtl/include
rtl/lib/imt_rst_sync.v
rtl/imt_tx_enc.v
rtl/imt_tx.v
dv/checkers/imt_chk_pkg.sv
dv/checkers/imt_tx_checker.sv
dv/units/tx/tb_tx.sv
