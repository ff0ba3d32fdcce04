rtl/dec/sk_cyclic_shift_chk.sv
rtl/dec/sk_cyclic_shift_bind.sv
rtl/out/sk_out_stage_chk.sv
