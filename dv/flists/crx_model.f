+incdir+rtl/include
+incdir+dv/crx/model
dv/crx/model/imt_crx_model_pkg.sv
