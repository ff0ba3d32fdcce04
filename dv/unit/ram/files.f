-f rtl/layout.f
dv/unit/ram/tb_ram_1p_check.sv
dv/unit/ram/tb_ram_1r1w_check.sv
dv/unit/ram/tb_ram.sv
