# =============================================================================
# sk_app_banks.sby : APP half-bank ownership, claim rule and data
# =============================================================================
# Unbounded proof by k-induction of depth 4. sk_app_banks_reach.sby shows that
# the cases the proof covers are reached.
[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL sk_cfg_formal.sv sk_pkg.sv sk_ram_pkg.sv sk_ram_1r1w_macro.sv sk_ram_1r1w.sv sk_app_load_if.sv sk_app_banks.sv sk_app_banks_chk.sv sk_app_banks_bind.sv sk_app_banks_fv.sv --top sk_app_banks_fv
prep -top sk_app_banks_fv
memory_map
opt -fast

[files]
sk_cfg_formal.sv
../rtl/sk_pkg.sv
../rtl/ram/sk_ram_pkg.sv
../rtl/ram/sk_ram_1r1w_macro.sv
../rtl/ram/sk_ram_1r1w.sv
../rtl/if/sk_app_load_if.sv
../rtl/dec/sk_app_banks.sv
../rtl/dec/sk_app_banks_chk.sv
../rtl/dec/sk_app_banks_bind.sv
sk_app_banks_fv.sv
