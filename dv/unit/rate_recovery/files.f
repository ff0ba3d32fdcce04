rtl/cfg/sk_cfg_layout.sv
rtl/sk_pkg.sv
rtl/if/sk_job_if.sv
rtl/if/sk_beat_if.sv
rtl/if/sk_cbuf_if.sv
rtl/ram/sk_ram_pkg.sv
rtl/input/sk_input_pkg.sv
rtl/ram/sk_ram_1p.sv
rtl/ram/sk_ram_1p_macro.sv
-f rtl/ram/models.f
rtl/input/sk_input_fifo.sv
rtl/input/sk_input_fifo_chk.sv
rtl/input/sk_rr_corner.sv
rtl/input/sk_rr_gather.sv
rtl/input/sk_rate_recovery.sv
dv/unit/rate_recovery/tb_rate_recovery.sv
rtl/input/sk_rate_recovery_chk.sv
