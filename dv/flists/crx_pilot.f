+incdir+rtl/include
rtl/imt_crx_pilot_lane.v
rtl/imt_crx_pilot_sync.v
rtl/imt_crx_pilot_track.v
rtl/imt_crx_pilot.v
rtl/imt_crx_acq.v
dv/crx/units/pilot/tb_crx_pilot.sv
