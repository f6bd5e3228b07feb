[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
read_slang -I . imt_crx_in.v crx_in_props.sv --top crx_in_props
prep -flatten -top crx_in_props

[files]
../../rtl/include/imt_crx_params.vh
../../rtl/include/imt_crx_fir.vh
../../rtl/imt_crx_in.v
crx_in_props.sv
