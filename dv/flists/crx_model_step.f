+incdir+rtl/include
+incdir+dv/crx/model
dv/crx/model/imt_crx_model_pkg.sv
dv/crx/model/tb_crx_model_selftest.sv
