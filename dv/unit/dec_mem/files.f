rtl/cfg/sk_cfg_layout.sv
rtl/sk_pkg.sv
rtl/ram/sk_ram_pkg.sv
rtl/if/sk_app_load_if.sv
rtl/ram/sk_ram_1p_macro.sv
rtl/ram/sk_ram_1r1w_macro.sv
rtl/ram/sk_ram_1p.sv
rtl/ram/sk_ram_1r1w.sv
rtl/dec/sk_app_banks.sv
rtl/dec/sk_app_banks_chk.sv
rtl/dec/sk_app_banks_bind.sv
rtl/dec/sk_c2v_store.sv
rtl/dec/sk_c2v_store_chk.sv
rtl/dec/sk_c2v_store_bind.sv
rtl/dec/sk_ofs_side_store.sv
rtl/dec/sk_ofs_side_store_chk.sv
rtl/dec/sk_ofs_side_store_bind.sv
dv/unit/dec_mem/tb_dec_mem.sv
