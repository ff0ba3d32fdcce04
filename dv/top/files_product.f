-f rtl/ram/models.f
-f rtl/product.f
-f rtl/chk.f
dv/top/tb_if.sv
dv/top/sk_model_dpi.sv
dv/top/tb_pkg.sv
dv/top/tb_tests.sv
dv/top/tb_xfeat.sv
dv/top/tb_top.sv
