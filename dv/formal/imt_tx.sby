[tasks]
control
data

[options]
mode bmc
control: depth 64
data: depth 40

[engines]
abc bmc3

[script]
control: read_slang -I . imt_tx.v imt_tx_enc.v imt_tx_props.sv --top imt_tx_props
data: read_slang -I . -D CHECK_DATA imt_tx.v imt_tx_enc.v imt_tx_props.sv --top imt_tx_props
prep -flatten -top imt_tx_props
memory_map
opt -full
async2sync
techmap
opt -fast
setundef -anyseq

[files]
../../rtl/include/imt_params.vh
../../rtl/include/imt_code_tables.vh
../../rtl/imt_tx.v
../../rtl/imt_tx_enc.v
imt_tx_props.sv
