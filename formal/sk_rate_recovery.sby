# =============================================================================
# sk_rate_recovery.sby : deinterleave stores are never written while read
# =============================================================================
# Unbounded proof by k-induction of depth 12. The load stage takes one job at
# a time and releases its store once every request has its response, as the
# soft-buffer DMA does. The stored bit of every job is free, and a stored job
# in the load stage holds no store. Invariants on the gather pipeline, the
# hand-off queue and the store owners close the induction.
[options]
mode prove
depth 12

[engines]
smtbmc bitwuzla

[script]
read_slang sk_cfg_formal.sv sk_pkg.sv sk_ram_pkg.sv sk_input_pkg.sv sk_ram_1p_macro.sv sk_ram_1p.sv sk_job_if.sv sk_beat_if.sv sk_cbuf_if.sv sk_input_fifo.sv sk_rr_corner.sv sk_rr_gather.sv sk_rate_recovery.sv sk_rate_recovery_fv.sv --top sk_rate_recovery_fv
prep -top sk_rate_recovery_fv

[files]
sk_cfg_formal.sv
../rtl/sk_pkg.sv
../rtl/ram/sk_ram_pkg.sv
../rtl/input/sk_input_pkg.sv
../rtl/ram/sk_ram_1p_macro.sv
../rtl/ram/sk_ram_1p.sv
../rtl/if/sk_job_if.sv
../rtl/if/sk_beat_if.sv
../rtl/if/sk_cbuf_if.sv
../rtl/input/sk_input_fifo.sv
../rtl/input/sk_rr_corner.sv
../rtl/input/sk_rr_gather.sv
../rtl/input/sk_rate_recovery.sv
sk_rate_recovery_fv.sv
