rtl/cfg/sk_cfg_layout.sv
-f rtl/common.f
