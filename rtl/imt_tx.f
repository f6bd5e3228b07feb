+incdir+rtl/include
rtl/imt_tx_enc.v
rtl/imt_tx.v
