+incdir+rtl/include
rtl/imt_crx_demap_dim.v
rtl/imt_crx_demap_noise.v
rtl/imt_crx_demap.v
dv/checkers/imt_chk_pkg.sv
dv/crx/checkers/imt_crx_demap_checker.sv
dv/crx/units/demap/tb_crx_demap.sv
