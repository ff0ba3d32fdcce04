# =============================================================================
# m89.sby : mutant m89 of the decode slot
# =============================================================================
# Unbounded proof by k-induction of depth 4. m89.sv runs the shipped slot and
# the copy with the fault of row m89 of dv/mutants.tsv side by side on the
# same free inputs and compares every output. The fault lets the clean-row
# counter run while the slot is not live, and every use of the counter is
# gated by live. eqy cannot prove it, because the counters of the two copies
# differ in reachable states.
[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang sk_cfg_layout.sv sk_pkg.sv sk_dec_slot.sv m89_sk_dec_slot.sv m89.sv --top sk_m89_slot_fv
prep -top sk_m89_slot_fv

[files]
../../rtl/cfg/sk_cfg_layout.sv
../../rtl/sk_pkg.sv
../../rtl/dec/sk_dec_slot.sv
m89_sk_dec_slot.sv
m89.sv
