rtl/sk_pkg.sv
rtl/ram/sk_ram_pkg.sv
rtl/if/sk_app_load_if.sv
rtl/if/sk_axi_if.sv
rtl/if/sk_beat_if.sv
rtl/if/sk_cap_if.sv
rtl/if/sk_cbuf_if.sv
rtl/if/sk_hd_if.sv
rtl/if/sk_job_if.sv
rtl/if/sk_ofs_load_if.sv
rtl/ram/sk_ram_1p_macro.sv
rtl/ram/sk_ram_1r1w_macro.sv
rtl/ram/sk_ram_1p.sv
rtl/ram/sk_ram_1r1w.sv
rtl/dec/sk_cyclic_shift.sv
rtl/out/sk_out_stage.sv
rtl/sk_ldpc_top.sv
