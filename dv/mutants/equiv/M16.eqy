# Reset value of the two-row flag in the encoder

[gold]
read_slang -I gold/rtl/include gold/rtl/imt_tx_enc.v --top imt_tx_enc
prep -top imt_tx_enc
setattr -set init 1'b0 w:enc_data_s3 w:enc_two_s3
# Drop the names that only repeat another net, the column slices among them
opt_clean -purge

[gate]
read_slang -I gate/rtl/include gate/rtl/imt_tx_enc.v --top imt_tx_enc
prep -top imt_tx_enc
setattr -set init 1'b0 w:enc_data_s3
setattr -set init 1'b1 w:enc_two_s3
# Drop the names that only repeat another net, the column slices among them
opt_clean -purge

# Keep both flags inside one partition and start them from their reset
# values. Unmatched flops would otherwise start anywhere, and the data flag
# is what hides the two-row flag after reset.
[match imt_tx_enc]
gold-nomatch enc_data_s3
gate-nomatch enc_data_s3
gold-nomatch enc_two_s3
gate-nomatch enc_two_s3

[strategy sat]
use sat
depth 5

[strategy sby]
use sby
depth 5
engine smtbmc bitwuzla
