[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
read_slang -I . imt_iter_ctl.v imt_iter_rel.v imt_iter_term.v imt_iter_ctl_props.sv --top imt_iter_ctl_props
prep -flatten -top imt_iter_ctl_props
memory_map
opt -full
setundef -anyseq

[files]
../../rtl/include/imt_params.vh
../../rtl/include/imt_code_tables.vh
../../rtl/imt_iter_ctl.v
../../rtl/imt_iter_rel.v
../../rtl/imt_iter_term.v
imt_iter_ctl_props.sv
