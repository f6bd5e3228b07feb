+incdir+rtl/include
+incdir+dv/crx/model
+define+CRX_ADAPT_XMODEL
-f rtl/imt_crx_adapt.f
dv/crx/model/imt_crx_model_pkg.sv
dv/crx/checkers/imt_crx_adapt_checker.sv
dv/crx/units/adapt/tb_crx_adapt.sv
