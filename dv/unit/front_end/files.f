rtl/cfg/sk_cfg_layout.sv
rtl/sk_pkg.sv
rtl/gen/sk_sched_pkg.sv
rtl/if/sk_axi_if.sv
rtl/if/sk_beat_if.sv
rtl/if/sk_job_if.sv
rtl/if/sk_ofs_load_if.sv
rtl/if/sk_trace_if.sv
rtl/front/sk_fe_regs.sv
rtl/front/sk_fe_desc_reader.sv
rtl/front/sk_fe_desc_check.sv
rtl/front/sk_fe_matcher.sv
rtl/front/sk_fe_cpl_writer.sv
rtl/front/sk_ofs_loader.sv
rtl/front/sk_front_end.sv
rtl/front/sk_axi_arbiter.sv
rtl/front/sk_front_end_chk.sv
rtl/front/sk_front_end_bind.sv
rtl/front/sk_fe_cpl_writer_chk.sv
rtl/front/sk_fe_cpl_writer_bind.sv
rtl/front/sk_axi_arbiter_chk.sv
rtl/front/sk_axi_arbiter_bind.sv
dv/unit/front_end/tb_front_end.sv
