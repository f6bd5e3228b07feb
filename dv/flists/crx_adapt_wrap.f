+incdir+rtl/include
-f rtl/imt_crx_adapt.f
dv/crx/checkers/imt_crx_adapt_checker.sv
dv/crx/units/adapt/tb_crx_adapt.sv
