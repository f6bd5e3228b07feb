+incdir+rtl/include
-f rtl/imt_frontend.f
-f rtl/imt_decoder.f
-f rtl/imt_siso.f
-f rtl/imt_out_regs.f
-f rtl/imt_tx.f
rtl/imt_top.v
