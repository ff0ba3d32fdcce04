rtl/cfg/sk_cfg_product.sv
-f rtl/common.f
