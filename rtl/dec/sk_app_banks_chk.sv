// =============================================================================
// sk_app_banks_chk.sv : APP bank ownership checks
// =============================================================================
module sk_app_banks_chk
  import sk_pkg::*;
(
    input logic             clk,
    input logic             rst_n,
    input logic [      1:0] free,
    input logic             claim,
    input logic             claim_bank,
    input logic             load_valid,
    input logic             load_bank,
    input logic [COL_W-1:0] load_col,
    input logic [      1:0] loading,
    input logic [      1:0] decoding,
    input logic             dec_acquire,
    input logic             dec_bank,
    input logic             dec_release,
    input logic             decode_bank,
    input logic             dec_rd_en,
    input logic [COL_W-1:0] dec_rd_col,
    input logic             dec_wr_en,
    input logic [COL_W-1:0] dec_wr_col
);

  // ---------------------------------------------------------------------------
  // Loader
  // ---------------------------------------------------------------------------
  a_claim_free :
  assert property (@(posedge clk) disable iff (!rst_n) claim |-> free[claim_bank])
  else $error("app banks: claim of bank %0d, which is not free", claim_bank);

  a_load_owned :
  assert property (@(posedge clk) disable iff (!rst_n) load_valid |-> loading[load_bank])
  else $error("app banks: column write to bank %0d, which is not loading", load_bank);

  a_load_not_decoding :
  assert property (@(posedge clk) disable iff (!rst_n) load_valid |-> !decoding[load_bank])
  else $error("app banks: column write to bank %0d while it decodes", load_bank);

  a_load_col :
  assert property (@(posedge clk) disable iff (!rst_n) load_valid |-> load_col < COL_W'(NCOL_MAX))
  else $error("app banks: load column %0d out of range", load_col);

  // ---------------------------------------------------------------------------
  // Decoder
  // ---------------------------------------------------------------------------
  a_acquire_loaded :
  assert property (@(posedge clk) disable iff (!rst_n) dec_acquire |-> loading[dec_bank])
  else $error("app banks: acquire of bank %0d, which is not loading", dec_bank);

  a_acquire_single :
  assert property (@(posedge clk) disable iff (!rst_n)
                   dec_acquire |-> decoding == 2'b00 || (dec_release && decoding[decode_bank]))
  else $error("app banks: acquire while another bank still decodes");

  a_release_owned :
  assert property (@(posedge clk) disable iff (!rst_n) dec_release |-> decoding[decode_bank])
  else $error("app banks: release with no bank decoding");

  a_access_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (dec_rd_en || dec_wr_en) |-> dec_acquire || decoding[decode_bank])
  else $error("app banks: decoder access with no bank decoding");

  // Two assertions rather than one with "and": Verilator evaluated the joined
  // form outside its disable condition.
  a_read_col :
  assert property (@(posedge clk) disable iff (!rst_n) dec_rd_en |-> dec_rd_col < COL_W'(NCOL_MAX))
  else $error("app banks: decoder read column out of range");

  a_write_col :
  assert property (@(posedge clk) disable iff (!rst_n) dec_wr_en |-> dec_wr_col < COL_W'(NCOL_MAX))
  else $error("app banks: decoder write column out of range");

endmodule
