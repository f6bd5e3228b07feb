# Reset value of the erased-position count

[gold]
read_verilog -sv -I gold/rtl/include gold/rtl/imt_llr_cond.v imt_llr_cond_contract.sv
prep -top imt_llr_cond_contract
flatten
setattr -set init 1'b0 w:sob_seen w:u_cond.cnd_sob_c1 w:u_cond.cnd_sob_c2 w:u_cond.cnd_eob_c1 w:u_cond.cnd_eob_c2
setattr -set init 15'h0000 w:u_cond.cnd_erased_q
# Drop the names that only repeat another net, the unit's ports among them
opt_clean -purge

[gate]
read_verilog -sv -I gate/rtl/include gate/rtl/imt_llr_cond.v imt_llr_cond_contract.sv
prep -top imt_llr_cond_contract
flatten
setattr -set init 1'b0 w:sob_seen w:u_cond.cnd_sob_c1 w:u_cond.cnd_sob_c2 w:u_cond.cnd_eob_c1 w:u_cond.cnd_eob_c2
setattr -set init 15'h7fff w:u_cond.cnd_erased_q
# Drop the names that only repeat another net, the unit's ports among them
opt_clean -purge

# Keep the count, the block start and end flags and the filter in one
# partition, started from reset, so the proof sees that a block end always
# follows the start that reloads the count. The end-of-block term of the lane
# masks is the same net as the input of the end flag, and as a matched net it
# would cut the filter out of that partition. The combined low-confidence term
# holds the erased total and is sampled only in a block-end word, so it stays
# unmatched like the total.
[match imt_llr_cond_contract]
gold-nomatch sob_seen
gate-nomatch sob_seen
gold-nomatch frm_eob_allowed
gate-nomatch frm_eob_allowed
gold-nomatch u_cond.cnd_erased_q
gate-nomatch u_cond.cnd_erased_q
gold-nomatch u_cond.cnd_sob_c1
gate-nomatch u_cond.cnd_sob_c1
gold-nomatch u_cond.cnd_sob_c2
gate-nomatch u_cond.cnd_sob_c2
gold-nomatch u_cond.cnd_eob_c1
gate-nomatch u_cond.cnd_eob_c1
gold-nomatch u_cond.cnd_eob_c2
gate-nomatch u_cond.cnd_eob_c2
gold-nomatch u_cond.frm_eob
gate-nomatch u_cond.frm_eob
gold-nomatch u_cond.block_erased
gate-nomatch u_cond.block_erased
gold-nomatch u_cond.end_cut
gate-nomatch u_cond.end_cut
gold-nomatch u_cond.block_low_conf
gate-nomatch u_cond.block_low_conf

# Prove the two rotated erasure maps by ABC first. Their copies are alike, so
# structural hashing closes them at once, where the SAT strategy takes minutes.
[strategy rotate]
apply imt_llr_cond_contract.u_cond.hit_end_low_d
apply imt_llr_cond_contract.u_cond.hit_start_low_d
use sby
engine abc pdr

[strategy sat]
use sat
depth 5

[strategy pdr]
use sby
engine abc pdr
