# Reset value of the generator of a locked PRBS checker

# The generator is read only through lock_gen and lock_pred while locked is
# 1, every edge that sets locked also loads the generator, and locked is 0
# after reset, so the generator's reset value never reaches an output.

[gold]
read_slang -I gold/rtl/include gold/rtl/imt_crx_pilot_sync.v --top imt_crx_pilot_sync
prep -top imt_crx_pilot_sync
setattr -set init 1'b0 imt_crx_pilot_sync/w:locked
setattr -set init 7'b0000000 imt_crx_pilot_sync/w:gen

[gate]
read_slang -I gate/rtl/include gate/rtl/imt_crx_pilot_sync.v --top imt_crx_pilot_sync
prep -top imt_crx_pilot_sync
setattr -set init 1'b0 imt_crx_pilot_sync/w:locked
setattr -set init 7'b1111111 imt_crx_pilot_sync/w:gen

# Keep the lock flag and the generator in one partition and start them from
# their reset values, because the lock flag is what hides the generator.
[match imt_crx_pilot_sync]
gold-nomatch locked
gate-nomatch locked
gold-nomatch gen
gate-nomatch gen

[strategy sat]
use sat
depth 5

[strategy sby]
use sby
depth 5
engine smtbmc bitwuzla
