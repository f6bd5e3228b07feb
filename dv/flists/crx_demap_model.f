+incdir+rtl/include
+incdir+dv/crx/model
dv/crx/model/imt_crx_model_pkg.sv
rtl/imt_crx_demap_dim.v
rtl/imt_crx_demap_noise.v
rtl/imt_crx_demap.v
dv/checkers/imt_chk_pkg.sv
dv/crx/checkers/imt_crx_demap_checker.sv
dv/crx/units/demap/tb_crx_demap_model.sv
