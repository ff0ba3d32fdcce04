rtl/cfg/sk_cfg_layout.sv
rtl/sk_pkg.sv
rtl/gen/sk_sched_pkg.sv
rtl/if/sk_cap_if.sv
rtl/front/sk_time_base.sv
rtl/front/sk_deadline_sched.sv
rtl/front/sk_deadline_sched_chk.sv
rtl/front/sk_deadline_sched_bind.sv
dv/unit/deadline/tb_deadline.sv
