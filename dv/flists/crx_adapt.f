+incdir+rtl/include
rtl/imt_crx_adapt_err.v
rtl/imt_crx_adapt_grad.v
rtl/imt_crx_adapt_bank.v
rtl/imt_crx_adapt.v
dv/crx/checkers/imt_crx_adapt_checker.sv
dv/crx/units/adapt/tb_crx_adapt.sv
