# Release slot default in the timer search

[gold]
read_slang -I gold/rtl/include gold/rtl/imt_iter_rel.v --top imt_iter_rel
prep -top imt_iter_rel

[gate]
read_slang -I gate/rtl/include gate/rtl/imt_iter_rel.v --top imt_iter_rel
prep -top imt_iter_rel

# Leave the default unmatched, because it differs while no timer fires and
# only rel_oslot, which loads it when one fires, has to agree.
[match imt_iter_rel]
gold-nomatch fire_slot
gate-nomatch fire_slot

[strategy sat]
use sat
depth 5
