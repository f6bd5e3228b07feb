# Reset value of the decoder fail flag in the framer

# The static function variables of this unit read cleanly only through
# read_verilog, which inlines each call.

[gold]
read_verilog -sv -I gold/rtl/include gold/rtl/imt_rx_framer_line.v gold/rtl/imt_rx_framer_search.v gold/rtl/imt_rx_framer_pick.v gold/rtl/imt_rx_framer_cand.v gold/rtl/imt_rx_framer_lock.v gold/rtl/imt_rx_framer_quality.v gold/rtl/imt_rx_framer.v
prep -top imt_rx_framer
setattr -set init 1'b0 imt_rx_framer_quality/w:fb_valid_q imt_rx_framer_quality/w:fb_fail_q

[gate]
read_verilog -sv -I gate/rtl/include gate/rtl/imt_rx_framer_line.v gate/rtl/imt_rx_framer_search.v gate/rtl/imt_rx_framer_pick.v gate/rtl/imt_rx_framer_cand.v gate/rtl/imt_rx_framer_lock.v gate/rtl/imt_rx_framer_quality.v gate/rtl/imt_rx_framer.v
prep -top imt_rx_framer
setattr -set init 1'b0 imt_rx_framer_quality/w:fb_valid_q
setattr -set init 1'b1 imt_rx_framer_quality/w:fb_fail_q

# Keep both feedback flags inside one partition and start them from their
# reset values, with the hit term that joins them. The valid flag is what
# hides the fail flag after reset.
[match imt_rx_framer_quality]
gold-nomatch fb_valid_q
gate-nomatch fb_valid_q
gold-nomatch fb_fail_q
gate-nomatch fb_fail_q
gold-nomatch qd_hit
gate-nomatch qd_hit

[strategy sat]
use sat
depth 5

[strategy sby]
use sby
depth 5
engine smtbmc bitwuzla
