+incdir+rtl/include
rtl/imt_crx_in.v
rtl/imt_crx_fir_sym.v
rtl/imt_crx_fir.v
dv/crx/units/fir/tb_crx_fir.sv
