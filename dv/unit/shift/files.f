rtl/cfg/sk_cfg_layout.sv
rtl/sk_pkg.sv
rtl/dec/sk_cyclic_shift.sv
rtl/dec/sk_cyclic_shift_chk.sv
rtl/dec/sk_cyclic_shift_bind.sv
dv/unit/shift/tb_shift.sv
