+incdir+rtl/include
rtl/lib/imt_rst_sync.v
rtl/imt_out.v
rtl/imt_regs.v
