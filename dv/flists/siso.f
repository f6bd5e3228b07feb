+incdir+rtl/include
+incdir+dv/model
dv/model/imt_model_pkg.sv
-f rtl/imt_siso.f
dv/checkers/imt_chk_pkg.sv
dv/checkers/imt_siso_checker.sv
dv/checkers/imt_siso_lrp_checker.sv
dv/checkers/imt_siso_cand_checker.sv
dv/checkers/imt_siso_ext_checker.sv
dv/checkers/imt_siso_bind.sv
dv/siso/tb_siso.sv
