# =============================================================================
# sk_dec_slot.sby : layer-level stop rule of a decode slot
# =============================================================================
# Unbounded proof by k-induction of depth 10. The harness ties the clean-row
# counter, the iteration test and the boundary check to its own reference of
# the termination rules. sk_dec_slot_reach.sby shows that the stops the proof
# covers are reached.
[options]
mode prove
depth 10

[engines]
smtbmc yices

[script]
read_slang sk_cfg_formal.sv sk_pkg.sv sk_sched_pkg.sv sk_dec_slot.sv sk_dec_slot_fv.sv --top sk_dec_slot_fv
prep -top sk_dec_slot_fv

[files]
sk_cfg_formal.sv
../rtl/sk_pkg.sv
../rtl/gen/sk_sched_pkg.sv
../rtl/dec/sk_dec_slot.sv
sk_dec_slot_fv.sv
