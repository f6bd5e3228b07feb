+incdir+rtl/include
rtl/imt_crx_fir_sym.v
rtl/imt_crx_fir.v
