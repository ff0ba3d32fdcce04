// =============================================================================
// sk_ofs_banks_chk.sv : offset bank lock and load checks
// =============================================================================
module sk_ofs_banks_chk
  import sk_pkg::*;
(
    input logic       clk,
    input logic       rst_n,
    input logic [1:0] bank_locked,
    input logic [1:0] bank_loading,
    input logic [1:0] ram_we,
    input logic       grant,
    input logic       req_bank,
    input logic       rd_en,
    input logic       rd_bank,
    input logic       lock_valid,
    input logic       lock_bank,
    input logic [5:0] rd_iter
);

  for (genvar b = 0; b < 2; b++) begin : g_bank
    a_no_write_locked :
    assert property (@(posedge clk) disable iff (!rst_n) ram_we[b] |-> !bank_locked[b])
    else $error("offset banks: write to bank %0d while a decode holds it", b);

    a_not_both :
    assert property (@(posedge clk) disable iff (!rst_n) !(bank_locked[b] && bank_loading[b]))
    else $error("offset banks: bank %0d locked while loading", b);
  end

  a_grant_unlocked :
  assert property (@(posedge clk) disable iff (!rst_n) grant |-> !bank_locked[req_bank])
  else $error("offset banks: load granted into the locked bank");

  a_read_locked :
  assert property (@(posedge clk) disable iff (!rst_n) rd_en |-> lock_valid && rd_bank == lock_bank)
  else $error("offset banks: decode read of a bank it does not hold");

  a_read_iteration :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_en |-> rd_iter >= 6'd1 && rd_iter <= 6'(ITER_MAX))
  else $error("offset banks: read of iteration %0d", rd_iter);

endmodule
