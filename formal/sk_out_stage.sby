# =============================================================================
# sk_out_stage.sby : buffer ownership and stream stability of the output stage
# =============================================================================
# Unbounded proof by k-induction of depth 16.
[options]
mode prove
depth 16

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL sk_cfg_formal.sv sk_pkg.sv sk_ram_pkg.sv sk_ram_1r1w_macro.sv sk_ram_1r1w.sv sk_hd_if.sv sk_job_if.sv sk_trace_if.sv sk_crc_pkg.sv sk_tb_check.sv sk_out_stage.sv sk_out_stage_chk.sv sk_out_stage_fv.sv --top sk_out_stage_fv
prep -top sk_out_stage_fv

[files]
sk_cfg_formal.sv
../rtl/sk_pkg.sv
../rtl/ram/sk_ram_pkg.sv
../rtl/ram/sk_ram_1r1w_macro.sv
../rtl/ram/sk_ram_1r1w.sv
../rtl/if/sk_hd_if.sv
../rtl/if/sk_job_if.sv
../rtl/if/sk_trace_if.sv
../rtl/out/sk_crc_pkg.sv
../rtl/out/sk_tb_check.sv
../rtl/out/sk_out_stage.sv
../rtl/out/sk_out_stage_chk.sv
sk_out_stage_fv.sv
