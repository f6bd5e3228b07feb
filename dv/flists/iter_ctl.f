+incdir+rtl/include
-f rtl/imt_decoder.f
dv/checkers/imt_chk_pkg.sv
dv/checkers/imt_sched_checker.sv
dv/checkers/imt_blk_buf_checker.sv
dv/units/iter_ctl/tb_iter_ctl.sv
