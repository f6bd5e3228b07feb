+incdir+rtl/include
+incdir+dv/crx/model
+incdir+dv/crx/tb
dv/crx/model/imt_crx_model_pkg.sv
dv/crx/tb/imt_crx_chan_pkg.sv
dv/crx/tb/tb_crx_channel.sv
