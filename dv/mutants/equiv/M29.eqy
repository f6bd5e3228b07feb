# Width of the zero that clears a scattered slot in the extrinsic stage

# The unit's loops pass the elaborator's default unroll limit, which is
# raised here. Its helper function is automatic, so read_slang reads it with
# one set of variables per call.

[gold]
read_slang -I gold/rtl/include gold/rtl/imt_siso_ext.v --top imt_siso_ext --unroll-limit=100000
prep -top imt_siso_ext

[gate]
read_slang -I gate/rtl/include gate/rtl/imt_siso_ext.v --top imt_siso_ext --unroll-limit=100000
prep -top imt_siso_ext

[strategy sat]
use sat
depth 5
