+incdir+rtl/include
rtl/lib/imt_rst_sync.v
rtl/imt_crx_in.v
rtl/imt_crx_fir.v
rtl/imt_crx_nco.v
rtl/imt_crx_bps.v
rtl/imt_crx_pilot.v
rtl/imt_crx_acq.v
rtl/imt_crx_adapt.v
rtl/imt_crx_demap.v
rtl/imt_crx_regs.v
rtl/imt_crx_top.v
