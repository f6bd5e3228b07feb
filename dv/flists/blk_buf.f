+incdir+rtl/include
rtl/macros/fakeram7_64x256.v
rtl/lib/imt_ram_sp.v
rtl/imt_blk_bank.v
rtl/imt_blk_rotate.v
rtl/imt_blk_asm.v
rtl/imt_blk_ibuf.v
rtl/imt_blk_work.v
rtl/imt_blk_buf.v
dv/checkers/imt_chk_pkg.sv
dv/checkers/imt_blk_buf_checker.sv
dv/units/blk_buf/tb_blk_buf.sv
