[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
read_slang -I . imt_rx_framer_lock.v imt_rx_framer_lock_props.sv --top imt_rx_framer_lock_props
prep -flatten -top imt_rx_framer_lock_props

[files]
../../rtl/include/imt_params.vh
../../rtl/include/imt_regmap.vh
../../rtl/imt_rx_framer_lock.v
imt_rx_framer_lock_props.sv
