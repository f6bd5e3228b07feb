dv/checkers/imt_chk_pkg.sv
dv/checkers/imt_framer_checker.sv
dv/checkers/imt_sched_checker.sv
dv/checkers/imt_sched_bind.sv
dv/checkers/imt_blk_buf_checker.sv
dv/checkers/imt_out_checker.sv
dv/checkers/imt_regs_checker.sv
dv/checkers/imt_tx_checker.sv
dv/checkers/imt_cond_checker.sv
dv/checkers/imt_siso_checker.sv
dv/checkers/imt_siso_lrp_checker.sv
dv/checkers/imt_siso_cand_checker.sv
dv/checkers/imt_siso_ext_checker.sv
dv/checkers/imt_siso_bind.sv
dv/checkers/imt_formal_props_checker.sv
