+incdir+rtl/include
rtl/imt_crx_bps_metric.v
rtl/imt_crx_bps_decide.v
rtl/imt_crx_bps_derot.v
rtl/imt_crx_bps.v
dv/checkers/imt_chk_pkg.sv
dv/crx/checkers/imt_crx_bps_checker.sv
dv/crx/units/bps/tb_crx_bps.sv
