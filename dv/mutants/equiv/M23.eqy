# Reset value of the decoder fail flag in the framer

# The fault lies in the quality-drop module, which the rest of the framer
# reaches only through its ports, so the proof covers that module alone. The
# whole framer splits into too many partitions to prove in CI time.

[gold]
read_verilog -sv -I gold/rtl/include gold/rtl/imt_rx_framer_quality.v
prep -top imt_rx_framer_quality
setattr -set init 1'b0 imt_rx_framer_quality/w:fb_valid_q imt_rx_framer_quality/w:fb_fail_q

[gate]
read_verilog -sv -I gate/rtl/include gate/rtl/imt_rx_framer_quality.v
prep -top imt_rx_framer_quality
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
