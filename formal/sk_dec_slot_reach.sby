# =============================================================================
# sk_dec_slot_reach.sby : reach of the decode slot proof
# =============================================================================
# Every cover point of sk_dec_slot_fv is reached within 24 cycles of reset.
[options]
mode cover
depth 24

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
