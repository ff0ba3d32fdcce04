rtl/cfg/sk_cfg_layout.sv
rtl/sk_pkg.sv
rtl/ram/sk_ram_pkg.sv
rtl/ram/sk_ram_1p_macro.sv
rtl/ram/sk_ram_1r1w_macro.sv
rtl/ram/sk_ram_1p.sv
rtl/ram/sk_ram_1r1w.sv
rtl/dec/sk_cnu_lane.sv
rtl/dec/sk_cnu_array.sv
rtl/dec/sk_cnu_array_chk.sv
rtl/dec/sk_cnu_array_bind.sv
dv/unit/cnu/tb_cnu.sv
