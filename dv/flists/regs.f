+incdir+rtl/include
rtl/lib/imt_rst_sync.v
rtl/imt_regs.v
dv/checkers/imt_chk_pkg.sv
dv/checkers/imt_regs_checker.sv
dv/units/regs/tb_regs.sv
