# =============================================================================
# sk_c2v_store.sby : C2V store reads return the last written word
# =============================================================================
# Unbounded proof by k-induction of depth 8.
[options]
mode prove
depth 8

[engines]
smtbmc bitwuzla

[script]
read_slang sk_cfg_formal.sv sk_pkg.sv sk_ram_pkg.sv sk_ram_1p_macro.sv sk_ram_1p.sv sk_c2v_store.sv sk_c2v_store_fv.sv --top sk_c2v_store_fv
prep -top sk_c2v_store_fv

[files]
sk_cfg_formal.sv
../rtl/sk_pkg.sv
../rtl/ram/sk_ram_pkg.sv
../rtl/ram/sk_ram_1p_macro.sv
../rtl/ram/sk_ram_1p.sv
../rtl/dec/sk_c2v_store.sv
sk_c2v_store_fv.sv
