+incdir+rtl/include
+incdir+dv/crx/model
+incdir+dv/crx/tb
+incdir+dv/crx/tests
-f rtl/imt_crx_top.f
dv/checkers/imt_chk_pkg.sv
dv/crx/tb/imt_crx_tb_consts_pkg.sv
dv/crx/checkers/imt_crx_in_checker.sv
dv/crx/checkers/imt_crx_fir_sym_checker.sv
dv/crx/checkers/imt_crx_fir_checker.sv
dv/crx/checkers/imt_crx_nco_checker.sv
dv/crx/checkers/imt_crx_bps_checker.sv
dv/crx/checkers/imt_crx_pilot_checker.sv
dv/crx/checkers/imt_crx_acq_checker.sv
dv/crx/checkers/imt_crx_adapt_checker.sv
dv/crx/checkers/imt_crx_demap_checker.sv
dv/crx/checkers/imt_crx_regs_checker.sv
dv/crx/checkers/imt_crx_top_checker.sv
dv/crx/model/imt_crx_model_pkg.sv
dv/crx/tb/imt_crx_chan_pkg.sv
dv/crx/tb/imt_crx_if.sv
dv/crx/tb/imt_crx_tb_pkg.sv
dv/crx/tb/tb_crx_top.sv
