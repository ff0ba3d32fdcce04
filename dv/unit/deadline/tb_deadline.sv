// =============================================================================
// tb_deadline.sv : iteration cap and boundary checks against a reference
// =============================================================================
`timescale 1ns / 1ps

module tb_deadline;
  import sk_pkg::*;
  import sk_sched_pkg::*;

  localparam int TRIALS = 3000;
  localparam int DECODE_TRIALS = 200;
  localparam int WATCHDOG = 400000;

  logic              clk;
  logic              rst_n;
  logic [TIME_W-1:0] time_value;
  logic              time_load;
  logic [TIME_W-1:0] time_now;
  logic              time_loaded;

  sk_cap_if cap_if (
      .clk  (clk),
      .rst_n(rst_n)
  );

  sk_time_base u_time (
      .clk        (clk),
      .rst_n      (rst_n),
      .time_value (time_value),
      .time_load  (time_load),
      .time_now   (time_now),
      .time_loaded(time_loaded)
  );

  sk_deadline_sched u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .time_now (time_now),
      .time_load(time_load),
      .cap_if   (cap_if)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // ---------------------------------------------------------------------------
  // Reference time, one value per cycle
  // ---------------------------------------------------------------------------
  longint unsigned ref_time;
  longint unsigned cycle;
  int              errors;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      ref_time <= 0;
    end else if (time_load) begin
      ref_time <= time_value;
    end else begin
      ref_time <= ref_time + 1;
    end
  end

  initial begin
    cycle = 0;
    #(2 * WATCHDOG);
    $display("watchdog expired at cycle %0d", cycle);
    $display("TEST FAILED");
    $finish;
  end

  // ---------------------------------------------------------------------------
  // Reference cap from the decode time formula
  // ---------------------------------------------------------------------------
  function automatic int unsigned period_of(input bit bg, input int rows);
    return P_TABLE[bg][rows];
  endfunction

  function automatic int unsigned tail_of(input bit bg, input int rows);
    return T_TAIL_TABLE[bg][rows];
  endfunction

  function automatic int ref_cap(input bit bg, input int rows, input int max_iter,
                                 input longint unsigned tau, input longint unsigned deadline);
    logic [127:0] finish;
    for (int iters = max_iter; iters >= 1; iters--) begin
      finish = 128'(tau) + 128'(T_START) + 128'(iters) * 128'(period_of(bg, rows)) +
          128'(tail_of(bg, rows));
      if (finish <= 128'(deadline)) begin
        return iters;
      end
    end
    return 0;
  endfunction

  // ---------------------------------------------------------------------------
  // Stimulus helpers
  // ---------------------------------------------------------------------------
  task automatic step();
    @(posedge clk);
    #0.1;
  endtask

  task automatic load_time(input longint unsigned value);
    time_value = value;
    time_load  = 1'b1;
    step();
    time_load = 1'b0;
  endtask

  task automatic start_decode(input bit bg, input int rows, input int min_iter, input int max_iter,
                              input longint unsigned deadline);
    cap_if.start    = 1'b1;
    cap_if.bg       = bg;
    cap_if.rows     = ROW_W'(rows);
    cap_if.min_iter = ITER_W'(min_iter);
    cap_if.max_iter = ITER_W'(max_iter);
    cap_if.deadline = deadline;
  endtask

  function automatic longint unsigned rand64();
    return {$urandom(), $urandom()};
  endfunction

  // ---------------------------------------------------------------------------
  // Cap trials
  // ---------------------------------------------------------------------------
  task automatic cap_trial(input int trial);
    bit              bg;
    int              rows;
    int              min_iter;
    int              max_iter;
    longint unsigned tau;
    longint unsigned deadline;
    longint unsigned span;
    int              expect_cap;
    int              pick;

    bg       = $urandom_range(1, 0);
    rows     = $urandom_range(int'(BG_ROWS[bg]), ROWS_MIN);
    max_iter = $urandom_range(ITER_MAX, 1);
    min_iter = $urandom_range(max_iter, 1);

    // time near zero, in the middle, or close to the 64-bit wrap
    pick     = $urandom_range(2, 0);
    if (pick == 1) begin
      load_time(rand64());
    end else if (pick == 2) begin
      load_time(64'hFFFF_FFFF_FFFF_FFFF - longint'($urandom_range(20000, 0)));
    end
    tau  = ref_time;
    span = T_START + max_iter * period_of(bg, rows) + tail_of(bg, rows);

    pick = $urandom_range(5, 0);
    unique case (pick)
      0: deadline = tau - longint'($urandom_range(5000, 1));
      1: deadline = tau + span + longint'($urandom_range(5000, 0));
      2: deadline = rand64();
      3: deadline = 64'hFFFF_FFFF_FFFF_FFFF;
      default: deadline = tau + longint'($urandom_range(int'(span) + 20, 0));
    endcase

    start_decode(bg, rows, min_iter, max_iter, deadline);
    step();
    cap_if.start = 1'b0;
    repeat (CAP_LATENCY - 1) begin
      if (cap_if.cap_valid) begin
        $display("trial %0d: cap_valid early", trial);
        errors++;
      end
      step();
    end

    expect_cap = ref_cap(bg, rows, max_iter, tau, deadline);
    if (!cap_if.cap_valid) begin
      $display("trial %0d: cap_valid missing at start + %0d", trial, CAP_LATENCY);
      errors++;
    end else if (int'(cap_if.cap[0]) != expect_cap || cap_if.skip[0] != (expect_cap < min_iter)
                 || cap_if.t_start != tau) begin
      $display(
          "trial %0d: bg %0d R %0d min %0d max %0d tau %0h deadline %0h: cap %0d skip %0d t_start %0h, expected %0d %0d %0h",
          trial, bg, rows, min_iter, max_iter, tau, deadline, cap_if.cap[0], cap_if.skip[0],
          cap_if.t_start, expect_cap, expect_cap < min_iter, tau);
      errors++;
    end
    step();
  endtask

  // ---------------------------------------------------------------------------
  // Decode trials: boundaries and finish with time loads
  // ---------------------------------------------------------------------------
  // The decoder side raises boundary k in cycle t_s + T(k) - 2 and finish in
  // cycle t_s + T(k) of the last iteration run.
  task automatic decode_trial(input int trial);
    bit              bg;
    int              rows;
    int              max_iter;
    int              period;
    int              cap;
    int              iters;
    int              load_cycle;
    longint unsigned t_s;
    longint unsigned tau;
    longint unsigned deadline;
    longint signed   jump;
    longint unsigned target;
    longint unsigned now;
    bit              loaded;
    bit              expect_proceed;
    int              decode_end;

    bg = $urandom_range(1, 0);
    rows = $urandom_range(int'(BG_ROWS[bg]), ROWS_MIN);
    max_iter = $urandom_range(12, 2);
    period = period_of(bg, rows);
    tau = ref_time;
    deadline = tau + T_START + max_iter * period + tail_of(bg, rows) +
        longint'($urandom_range(3 * period, 0));
    t_s = cycle;

    start_decode(bg, rows, 1, max_iter, deadline);
    step();
    cap_if.start = 1'b0;
    repeat (CAP_LATENCY - 1) step();
    cap        = cap_if.cap[0];

    // One forward or backward load somewhere in the decode. Every other trial
    // aims the load so that one boundary check lands within a cycle of its limit.
    load_cycle = $urandom_range(T_START + cap * period, CAP_LATENCY + 1);
    jump       = longint'($urandom_range(4 * period, 0)) - longint'(period);
    target     = 0;
    if (trial % 2 == 1 && cap >= 2) begin
      int k_target;
      int b_target;
      k_target = $urandom_range(cap - 1, 1);
      b_target = T_START + k_target * period + tail_of(bg, rows) - 2;
      load_cycle = $urandom_range(b_target - 1, CAP_LATENCY + 1);
      target = deadline - 2 - period + longint'($urandom_range(2, 0)) - 1 -
          longint'(b_target - load_cycle - 1);
    end
    loaded     = 1'b0;
    iters      = 0;
    decode_end = 0;

    for (int k = 1; k <= cap && decode_end == 0; k++) begin
      int boundary_cycle;
      boundary_cycle = T_START + k * period + tail_of(bg, rows) - 2;
      while (int'(cycle - t_s) < boundary_cycle) begin
        if (int'(cycle - t_s) == load_cycle) begin
          time_value = (target != 0) ? target : ref_time + 1 + jump;
          time_load  = 1'b1;
          loaded     = 1'b1;
        end
        step();
        time_load = 1'b0;
      end
      iters = k;
      if (k == cap) begin
        decode_end = 1;
      end else begin
        cap_if.boundary = 1'b1;
        cap_if.iter     = ITER_W'(k);
        #0.1;
        now = ref_time;
        expect_proceed = !loaded || (128'(now) + 2 + 128'(period) <= 128'(deadline));
        if (cap_if.proceed[0] != expect_proceed) begin
          $display(
              "decode %0d: boundary %0d proceed %0d expected %0d (loaded %0d time %0h deadline %0h)",
              trial, k, cap_if.proceed[0], expect_proceed, loaded, now, deadline);
          errors++;
        end
        step();
        cap_if.boundary = 1'b0;
        if (!expect_proceed) begin
          decode_end = 1;
        end
      end
    end

    // finish cycle
    while (int'(cycle - t_s) < T_START + iters * period + tail_of(
        bg, rows
    )) begin
      step();
    end
    cap_if.finish = 1'b1;
    #0.1;
    if (cap_if.t_finish != ref_time || cap_if.late != (ref_time > deadline)) begin
      $display("decode %0d: finish time %0h late %0d, expected %0h %0d", trial, cap_if.t_finish,
               cap_if.late, ref_time, ref_time > deadline);
      errors++;
    end
    step();
    cap_if.finish = 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    errors          = 0;
    rst_n           = 1'b0;
    time_value      = '0;
    time_load       = 1'b0;
    cap_if.start    = 1'b0;
    cap_if.bg       = 1'b0;
    cap_if.rows     = '0;
    cap_if.min_iter = '0;
    cap_if.max_iter = '0;
    cap_if.deadline = '0;
    cap_if.boundary = 1'b0;
    cap_if.iter     = '0;
    cap_if.finish   = 1'b0;
    repeat (4) step();
    rst_n = 1'b1;
    step();

    if (time_now != ref_time) begin
      $display("time after reset %0h, expected %0h", time_now, ref_time);
      errors++;
    end

    for (int trial = 0; trial < TRIALS; trial++) begin
      cap_trial(trial);
      if (time_now != ref_time) begin
        $display("trial %0d: time %0h expected %0h", trial, time_now, ref_time);
        errors++;
      end
    end

    for (int trial = 0; trial < DECODE_TRIALS; trial++) begin
      decode_trial(trial);
    end

    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("%0d errors", errors);
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
