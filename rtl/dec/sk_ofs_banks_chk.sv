// =============================================================================
// sk_ofs_banks_chk.sv : offset bank lock and load checks
// =============================================================================
module sk_ofs_banks_chk
  import sk_pkg::*;
(
    input logic       clk,
    input logic       rst_n,
    input logic [1:0] bank_valid,
    input logic [1:0] bank_locked,
    input logic [1:0] bank_loading,
    input logic [1:0] bank_format,
    input logic [1:0] dec_pending,
    input logic [1:0] ram_we,
    input logic       load_bank,
    input logic       grant,
    input logic       req_bank,
    input logic       rd_en,
    input logic       rd_bank,
    input logic       lock_valid,
    input logic       lock_bank,
    input logic [5:0] rd_iter
);

  // Checks follow the reset as the unit's registers saw it at each edge,
  // because the registered reset changes on the edge itself.
  // verilog_format: off
  default disable iff (!$sampled(rst_n));
  // verilog_format: on

  // ===========================================================================
  // Lock and load exclusion
  // ===========================================================================
  for (genvar b = 0; b < 2; b++) begin : g_bank
    a_no_write_locked :
    assert property (@(posedge clk) ram_we[b] |-> !bank_locked[b])
    else $error("offset banks: write to bank %0d while a decode holds it", b);

    a_not_both :
    assert property (@(posedge clk) !(bank_locked[b] && bank_loading[b]))
    else $error("offset banks: bank %0d locked while loading", b);

    a_load_bank :
    assert property (@(posedge clk) bank_loading[b] |-> load_bank == b[0])
    else $error("offset banks: bank %0d loading, load bank %0d", b, load_bank);
  end

  a_grant_unlocked :
  assert property (@(posedge clk) grant |-> !bank_locked[req_bank])
  else $error("offset banks: load granted into the locked bank");

  a_one_load :
  assert property (@(posedge clk) bank_loading != 2'b11)
  else $error("offset banks: both banks loading");

  a_locked_valid :
  assert property (@(posedge clk) lock_valid |-> bank_valid[lock_bank])
  else $error("offset banks: bank %0d held by a decode is not valid", lock_bank);

  // ===========================================================================
  // Format bits
  // ===========================================================================
  for (genvar b = 0; b < 2; b++) begin : g_format
    a_format_valid :
    assert property (@(posedge clk) bank_format[b] |-> bank_valid[b])
    else $error("offset banks: format bit of bank %0d set while the bank is not valid", b);

    a_format_loading :
    assert property (@(posedge clk) bank_loading[b] |-> !bank_format[b])
    else $error("offset banks: format bit of bank %0d set while it loads", b);
  end

  logic locked_format;

  assign locked_format = bank_format[lock_bank];

  a_format_locked :
  assert property (@(posedge clk) lock_valid ##1 lock_valid |-> $stable(locked_format))
  else $error("offset banks: format of bank %0d changed during a decode", lock_bank);

  // ===========================================================================
  // Decode start rule
  // ===========================================================================
  // The proof of the banks assumes these of the decode controller.
  a_lock_reset :
  assert property (@(posedge clk) disable iff (1'b0) !rst_n ##1 rst_n |-> !lock_valid)
  else $error("offset banks: lock held in the first cycle after reset");

  logic startable;

  assign startable = bank_valid[lock_bank] && !dec_pending[lock_bank];

  a_lock_start :
  assert property (@(posedge clk) !lock_valid ##1 lock_valid |-> $past(
      startable
  ) && $stable(
      lock_bank
  ))
  else $error("offset banks: decode start on bank %0d while loading or not valid", lock_bank);

  a_lock_held :
  assert property (@(posedge clk) lock_valid ##1 lock_valid |-> $stable(lock_bank))
  else $error("offset banks: locked bank changed during a decode");

  // ===========================================================================
  // Decode reads
  // ===========================================================================
  a_read_locked :
  assert property (@(posedge clk) rd_en |-> lock_valid && rd_bank == lock_bank)
  else $error("offset banks: decode read of a bank it does not hold");

  a_read_iteration :
  assert property (@(posedge clk) rd_en |-> rd_iter >= 6'd1 && rd_iter <= 6'(ITER_MAX))
  else $error("offset banks: read of iteration %0d", rd_iter);

endmodule
