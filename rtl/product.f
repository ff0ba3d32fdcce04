rtl/cfg/sk_cfg_product.sv
-f rtl/common.f
rtl/out/sk_tb_check.sv
