# Width of the zero that clears a scattered slot in the extrinsic stage

# The unit's loops pass the elaborator's default unroll limit, which is
# raised here. Its helper function is automatic, so read_slang reads it with
# one set of variables per call.

[gold]
read_slang -I gold/rtl/include gold/rtl/imt_siso_ext.v --top imt_siso_ext --unroll-limit=100000
prep -top imt_siso_ext
# Drop the names that only repeat another net
opt_clean -purge

[gate]
read_slang -I gate/rtl/include gate/rtl/imt_siso_ext.v --top imt_siso_ext --unroll-limit=100000
prep -top imt_siso_ext
# Drop the names that only repeat another net
opt_clean -purge

# Leave the slot hits, the pattern order and the loop variables unmatched. The
# hits and the order are wide combinational terms that made most of the
# partitions bit by bit, so they are proved inside the registers they feed.
[match imt_siso_ext]
gold-nomatch ext_hit,ext_before,c_*
gate-nomatch ext_hit,ext_before,c_*

[strategy sat]
use sat
depth 5
