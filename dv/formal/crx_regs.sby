[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
read_slang -I . imt_crx_regs.v crx_regs_props.sv --top crx_regs_props
prep -flatten -top crx_regs_props

[files]
../../rtl/include/imt_crx_params.vh
../../rtl/include/imt_crx_regmap.vh
../../rtl/imt_crx_regs.v
crx_regs_props.sv
