+incdir+rtl/include
rtl/imt_crx_nco_derot.v
rtl/imt_crx_nco_fd_pair.v
rtl/imt_crx_nco_fd.v
rtl/imt_crx_nco_cordic.v
rtl/imt_crx_nco_loop.v
rtl/imt_crx_nco.v
dv/checkers/imt_chk_pkg.sv
dv/crx/checkers/imt_crx_nco_checker.sv
dv/crx/units/nco/tb_crx_nco.sv
