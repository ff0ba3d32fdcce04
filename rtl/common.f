rtl/sk_pkg.sv
rtl/gen/sk_sched_pkg.sv
rtl/ram/sk_ram_pkg.sv
rtl/input/sk_input_pkg.sv
rtl/out/sk_crc_pkg.sv
rtl/if/sk_app_load_if.sv
rtl/if/sk_axi_if.sv
rtl/if/sk_beat_if.sv
rtl/if/sk_cap_if.sv
rtl/if/sk_cbuf_if.sv
rtl/if/sk_hd_if.sv
rtl/if/sk_job_if.sv
rtl/if/sk_trace_if.sv
rtl/if/sk_ofs_load_if.sv
rtl/ram/sk_ram_1p_macro.sv
rtl/ram/sk_ram_1r1w_macro.sv
rtl/ram/sk_ram_1p.sv
rtl/ram/sk_ram_1r1w.sv
rtl/dec/sk_app_banks.sv
rtl/dec/sk_c2v_store.sv
rtl/dec/sk_cnu_array.sv
rtl/dec/sk_cnu_lane.sv
rtl/dec/sk_cyclic_shift.sv
rtl/dec/sk_dec_core.sv
rtl/dec/sk_dec_slot.sv
rtl/dec/sk_dec_ctrl.sv
rtl/dec/sk_dec_stats.sv
rtl/dec/sk_layer_sched.sv
rtl/dec/sk_ofs_banks.sv
rtl/dec/sk_ofs_side_store.sv
rtl/input/sk_harq_app.sv
rtl/input/sk_harq_code.sv
rtl/input/sk_harq_cov.sv
rtl/input/sk_harq_dma.sv
rtl/input/sk_harq_rd.sv
rtl/input/sk_harq_wr.sv
rtl/input/sk_input_fifo.sv
rtl/input/sk_rate_recovery.sv
rtl/input/sk_rr_corner.sv
rtl/input/sk_rr_gather.sv
rtl/front/sk_axi_arbiter.sv
rtl/front/sk_deadline_sched.sv
rtl/front/sk_fe_cpl_writer.sv
rtl/front/sk_fe_desc_check.sv
rtl/front/sk_fe_desc_reader.sv
rtl/front/sk_fe_matcher.sv
rtl/front/sk_fe_regs.sv
rtl/front/sk_front_end.sv
rtl/front/sk_ofs_loader.sv
rtl/front/sk_time_base.sv
rtl/out/sk_tb_check.sv
rtl/out/sk_out_stage.sv
rtl/sk_ldpc_top.sv
