+incdir+rtl/include
rtl/imt_crx_in.v
rtl/imt_crx_fir_sym.v
rtl/imt_crx_fir.v
dv/checkers/imt_chk_pkg.sv
dv/crx/checkers/imt_crx_in_checker.sv
dv/crx/checkers/imt_crx_fir_checker.sv
dv/crx/checkers/imt_crx_fir_sym_checker.sv
dv/crx/units/fir/tb_crx_fir.sv
