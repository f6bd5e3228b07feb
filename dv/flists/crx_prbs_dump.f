+incdir+rtl/include
+incdir+dv/crx/model
dv/crx/model/imt_crx_model_pkg.sv
dv/crx/units/prbs/tb_crx_prbs_dump.sv
