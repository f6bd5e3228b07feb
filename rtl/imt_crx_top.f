+incdir+rtl/include
rtl/lib/imt_rst_sync.v
rtl/imt_crx_acq.v
rtl/imt_crx_adapt.v
rtl/imt_crx_adapt_bank.v
rtl/imt_crx_adapt_err.v
rtl/imt_crx_adapt_grad.v
rtl/imt_crx_bps.v
rtl/imt_crx_bps_decide.v
rtl/imt_crx_bps_derot.v
rtl/imt_crx_bps_metric.v
rtl/imt_crx_demap.v
rtl/imt_crx_demap_dim.v
rtl/imt_crx_demap_noise.v
rtl/imt_crx_fir.v
rtl/imt_crx_fir_sym.v
rtl/imt_crx_in.v
rtl/imt_crx_nco.v
rtl/imt_crx_nco_cordic.v
rtl/imt_crx_nco_derot.v
rtl/imt_crx_nco_fd.v
rtl/imt_crx_nco_fd_pair.v
rtl/imt_crx_nco_loop.v
rtl/imt_crx_pilot.v
rtl/imt_crx_pilot_lane.v
rtl/imt_crx_pilot_sync.v
rtl/imt_crx_pilot_track.v
rtl/imt_crx_regs.v
rtl/imt_crx_top.v
