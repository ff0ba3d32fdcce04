// =============================================================================
// tb_deadline.sv : iteration cap and boundary checks against a reference
// =============================================================================
`timescale 1ns / 1ps

module tb_deadline;
  import sk_pkg::*;
  import sk_sched_pkg::*;

  localparam int TRIALS = 3000;
  localparam int DECODE_TRIALS = 200;
  localparam int WATCHDOG = 800000;
  localparam int SLOT_A = 0;
  localparam int SLOT_B = 1;

  logic              clk;
  logic              rst_n;
  logic [TIME_W-1:0] time_value;
  logic              time_load;
  logic [TIME_W-1:0] time_now;
  logic              time_loaded;

  sk_cap_if cap_if ();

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

  typedef int slot_int_t[JOB_SLOTS];
  typedef longint unsigned slot_time_t[JOB_SLOTS];

  // Slot B inputs are driven unknown on a single start, because the decoder
  // leaves them unused there.
  task automatic start_decode(input bit pair, input bit bg, input int rows,
                              input slot_int_t min_iter, input slot_int_t max_iter,
                              input slot_time_t deadline);
    cap_if.start = 1'b1;
    cap_if.pair  = pair;
    cap_if.bg    = bg;
    cap_if.rows  = ROW_W'(rows);
    for (int s = 0; s < JOB_SLOTS; s++) begin
      if (s == SLOT_A || pair) begin
        cap_if.min_iter[s] = ITER_W'(min_iter[s]);
        cap_if.max_iter[s] = ITER_W'(max_iter[s]);
        cap_if.deadline[s] = deadline[s];
      end else begin
        cap_if.min_iter[s] = 'x;
        cap_if.max_iter[s] = 'x;
        cap_if.deadline[s] = 'x;
      end
    end
  endtask

  function automatic longint unsigned rand64();
    return {$urandom(), $urandom()};
  endfunction

  // ---------------------------------------------------------------------------
  // Cap trials
  // ---------------------------------------------------------------------------
  // Three trials in four start a pair, each slot with its own draw of
  // min_iter, max_iter and deadline.
  function automatic longint unsigned draw_deadline(input longint unsigned tau,
                                                    input longint unsigned span);
    unique case ($urandom_range(
        5, 0
    ))
      0: return tau - longint'($urandom_range(5000, 1));
      1: return tau + span + longint'($urandom_range(5000, 0));
      2: return rand64();
      3: return 64'hFFFF_FFFF_FFFF_FFFF;
      default: return tau + longint'($urandom_range(int'(span) + 20, 0));
    endcase
  endfunction

  task automatic cap_trial(input int trial);
    bit              pair;
    bit              bg;
    int              rows;
    slot_int_t       min_iter;
    slot_int_t       max_iter;
    slot_time_t      deadline;
    slot_int_t       expect_cap;
    longint unsigned tau;
    longint unsigned span;
    int              pick;

    pair = ($urandom_range(3, 0) != 0);
    bg   = $urandom_range(1, 0);
    rows = $urandom_range(int'(BG_ROWS[bg]), ROWS_MIN);

    // time near zero, in the middle, or close to the 64-bit wrap
    pick = $urandom_range(2, 0);
    if (pick == 1) begin
      load_time(rand64());
    end else if (pick == 2) begin
      load_time(64'hFFFF_FFFF_FFFF_FFFF - longint'($urandom_range(20000, 0)));
    end
    tau = ref_time;

    for (int s = 0; s < JOB_SLOTS; s++) begin
      max_iter[s] = $urandom_range(ITER_MAX, 1);
      min_iter[s] = $urandom_range(max_iter[s], 1);
      span        = T_START + max_iter[s] * period_of(bg, rows) + tail_of(bg, rows);
      deadline[s] = draw_deadline(tau, span);
    end

    start_decode(pair, bg, rows, min_iter, max_iter, deadline);
    step();
    cap_if.start = 1'b0;
    repeat (CAP_LATENCY - 1) begin
      if (cap_if.cap_valid) begin
        $display("trial %0d: cap_valid early", trial);
        errors++;
      end
      step();
    end

    if (!cap_if.cap_valid) begin
      $display("trial %0d: cap_valid missing at start + %0d", trial, CAP_LATENCY);
      errors++;
    end else begin
      if (cap_if.t_start != tau) begin
        $display("trial %0d: t_start %0h, expected %0h", trial, cap_if.t_start, tau);
        errors++;
      end
      for (int s = 0; s < JOB_SLOTS; s++) begin
        if (s == SLOT_B && !pair) begin
          if ($isunknown({cap_if.cap[s], cap_if.skip[s]})) begin
            $display("trial %0d: single start, slot B cap %0d skip %0d not known", trial,
                     cap_if.cap[s], cap_if.skip[s]);
            errors++;
          end
          continue;
        end
        expect_cap[s] = ref_cap(bg, rows, max_iter[s], tau, deadline[s]);
        if (int'(cap_if.cap[s]) != expect_cap[s]
            || cap_if.skip[s] != (expect_cap[s] < min_iter[s])) begin
          $display(
              "trial %0d slot %0d (pair %0d): bg %0d R %0d min %0d max %0d tau %0h deadline %0h: cap %0d skip %0d, expected %0d %0d",
              trial, s, pair, bg, rows, min_iter[s], max_iter[s], tau, deadline[s], cap_if.cap[s],
              cap_if.skip[s], expect_cap[s], expect_cap[s] < min_iter[s]);
          errors++;
        end
      end
    end
    step();
  endtask

  // ---------------------------------------------------------------------------
  // Decode trials: boundaries and finish with time loads
  // ---------------------------------------------------------------------------
  // The decoder side raises boundary k in cycle t_s + T(k) - 2 while a slot
  // still runs, and finish of a slot in cycle t_s + T(k) of its last iteration.
  // A slot stops at its cap or at a boundary check that fails.
  longint unsigned t_s;
  int              load_cycle;
  longint unsigned load_target;
  longint signed   load_jump;
  bit              loaded;
  bit              finish_due     [JOB_SLOTS];
  int              finish_cycle   [JOB_SLOTS];
  slot_time_t      trial_deadline;

  // One step of the decode, with the time load and the finish checks of the
  // cycle reached.
  task automatic decode_step(input int trial);
    if (int'(cycle - t_s) == load_cycle) begin
      time_value = (load_target != 0) ? load_target : ref_time + 1 + load_jump;
      time_load  = 1'b1;
      loaded     = 1'b1;
    end
    step();
    time_load     = 1'b0;
    cap_if.finish = '0;
    for (int s = 0; s < JOB_SLOTS; s++) begin
      if (finish_due[s] && int'(cycle - t_s) == finish_cycle[s]) begin
        finish_due[s]    = 1'b0;
        cap_if.finish[s] = 1'b1;
        #0.1;
        if (cap_if.t_finish != ref_time || cap_if.late[s] != (ref_time > trial_deadline[s])) begin
          $display("decode %0d slot %0d: finish time %0h late %0d, expected %0h %0d", trial, s,
                   cap_if.t_finish, cap_if.late[s], ref_time, ref_time > trial_deadline[s]);
          errors++;
        end
      end
    end
  endtask

  task automatic decode_trial(input int trial);
    bit              pair;
    bit              bg;
    int              rows;
    int              period;
    int              last_cap;
    int              aim_slot;
    slot_int_t       min_iter;
    slot_int_t       max_iter;
    slot_int_t       cap;
    bit              running        [JOB_SLOTS];
    longint unsigned tau;
    longint unsigned now;
    bit              expect_proceed;

    pair   = (trial % 4 != 3);
    bg     = $urandom_range(1, 0);
    rows   = $urandom_range(int'(BG_ROWS[bg]), ROWS_MIN);
    period = period_of(bg, rows);
    tau    = ref_time;
    for (int s = 0; s < JOB_SLOTS; s++) begin
      min_iter[s] = 1;
      max_iter[s] = $urandom_range(12, 2);
      trial_deadline[s] = tau + T_START + max_iter[s] * period + tail_of(bg, rows) +
          longint'($urandom_range(3 * period, 0));
    end
    t_s = cycle;

    start_decode(pair, bg, rows, min_iter, max_iter, trial_deadline);
    step();
    cap_if.start = 1'b0;
    repeat (CAP_LATENCY - 1) step();
    last_cap = 0;
    for (int s = 0; s < JOB_SLOTS; s++) begin
      running[s]    = (s == SLOT_A || pair);
      finish_due[s] = 1'b0;
      cap[s]        = int'(cap_if.cap[s]);
      if (running[s]) begin
        if (cap[s] != max_iter[s]) begin
          $display("decode %0d slot %0d: cap %0d, expected %0d", trial, s, cap[s], max_iter[s]);
          errors++;
          cap[s] = max_iter[s];
        end
        if (cap[s] > last_cap) last_cap = cap[s];
      end
    end

    // One forward or backward load somewhere in the decode. Every other trial
    // aims the load so that one boundary check of one slot lands within a
    // cycle of its limit.
    load_cycle  = $urandom_range(T_START + last_cap * period, CAP_LATENCY + 1);
    load_jump   = longint'($urandom_range(4 * period, 0)) - longint'(period);
    load_target = 0;
    aim_slot    = pair ? $urandom_range(1, 0) : SLOT_A;
    if (trial % 2 == 1 && cap[aim_slot] >= 2) begin
      int k_target;
      int b_target;
      k_target = $urandom_range(cap[aim_slot] - 1, 1);
      b_target = T_START + k_target * period + tail_of(bg, rows) - 2;
      load_cycle = $urandom_range(b_target - 1, CAP_LATENCY + 1);
      load_target = trial_deadline[aim_slot] - 2 - period + longint'($urandom_range(2, 0)) - 1 -
          longint'(b_target - load_cycle - 1);
    end
    loaded = 1'b0;

    for (int k = 1; k <= last_cap && (running[SLOT_A] || running[SLOT_B]); k++) begin
      int boundary_cycle;
      boundary_cycle = T_START + k * period + tail_of(bg, rows) - 2;
      while (int'(cycle - t_s) < boundary_cycle) decode_step(trial);

      // slots at their cap end here without a check
      for (int s = 0; s < JOB_SLOTS; s++) begin
        if (running[s] && k == cap[s]) begin
          running[s]      = 1'b0;
          finish_due[s]   = 1'b1;
          finish_cycle[s] = boundary_cycle + 2;
        end
      end
      if (!(running[SLOT_A] || running[SLOT_B])) break;

      cap_if.boundary = 1'b1;
      cap_if.iter     = ITER_W'(k);
      #0.1;
      now = ref_time;
      if (!pair && $isunknown(cap_if.proceed[SLOT_B])) begin
        $display("decode %0d: boundary %0d, single start, slot B proceed not known", trial, k);
        errors++;
      end
      for (int s = 0; s < JOB_SLOTS; s++) begin
        if (!running[s]) continue;
        expect_proceed = !loaded || (128'(now) + 2 + 128'(period) <= 128'(trial_deadline[s]));
        if (cap_if.proceed[s] != expect_proceed) begin
          $display(
              "decode %0d slot %0d: boundary %0d proceed %0d expected %0d (loaded %0d time %0h deadline %0h)",
              trial, s, k, cap_if.proceed[s], expect_proceed, loaded, now, trial_deadline[s]);
          errors++;
        end
        if (!expect_proceed) begin
          running[s]      = 1'b0;
          finish_due[s]   = 1'b1;
          finish_cycle[s] = boundary_cycle + 2;
        end
      end
      decode_step(trial);
      cap_if.boundary = 1'b0;
    end

    // finish cycles still ahead
    while (finish_due[SLOT_A] || finish_due[SLOT_B]) decode_step(trial);
    if (!pair && $isunknown(cap_if.late[SLOT_B])) begin
      $display("decode %0d: single start, slot B late not known", trial);
      errors++;
    end
    step();
    cap_if.finish = '0;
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
    cap_if.pair     = 1'b0;
    cap_if.bg       = 1'b0;
    cap_if.rows     = '0;
    cap_if.min_iter = '0;
    cap_if.max_iter = '0;
    cap_if.deadline = '0;
    cap_if.boundary = 1'b0;
    cap_if.iter     = '0;
    cap_if.finish   = '0;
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
