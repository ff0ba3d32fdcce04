# =============================================================================
# m87.sby : mutant m87 of the output stage
# =============================================================================
# Unbounded proof by k-induction of depth 4 on the two-lane proof build.
# m87.sv runs the shipped output stage and the copy with the fault of row m87
# of dv/mutants.tsv side by side on the same inputs and compares every
# output. The fault reads the hard-decision store of a side the job holds in
# every cycle, and of a side it does not hold on every column load. Only the
# read of a column load is merged, and lanes past the lifting size are masked.
[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang sk_cfg_formal.sv sk_pkg.sv sk_ram_pkg.sv sk_ram_1r1w_macro.sv sk_ram_1r1w.sv sk_hd_if.sv sk_job_if.sv sk_trace_if.sv sk_crc_pkg.sv sk_tb_check.sv sk_out_stage.sv m87_sk_out_stage.sv m87.sv --top sk_m87_out_fv
prep -top sk_m87_out_fv

[files]
../sk_cfg_formal.sv
../../rtl/sk_pkg.sv
../../rtl/ram/sk_ram_pkg.sv
../../rtl/ram/sk_ram_1r1w_macro.sv
../../rtl/ram/sk_ram_1r1w.sv
../../rtl/if/sk_hd_if.sv
../../rtl/if/sk_job_if.sv
../../rtl/if/sk_trace_if.sv
../../rtl/out/sk_crc_pkg.sv
../../rtl/out/sk_tb_check.sv
../../rtl/out/sk_out_stage.sv
m87_sk_out_stage.sv
m87.sv
