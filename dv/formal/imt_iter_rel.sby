[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -I . imt_iter_rel.v imt_iter_rel_props.sv --top imt_iter_rel_props
prep -top imt_iter_rel_props

[files]
../../rtl/include/imt_params.vh
../../rtl/imt_iter_rel.v
imt_iter_rel_props.sv
