// =============================================================================
// sk_c2v_store_chk.sv : C2V store write buffer checks
// =============================================================================
module sk_c2v_store_chk
  import sk_pkg::*;
#(
    parameter int TRACKED_ROW = 0
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  rd_en,
    input logic      [ROW_W-1:0] rd_row,
    input c2v_word_t [LANES-1:0] rd_word,
    input logic                  wr_en,
    input logic      [ROW_W-1:0] wr_row,
    input c2v_word_t [LANES-1:0] wr_word,
    input logic                  buffer_valid
);

  // Checks follow the reset as the unit's registers saw it at each edge,
  // because the registered reset changes on the edge itself.
  // verilog_format: off
  default disable iff (!$sampled(rst_n));
  // verilog_format: on

  localparam int HASH_W = 64;

  // ---------------------------------------------------------------------------
  // Port rules
  // ---------------------------------------------------------------------------
  a_overflow :
  assert property (@(posedge clk) wr_en |-> !buffer_valid)
  else $error("c2v store: write while the write buffer is full");

  a_rd_row :
  assert property (@(posedge clk) rd_en |-> rd_row < ROW_W'(NROW_MAX))
  else $error("c2v store: read row %0d out of range", rd_row);

  a_wr_row :
  assert property (@(posedge clk) wr_en |-> wr_row < ROW_W'(NROW_MAX))
  else $error("c2v store: write row %0d out of range", wr_row);

  // ---------------------------------------------------------------------------
  // Shadow of the last word written to each row
  // ---------------------------------------------------------------------------
  // Every row keeps a lane-order-sensitive hash of its last word, and one row
  // keeps the full word, so the 384-lane build stays cheap to simulate.
  function automatic logic [HASH_W-1:0] word_hash(input c2v_word_t [LANES-1:0] word);
    logic [HASH_W-1:0] hash;
    hash = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      hash = {hash[HASH_W-2:0], hash[HASH_W-1]} ^ HASH_W'(word[lane]);
    end
    return hash;
  endfunction

  logic      [NROW_MAX-1:0] row_known;
  logic      [  HASH_W-1:0] row_hash       [NROW_MAX];
  logic                     tracked_known;
  c2v_word_t [   LANES-1:0] tracked_word;

  logic                     check_hash;
  logic      [  HASH_W-1:0] check_value;
  logic                     check_word;
  c2v_word_t [   LANES-1:0] check_expected;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      row_known     <= '0;
      tracked_known <= 1'b0;
      check_hash    <= 1'b0;
      check_word    <= 1'b0;
    end else begin
      if (wr_en && wr_row < ROW_W'(NROW_MAX)) begin
        row_known[wr_row] <= 1'b1;
        row_hash[wr_row]  <= word_hash(wr_word);
      end
      if (wr_en && wr_row == ROW_W'(TRACKED_ROW)) begin
        tracked_known <= 1'b1;
        tracked_word  <= wr_word;
      end

      // a read sees the words written before its own cycle
      check_hash     <= rd_en && rd_row < ROW_W'(NROW_MAX) && row_known[rd_row];
      check_value    <= row_hash[rd_row];
      check_word     <= rd_en && rd_row == ROW_W'(TRACKED_ROW) && tracked_known;
      check_expected <= tracked_word;
    end
  end

  // ---------------------------------------------------------------------------
  // Read returns the last write
  // ---------------------------------------------------------------------------
  a_read_hash :
  assert property (@(posedge clk) check_hash |-> word_hash(rd_word) == check_value)
  else $error("c2v store: read word differs from the last word written to its row");

  a_read_tracked :
  assert property (@(posedge clk) check_word |-> rd_word == check_expected)
  else $error("c2v store: read of row %0d differs from its last write", TRACKED_ROW);

endmodule
