+incdir+rtl/include
rtl/imt_crx_adapt_err.v
rtl/imt_crx_adapt_grad.v
rtl/imt_crx_adapt_bank.v
rtl/imt_crx_adapt.v
