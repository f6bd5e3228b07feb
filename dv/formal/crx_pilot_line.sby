[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
read_slang -I . imt_crx_pilot.v imt_crx_pilot_lane.v imt_crx_pilot_sync.v imt_crx_pilot_track.v crx_pilot_line_props.sv --top crx_pilot_line_props
prep -flatten -top crx_pilot_line_props

[files]
../../rtl/include/imt_crx_params.vh
../../rtl/include/imt_crx_pilot.vh
../../rtl/imt_crx_pilot.v
../../rtl/imt_crx_pilot_lane.v
../../rtl/imt_crx_pilot_sync.v
../../rtl/imt_crx_pilot_track.v
crx_pilot_line_props.sv
