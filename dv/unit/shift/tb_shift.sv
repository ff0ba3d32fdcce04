// =============================================================================
// tb_shift.sv : cyclic shifter against a reference segment rotation
// =============================================================================
module tb_shift;
  import sk_pkg::*;

  localparam int CYCLE_LIMIT = 200_000;
  localparam int SIZES = 51;
  localparam int WIDE = 8;
  localparam int NARROW = 1;

  // Lifting sizes of the specification, Table 5.3.2-1
  localparam int ZC_LIST[SIZES] = '{
      2,
      4,
      8,
      16,
      32,
      64,
      128,
      256,
      3,
      6,
      12,
      24,
      48,
      96,
      192,
      384,
      5,
      10,
      20,
      40,
      80,
      160,
      320,
      7,
      14,
      28,
      56,
      112,
      224,
      9,
      18,
      36,
      72,
      144,
      288,
      11,
      22,
      44,
      88,
      176,
      352,
      13,
      26,
      52,
      104,
      208,
      15,
      30,
      60,
      120,
      240
  };

  typedef logic [LANES-1:0][WIDE-1:0] wide_t;
  typedef logic [LANES-1:0][NARROW-1:0] narrow_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Devices under test
  // ---------------------------------------------------------------------------
  logic               in_valid;
  wide_t              in_wide;
  narrow_t            in_narrow;
  logic    [ZC_W-1:0] zc;
  logic    [ZC_W-1:0] shift;
  logic               inverse;
  logic               out_valid_wide;
  logic               out_valid_narrow;
  wide_t              out_wide;
  narrow_t            out_narrow;

  sk_cyclic_shift #(
      .W(WIDE)
  ) u_wide (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_data  (in_wide),
      .zc       (zc),
      .shift    (shift),
      .inverse  (inverse),
      .out_valid(out_valid_wide),
      .out_data (out_wide)
  );

  sk_cyclic_shift #(
      .W(NARROW)
  ) u_narrow (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_data  (in_narrow),
      .zc       (zc),
      .shift    (shift),
      .inverse  (inverse),
      .out_valid(out_valid_narrow),
      .out_data (out_narrow)
  );

  // ---------------------------------------------------------------------------
  // Reference rotation
  // ---------------------------------------------------------------------------
  // A size of at most HALF_LANES rotates the segments at lanes 0 and
  // HALF_LANES on their own, and every other lane reads zero.
  function automatic int segment_step(int size);
    return (size <= HALF_LANES) ? HALF_LANES : LANES;
  endfunction

  function automatic wide_t rotate_wide(wide_t data, int size, int amount, bit inv);
    wide_t result = '0;
    for (int base = 0; base < LANES; base += segment_step(size)) begin
      for (int i = 0; i < size; i++) begin
        if (inv) result[base+(i+amount)%size] = data[base+i];
        else result[base+i] = data[base+(i+amount)%size];
      end
    end
    return result;
  endfunction

  function automatic narrow_t rotate_narrow(narrow_t data, int size, int amount, bit inv);
    narrow_t result = '0;
    for (int base = 0; base < LANES; base += segment_step(size)) begin
      for (int i = 0; i < size; i++) begin
        if (inv) result[base+(i+amount)%size] = data[base+i];
        else result[base+i] = data[base+(i+amount)%size];
      end
    end
    return result;
  endfunction

  // ---------------------------------------------------------------------------
  // Expectation pipeline and scoring
  // ---------------------------------------------------------------------------
  logic    expect_valid [3];
  wide_t   expect_wide  [3];
  narrow_t expect_narrow[3];
  int      errors = 0;
  int      checked = 0;
  int      cycles = 0;

  task automatic score();
    if (out_valid_wide !== expect_valid[2] || out_valid_narrow !== expect_valid[2]) begin
      errors++;
      $error("cycle %0d: out_valid %b/%b, expected %b", cycles, out_valid_wide, out_valid_narrow,
             expect_valid[2]);
    end else if (expect_valid[2]) begin
      checked++;
      if (out_wide !== expect_wide[2]) begin
        errors++;
        if (errors < 10) $error("cycle %0d: 8-bit output differs", cycles);
      end
      if (out_narrow !== expect_narrow[2]) begin
        errors++;
        if (errors < 10) $error("cycle %0d: 1-bit output differs", cycles);
      end
    end
  endtask

  task automatic step(bit valid, int size, int amount, bit inv);
    @(negedge clk);
    cycles++;
    expect_valid[2]  = expect_valid[1];
    expect_wide[2]   = expect_wide[1];
    expect_narrow[2] = expect_narrow[1];
    expect_valid[1]  = expect_valid[0];
    expect_wide[1]   = expect_wide[0];
    expect_narrow[1] = expect_narrow[0];
    score();
    in_valid = valid;
    zc       = valid ? ZC_W'(size) : ZC_W'($urandom);
    shift    = valid ? ZC_W'(amount) : ZC_W'($urandom);
    inverse  = valid ? inv : 1'($urandom);
    for (int lane = 0; lane < LANES; lane++) begin
      in_wide[lane]   = WIDE'($urandom);
      in_narrow[lane] = NARROW'($urandom);
    end
    expect_valid[0] = valid && rst_n;
    if (valid) begin
      expect_wide[0]   = rotate_wide(in_wide, size, amount, inv);
      expect_narrow[0] = rotate_narrow(in_narrow, size, amount, inv);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  // Every size up to ZC_MAX with every shift in both directions. Builds wider
  // than 64 lanes take the end values and eight random shifts of each size
  // above HALF_LANES, unless +full is given. Every lane gets its own random
  // value, so the two segments of a half size never hold the same data.
  bit full;
  int half_sizes_run = 0;

  task automatic run_size(int size);
    if (size <= HALF_LANES) half_sizes_run++;
    for (int dir = 0; dir < 2; dir++) begin
      for (int amount = 0; amount < size; amount++) begin
        if (full || size <= HALF_LANES || amount < 3 || amount > size - 3 || $urandom_range(
                0, size - 1
            ) < 8) begin
          while ($urandom_range(0, 7) == 0) step(1'b0, 0, 0, 1'b0);
          step(1'b1, size, amount, dir[0]);
        end
      end
    end
  endtask

  initial begin
    static int sizes_run = 0;
    full = (LANES <= 64) || $test$plusargs("full");
    for (int i = 0; i < 3; i++) expect_valid[i] = 1'b0;
    in_valid  = 1'b0;
    zc        = '0;
    shift     = '0;
    inverse   = 1'b0;
    in_wide   = '0;
    in_narrow = '0;
    repeat (4) step(1'b0, 0, 0, 1'b0);
    rst_n = 1'b1;
    repeat (2) step(1'b0, 0, 0, 1'b0);

    for (int s = 0; s < SIZES; s++) begin
      if (ZC_LIST[s] <= ZC_MAX) begin
        run_size(ZC_LIST[s]);
        sizes_run++;
      end
    end

    // reset in mid-traffic, then a vector in the first cycle after it
    // Vectors still in the pipeline are dropped by the reset.
    step(1'b1, ZC_MAX, 1, 1'b0);
    rst_n = 1'b0;
    expect_valid[0] = 1'b0;
    expect_valid[1] = 1'b0;
    step(1'b1, ZC_MAX, 2, 1'b1);
    step(1'b0, 0, 0, 1'b0);
    rst_n = 1'b1;
    step(1'b1, ZC_MAX, ZC_MAX - 1, 1'b1);
    repeat (4) step(1'b0, 0, 0, 1'b0);

    $display("tb_shift: %0d sizes, %0d of them half sizes, %0d vectors checked, %0d errors",
             sizes_run, half_sizes_run, checked, errors);
    if (errors == 0 && checked > 0 && half_sizes_run > 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

  initial begin
    repeat (CYCLE_LIMIT) @(posedge clk);
    $error("tb_shift: watchdog expired");
    $display("TEST FAILED");
    $finish;
  end

endmodule
