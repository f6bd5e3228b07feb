+incdir+rtl/include
rtl/lib/imt_rst_sync.v
rtl/imt_crx_regs.v
dv/checkers/imt_chk_pkg.sv
dv/crx/checkers/imt_crx_regs_checker.sv
dv/crx/units/regs/tb_crx_regs.sv
