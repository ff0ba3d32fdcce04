rtl/cfg/sk_cfg_layout.sv
rtl/sk_pkg.sv
rtl/gen/sk_sched_pkg.sv
rtl/ram/sk_ram_pkg.sv
rtl/if/sk_job_if.sv
rtl/if/sk_cap_if.sv
rtl/if/sk_hd_if.sv
rtl/if/sk_app_load_if.sv
rtl/if/sk_ofs_load_if.sv
rtl/ram/sk_ram_1p_macro.sv
rtl/ram/sk_ram_1r1w_macro.sv
rtl/ram/sk_ram_1p.sv
rtl/ram/sk_ram_1r1w.sv
rtl/dec/sk_cyclic_shift.sv
rtl/dec/sk_cnu_lane.sv
rtl/dec/sk_cnu_array.sv
rtl/dec/sk_app_banks.sv
rtl/dec/sk_c2v_store.sv
rtl/dec/sk_ofs_side_store.sv
rtl/dec/sk_ofs_banks.sv
rtl/dec/sk_layer_sched.sv
rtl/dec/sk_dec_slot.sv
rtl/dec/sk_dec_ctrl.sv
rtl/dec/sk_dec_stats.sv
rtl/dec/sk_dec_core.sv
rtl/dec/sk_cyclic_shift_chk.sv
rtl/dec/sk_cyclic_shift_bind.sv
rtl/dec/sk_cnu_array_chk.sv
rtl/dec/sk_cnu_array_bind.sv
rtl/dec/sk_app_banks_chk.sv
rtl/dec/sk_app_banks_bind.sv
rtl/dec/sk_c2v_store_chk.sv
rtl/dec/sk_c2v_store_bind.sv
rtl/dec/sk_ofs_side_store_chk.sv
rtl/dec/sk_ofs_side_store_bind.sv
rtl/dec/sk_ofs_banks_chk.sv
rtl/dec/sk_ofs_banks_bind.sv
rtl/dec/sk_layer_sched_chk.sv
rtl/dec/sk_layer_sched_bind.sv
rtl/dec/sk_dec_ctrl_chk.sv
rtl/dec/sk_dec_slot_chk.sv
rtl/dec/sk_dec_slot_bind.sv
rtl/dec/sk_dec_ctrl_bind.sv
rtl/dec/sk_dec_core_chk.sv
rtl/dec/sk_dec_core_bind.sv
rtl/dec/sk_dec_stats_chk.sv
rtl/dec/sk_dec_stats_bind.sv
dv/unit/dec_core/tb_dec_core.sv
