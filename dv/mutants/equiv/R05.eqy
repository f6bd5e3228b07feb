# Reset value of the equalizer's word flags in stage 4

# The symbol datapath is the same in both copies and is read as a black box,
# so the proof covers the equalizer's own control and flag pipeline. The
# flags of stage 4 are loaded with every stage-3 valid and read only with the
# stage-4 valid that follows it, which is reset too.

[gold]
read_slang -I gold/rtl/include imt_crx_fir_sym_box.v gold/rtl/imt_crx_fir.v --top imt_crx_fir
prep -top imt_crx_fir
setattr -set init 1'b0 imt_crx_fir/w:fir_valid_f4
setattr -set init 2'b00 imt_crx_fir/w:fir_flags_f4

[gate]
read_slang -I gate/rtl/include imt_crx_fir_sym_box.v gate/rtl/imt_crx_fir.v --top imt_crx_fir
prep -top imt_crx_fir
setattr -set init 1'b0 imt_crx_fir/w:fir_valid_f4
setattr -set init 2'b11 imt_crx_fir/w:fir_flags_f4

# Keep the stage-4 valid and flags in one partition and start them from their
# reset values, because the valid is what hides the flags after reset.
[match imt_crx_fir]
gold-nomatch fir_valid_f4
gate-nomatch fir_valid_f4
gold-nomatch fir_flags_f4
gate-nomatch fir_flags_f4

[strategy sat]
use sat
depth 5

[strategy sby]
use sby
depth 5
engine smtbmc bitwuzla
