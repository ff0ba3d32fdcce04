rtl/cfg/sk_cfg_layout.sv
rtl/sk_pkg.sv
rtl/ram/sk_ram_pkg.sv
rtl/if/sk_hd_if.sv
rtl/if/sk_job_if.sv
rtl/if/sk_trace_if.sv
rtl/ram/sk_ram_1p_macro.sv
rtl/ram/sk_ram_1r1w_macro.sv
rtl/ram/sk_ram_1p.sv
rtl/ram/sk_ram_1r1w.sv
rtl/out/sk_crc_pkg.sv
rtl/out/sk_tb_check.sv
rtl/out/sk_out_stage.sv
rtl/out/sk_out_stage_chk.sv
dv/unit/out_stage/tb_out_stage.sv
