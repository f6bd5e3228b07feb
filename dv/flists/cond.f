+incdir+rtl/include
rtl/imt_llr_cond.v
dv/checkers/imt_chk_pkg.sv
dv/checkers/imt_cond_checker.sv
dv/units/cond/tb_cond.sv
