[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
read_slang -I . imt_crx_acq.v crx_acq_props.sv --top crx_acq_props
prep -flatten -top crx_acq_props

[files]
../../rtl/include/imt_crx_params.vh
../../rtl/include/imt_crx_pilot.vh
../../rtl/include/imt_crx_demap.vh
../../rtl/imt_crx_acq.v
crx_acq_props.sv
