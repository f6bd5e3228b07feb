[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -I . imt_regs.v imt_regs_props.sv --top imt_regs_props
prep -top imt_regs_props

[files]
../../rtl/include/imt_params.vh
../../rtl/include/imt_regmap.vh
../../rtl/imt_regs.v
imt_regs_props.sv
