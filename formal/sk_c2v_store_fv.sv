// =============================================================================
// sk_c2v_store_fv.sv : proof harness of the C2V store write buffer
// =============================================================================
module sk_c2v_store_fv
  import sk_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic                  rd_en,
    input logic      [ROW_W-1:0] rd_row,
    input logic                  wr_en,
    input logic      [ROW_W-1:0] wr_row,
    input c2v_word_t [LANES-1:0] wr_word
);

  // ===========================================================================
  // Reset at the first step
  // ===========================================================================
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
  end

  // ===========================================================================
  // Design
  // ===========================================================================
  c2v_word_t [LANES-1:0] rd_word;

  sk_c2v_store u_dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .rd_en  (rd_en),
      .rd_row (rd_row),
      .rd_word(rd_word),
      .wr_en  (wr_en),
      .wr_row (wr_row),
      .wr_word(wr_word)
  );

  // ===========================================================================
  // Port rules
  // ===========================================================================
  // Rows stay inside the graph. A write that meets a read is parked, and no
  // further write may come until a cycle without a read has drained it.
  logic parked;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      parked <= 1'b0;
    end else if (wr_en && rd_en) begin
      parked <= 1'b1;
    end else if (!rd_en) begin
      parked <= 1'b0;
    end
  end

  always_comb begin
    assume (rd_row < ROW_W'(NROW_MAX));
    assume (wr_row < ROW_W'(NROW_MAX));
    if (rst_n && parked) begin
      assume (!wr_en);
    end
  end

  // ===========================================================================
  // Reference word of one row
  // ===========================================================================
  // The watched row is any row, fixed for the whole run. A read sees the
  // words written before its own cycle.
  logic      [ROW_W-1:0] watched;
  logic                  known;
  c2v_word_t [LANES-1:0] expected;
  logic                  check;
  c2v_word_t [LANES-1:0] check_word;

  always_ff @(posedge clk) begin
    watched <= watched;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      known <= 1'b0;
      check <= 1'b0;
    end else begin
      if (wr_en && wr_row == watched) begin
        known    <= 1'b1;
        expected <= wr_word;
      end
      check      <= rd_en && rd_row == watched && known;
      check_word <= expected;
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================
  // A read returns the last word written to its row, so no write is lost.
  always_comb begin
    if (rst_n && check) begin
      assert (rd_word == check_word);
    end
  end

  // Invariants that close the induction: the newest word of the watched row
  // sits in the write buffer or else in the RAM.
  logic buffered;

  assign buffered = u_dut.buffer_valid && u_dut.buffer_row == watched;

  always_comb begin
    if (rst_n) begin
      assert (parked == u_dut.buffer_valid);
      if (known && buffered) begin
        assert (u_dut.buffer_word == expected);
      end
      if (known && !buffered) begin
        assert (u_dut.u_ram.g_flops.mem[watched] == expected);
      end
      if (check && u_dut.read_hit) begin
        assert (u_dut.buffer_word == check_word);
      end
      if (check && !u_dut.read_hit) begin
        assert (u_dut.ram_rdata == check_word);
      end
    end
  end

endmodule
