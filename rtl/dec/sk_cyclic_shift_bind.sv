// =============================================================================
// sk_cyclic_shift_bind.sv : checker binding for the cyclic shifter
// =============================================================================
bind sk_cyclic_shift sk_cyclic_shift_chk u_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .zc       (zc),
    .shift    (shift),
    .out_valid(out_valid)
);
