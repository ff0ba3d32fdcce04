rtl/cfg/sk_cfg_layout.sv
-f rtl/common.f
rtl/out/sk_tb_check.sv
