-f rtl/ram/models.f
rtl/cfg/sk_cfg_layout.sv
rtl/sk_pkg.sv
dv/top/tb_if.sv
dv/top/sk_model_dpi.sv
dv/top/tb_pkg.sv
dv/top/tb_tests.sv
dv/top/tb_xfeat.sv
dv/top/tb_top.sv
