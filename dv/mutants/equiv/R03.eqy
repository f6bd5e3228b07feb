# Upper saturation select of an equalizer output symbol

# A sum of exactly the top value takes the saturation branch, which holds the
# same top value, and the third select is the complement of the other two, so
# the selects stay one-hot.

[gold]
read_slang -I gold/rtl/include gold/rtl/imt_crx_fir_sym.v --top imt_crx_fir_sym
prep -top imt_crx_fir_sym
# Drop the names that only repeat another net, the operand buses among them
opt_clean -purge

[gate]
read_slang -I gate/rtl/include gate/rtl/imt_crx_fir_sym.v --top imt_crx_fir_sym
prep -top imt_crx_fir_sym
# Drop the names that only repeat another net, the operand buses among them
opt_clean -purge

# Leave the selects unmatched, so that the partition reaches the symbol register
[match imt_crx_fir_sym]
gold-nomatch sel_re_f4
gate-nomatch sel_re_f4

[strategy sat]
use sat
depth 5
