+incdir+rtl/include
+incdir+dv/model
+incdir+dv/tb
dv/checkers/imt_chk_pkg.sv
dv/model/imt_model_pkg.sv
dv/tb/imt_top_model_pkg.sv
dv/tb/imt_tb_pkg.sv
dv/tb/imt_top_if.sv
dv/tb/tb_top.sv
