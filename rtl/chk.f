rtl/dec/sk_cyclic_shift_chk.sv
rtl/dec/sk_cyclic_shift_bind.sv
rtl/out/sk_out_stage_chk.sv
rtl/dec/sk_app_banks_bind.sv
rtl/dec/sk_app_banks_chk.sv
rtl/dec/sk_c2v_store_bind.sv
rtl/dec/sk_c2v_store_chk.sv
rtl/dec/sk_cnu_array_bind.sv
rtl/dec/sk_cnu_array_chk.sv
rtl/dec/sk_dec_core_bind.sv
rtl/dec/sk_dec_core_chk.sv
rtl/dec/sk_dec_ctrl_bind.sv
rtl/dec/sk_dec_ctrl_chk.sv
rtl/dec/sk_dec_slot_bind.sv
rtl/dec/sk_dec_slot_chk.sv
rtl/dec/sk_dec_stats_bind.sv
rtl/dec/sk_dec_stats_chk.sv
rtl/dec/sk_layer_sched_bind.sv
rtl/dec/sk_layer_sched_chk.sv
rtl/dec/sk_ofs_banks_bind.sv
rtl/dec/sk_ofs_banks_chk.sv
rtl/dec/sk_ofs_side_store_bind.sv
rtl/dec/sk_ofs_side_store_chk.sv
rtl/input/sk_harq_dma_chk.sv
rtl/input/sk_input_fifo_chk.sv
rtl/input/sk_rate_recovery_chk.sv
rtl/front/sk_axi_arbiter_bind.sv
rtl/front/sk_axi_arbiter_chk.sv
rtl/front/sk_deadline_sched_bind.sv
rtl/front/sk_deadline_sched_chk.sv
rtl/front/sk_fe_cpl_writer_bind.sv
rtl/front/sk_fe_cpl_writer_chk.sv
rtl/front/sk_front_end_bind.sv
rtl/front/sk_front_end_chk.sv
