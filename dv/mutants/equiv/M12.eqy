# Reset value of the per-slot status

[gold]
read_slang -I gold/rtl/include gold/rtl/imt_out.v imt_out_contract.sv --top imt_out_contract
prep -top imt_out_contract
setattr -set init 2'b00 w:slot_written
setattr -set init 64'h0000000000000000 w:u_out.chk_status_q
# Drop the names that only repeat another net, the unit's ports among them
opt_clean -purge

[gate]
read_slang -I gate/rtl/include gate/rtl/imt_out.v imt_out_contract.sv --top imt_out_contract
prep -top imt_out_contract
setattr -set init 2'b00 w:slot_written
setattr -set init 64'hffffffffffffffff w:u_out.chk_status_q
# Drop the names that only repeat another net, the unit's ports among them
opt_clean -purge

# Keep the status, the written flags and the filtered release in one
# partition, started from reset, so the proof sees which slots hold a status.
[match imt_out_contract]
gold-nomatch slot_written
gate-nomatch slot_written
gold-nomatch u_out.chk_status_q
gate-nomatch u_out.chk_status_q
gold-nomatch u_out.rel_start
gate-nomatch u_out.rel_start
gold-nomatch rel_start_allowed
gate-nomatch rel_start_allowed

[strategy sat]
use sat
depth 5

# Prove the status partition by PDR, which finds the invariant that a written
# slot holds the same status in both copies.
[strategy pdr]
use sby
engine abc pdr
