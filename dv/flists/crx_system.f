+incdir+rtl/include
+incdir+dv/crx/model
+incdir+dv/crx/tb
-f rtl/imt_top.f
-f rtl/imt_crx_top.f
-f dv/flists/checkers.f
dv/crx/tb/imt_crx_tb_consts_pkg.sv
dv/crx/checkers/imt_crx_top_checker.sv
dv/crx/model/imt_crx_model_pkg.sv
dv/crx/tb/imt_crx_chan_pkg.sv
dv/crx/tb/tb_crx_system.sv
