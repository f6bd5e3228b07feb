+incdir+rtl/include
rtl/macros/fakeram7_64x256.v
rtl/lib/imt_ram_sp.v
rtl/imt_blk_bank.v
rtl/imt_blk_rotate.v
rtl/imt_blk_asm.v
rtl/imt_blk_ibuf.v
rtl/imt_blk_work.v
rtl/imt_blk_buf.v
rtl/imt_iter_term.v
rtl/imt_iter_rel.v
rtl/imt_iter_ctl.v
