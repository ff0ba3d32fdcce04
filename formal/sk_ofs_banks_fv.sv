// =============================================================================
// sk_ofs_banks_fv.sv : proof harness of the offset bank lock
// =============================================================================
module sk_ofs_banks_fv
  import sk_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // loader side, free
    input logic                   load_req,
    input logic                   load_req_bank,
    input logic                   load_req_format,
    input logic                   load_wr_valid,
    input logic [COEF_ADDR_W-1:0] load_wr_addr,
    input logic [COEF_WORD_W-1:0] load_wr_data,
    input logic                   load_done,
    input logic                   load_ok,

    // decode side
    input logic              lock_valid,
    input logic              lock_bank,
    input logic              rd_en,
    input logic              rd_graph,
    input logic [ITER_W-1:0] rd_iter,
    input logic [EDGE_W-1:0] rd_edge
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
  sk_ofs_load_if load ();

  logic  [1:0] dec_valid;
  logic  [1:0] dec_pending;
  coef_t       rd_coef;

  assign load.req        = load_req;
  assign load.req_bank   = load_req_bank;
  assign load.req_format = load_req_format;
  assign load.wr_valid   = load_wr_valid;
  assign load.wr_addr    = load_wr_addr;
  assign load.wr_data    = load_wr_data;
  assign load.done       = load_done;
  assign load.ok         = load_ok;

  sk_ofs_banks u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .load       (load),
      .lock_valid (lock_valid),
      .lock_bank  (lock_bank),
      .dec_valid  (dec_valid),
      .dec_pending(dec_pending),
      .rd_en      (rd_en),
      .rd_bank    (lock_bank),
      .rd_graph   (rd_graph),
      .rd_iter    (rd_iter),
      .rd_edge    (rd_edge),
      .rd_coef    (rd_coef)
  );

  // ===========================================================================
  // Decode start rule
  // ===========================================================================
  // These assumptions mirror the decode controller: a decode starts only on a
  // bank that is valid and not pending, the lock rises the cycle after, and
  // the locked bank is the job's, which holds until the lock falls. The
  // loader side stays free, so the properties hold for every loader.
  logic was_reset;
  logic was_locked;
  logic was_bank;
  logic was_startable;

  always_ff @(posedge clk) begin
    was_reset     <= !rst_n;
    was_locked    <= lock_valid;
    was_bank      <= lock_bank;
    was_startable <= dec_valid[lock_bank] && !dec_pending[lock_bank];
  end

  always_comb begin
    if (rst_n && was_reset) begin
      assume (!lock_valid);
    end
    if (rst_n && !was_reset && lock_valid && !was_locked) begin
      assume (was_startable && lock_bank == was_bank);
    end
    if (rst_n && !was_reset && lock_valid && was_locked) begin
      assume (lock_bank == was_bank);
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================
  logic [1:0] locked;
  logic [1:0] loading;
  logic [1:0] format;
  logic [1:0] was_format;

  assign locked  = u_dut.bank_locked;
  assign loading = u_dut.bank_loading;
  assign format  = load.bank_format;

  always_ff @(posedge clk) begin
    was_format <= format;
  end

  always_comb begin
    if (rst_n) begin

      // no load write reaches a bank a decode holds
      for (int b = 0; b < 2; b++) begin
        assert (!(u_dut.ram_we[b] && locked[b]));
        assert (!(locked[b] && loading[b]));
      end

      // a load is never granted into the locked bank
      if (load.grant) begin
        assert (!locked[load_req_bank]);
      end

      // one load at a time
      assert (loading != 2'b11);

      // the bank a decode holds stays valid until the decode ends
      if (lock_valid) begin
        assert (dec_valid[lock_bank]);
      end

      // a format bit only on a valid bank, and never on one loading
      for (int b = 0; b < 2; b++) begin
        if (format[b]) begin
          assert (dec_valid[b]);
          assert (!loading[b]);
        end
      end

      // the format of the bank a decode holds does not change under it
      if (!was_reset && lock_valid && was_locked) begin
        assert (format[lock_bank] == was_format[lock_bank]);
      end
    end
  end

  // Invariant that closes the induction: a loading bank is the one the
  // finishing load clears.
  always_comb begin
    if (rst_n) begin
      for (int b = 0; b < 2; b++) begin
        if (loading[b]) begin
          assert (u_dut.load_bank == b[0]);
        end
      end
    end
  end

endmodule
