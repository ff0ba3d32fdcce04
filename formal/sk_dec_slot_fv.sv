// =============================================================================
// sk_dec_slot_fv.sv : proof harness of the decode slot stop rule
// =============================================================================
module sk_dec_slot_fv
  import sk_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // decode control side, free within its rules
    input logic                load,
    input job_t                load_job,
    input logic                load_paired,
    input logic                load_hd_buf,
    input logic                start,
    input logic                running,
    input logic                cap_valid,
    input logic   [ITER_W-1:0] cap,
    input logic                skip,
    input logic   [TIME_W-1:0] t_start,
    input logic                boundary,
    input logic                boundary_proceed,
    input logic   [TIME_W-1:0] t_finish,
    input logic                late,
    input logic                decide,
    input logic   [ITER_W-1:0] iter,
    input logic                row_done,
    input logic   [ ROW_W-1:0] row_pos,
    input sides_t              row_ok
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
  logic              used;
  logic              live;
  logic              below_cap;
  logic [ITER_W-1:0] iter_cap;
  logic              stop_next;
  logic              writes;
  logic              finish;
  logic              drained;
  job_t              job;

  sk_dec_slot u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .load            (load),
      .load_job        (load_job),
      .load_paired     (load_paired),
      .load_hd_buf     (load_hd_buf),
      .start           (start),
      .running         (running),
      .cap_valid       (cap_valid),
      .cap             (cap),
      .skip            (skip),
      .t_start         (t_start),
      .boundary        (boundary),
      .boundary_proceed(boundary_proceed),
      .t_finish        (t_finish),
      .late            (late),
      .decide          (decide),
      .iter            (iter),
      .row_done        (row_done),
      .row_pos         (row_pos),
      .row_ok          (row_ok),
      .used            (used),
      .live            (live),
      .below_cap       (below_cap),
      .iter_cap        (iter_cap),
      .stop_next       (stop_next),
      .writes          (writes),
      .finish          (finish),
      .drained         (drained),
      .job             (job)
  );

  // ===========================================================================
  // Job fields
  // ===========================================================================
  // The token the slot holds gives the job's own fields.
  logic             layer_on;
  logic             clean;
  logic [ROW_W-1:0] rows;
  logic             last_pos;

  assign rows     = job.rows;
  assign layer_on = job.desc.et_enable && job.desc.et_layer;
  assign clean    = ((row_ok & job.sides) == job.sides);
  assign last_pos = (row_pos == rows - 1'b1);

  // ===========================================================================
  // Decode control rules
  // ===========================================================================
  // Schedule position as the decode control counts it: row_done cycles since
  // the decode start or the last decision
  logic [ROW_W-1:0] position;

  always_ff @(posedge clk) begin
    if (!rst_n || start || decide) begin
      position <= '0;
    end else if (row_done) begin
      position <= position + 1'b1;
    end
  end

  // iteration count bookkeeping
  logic              after_start;
  logic              after_decide;
  logic              after_go_on;
  logic [ITER_W-1:0] last_iter;

  always_ff @(posedge clk) begin
    after_start  <= rst_n && start;
    after_decide <= rst_n && decide;
    after_go_on  <= rst_n && decide && live && !stop_next;
    last_iter    <= iter;
  end

  always_comb begin
    if (rst_n && started) begin

      // R1: a slot starts only in the cycle that loads its token, since the
      // decode start and the pair decision are both part of a take.
      if (start) begin
        assume (load);
      end

      // R2: a decoded job has ROWS_MIN <= R <= the graph's row count
      // (Numerics Specification, section 3.7).
      if (start) begin
        assume (load_job.rows >= ROW_W'(ROWS_MIN));
        assume (load_job.rows <= sk_sched_pkg::BG_ROWS[load_job.desc.bg]);
      end

      // R3: the decision of an iteration falls on the last write of its last
      // row, W(bg, R, R - 1) = P + T_TAIL - 1 (Decode timing, section 4.1).
      if (decide) begin
        assume (row_done);
      end

      // R4: row_pos counts the row_done cycles since the decode start or the
      // last decision, and is 0 after either.
      assume (row_pos == position);

      // R5: while the job runs, every iteration plays the R rows of the
      // active schedule, so the decision comes exactly with position R - 1
      // (Decode timing, sections 1.1 and 4.1).
      if (live) begin
        assume (decide == (row_done && last_pos));
      end

      // R6: iter is 1 after the start and steps by one at a decision, unless
      // every slot of the decode stops there, when it may hold.
      if (after_start) begin
        assume (iter == ITER_W'(1));
      end else if (after_go_on) begin
        assume (iter == last_iter + 1'b1);
      end else if (after_decide) begin
        assume (iter == last_iter || iter == last_iter + 1'b1);
      end else begin
        assume (iter == last_iter);
      end
    end
  end

  // ===========================================================================
  // Reference of the termination rules
  // ===========================================================================
  // Clean-row counter of the Numerics Specification, section 5.3, updated
  // after the last write of every row the job runs
  logic [ROW_W-1:0] counter;
  logic [ROW_W-1:0] counter_after;

  assign counter_after = !clean ? '0 : (counter == rows) ? counter : counter + 1'b1;

  always_ff @(posedge clk) begin
    if (!rst_n || load) begin
      counter <= '0;
    end else if (live && row_done) begin
      counter <= counter_after;
    end
  end

  // every row of the current iteration clean so far (section 5.2)
  logic iteration_clean;

  always_ff @(posedge clk) begin
    if (!rst_n || load || decide) begin
      iteration_clean <= 1'b1;
    end else if (row_done && !clean) begin
      iteration_clean <= 1'b0;
    end
  end

  // outcome of the last boundary check of the job
  logic proceed;

  always_ff @(posedge clk) begin
    if (!rst_n || load) begin
      proceed <= 1'b1;
    end else if (boundary && live) begin
      proceed <= boundary_proceed;
    end
  end

  // The three tests of the Interface Specification, section 11.1
  logic min_met;
  logic boundary_end;
  logic iteration_test;
  logic layer_test;

  assign min_met = (iter > job.desc.min_iter) || ((iter == job.desc.min_iter) && last_pos);
  assign boundary_end = decide && ((iter >= iter_cap) || !proceed);
  assign iteration_test = job.desc.et_enable && !job.desc.et_layer && decide
                          && (iter >= job.desc.min_iter) && iteration_clean && clean;
  assign layer_test = layer_on && row_done && (counter_after == rows) && min_met;

  // stopped after its stop cycle, until the next load
  logic stopped;

  always_ff @(posedge clk) begin
    if (!rst_n || load) begin
      stopped <= 1'b0;
    end else if (stop_next) begin
      stopped <= 1'b1;
    end
  end

  // record fields expected at the finish
  logic [ROW_W-1:0] expect_pos;
  logic             expect_not_confirmed;
  logic             expect_early;

  always_ff @(posedge clk) begin
    if (stop_next) begin
      expect_pos <= row_pos;
      expect_not_confirmed <= layer_on ? (counter_after != rows) : !(iteration_clean && clean);
      expect_early <= (layer_test || iteration_test) && ((iter < iter_cap) || !last_pos);
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================
  always_comb begin
    if (rst_n && started) begin

      // a_layer_no_write_after_stop: no write request from the stop cycle
      // until the next load
      if (stop_next || stopped) begin
        assert (!writes);
      end

      // a stop comes only in a row's last-write cycle of a running job
      if (stop_next) begin
        assert (live && row_done);
      end

      // a_layer_stop_counter: a stop on the test with et_layer 1 needs
      // et_enable 1 and the counter at R after the row
      if (stop_next && !boundary_end && job.desc.et_layer) begin
        assert (job.desc.et_enable && (counter_after == rows));
      end

      // a_layer_stop_min_iter: and k > min_iter, or k = min_iter at R - 1
      if (stop_next && !boundary_end && job.desc.et_layer) begin
        assert (min_met);
      end

      // the layer test met always stops the job
      if (live && layer_test) begin
        assert (stop_next);
      end

      // the cap's boundary and a failed boundary check always stop it
      if (live && boundary_end) begin
        assert (stop_next);
      end

      // With et_layer 0 the slot stops only at a decision, and there exactly
      // by the iteration-level rule.
      if (stop_next && !job.desc.et_layer) begin
        assert (decide);
      end
      if (live && decide && !job.desc.et_layer) begin
        assert (stop_next == (boundary_end || iteration_test));
      end

      // record of the stop
      if (finish) begin
        assert (job.stop_pos == expect_pos);
        assert (job.status.flags[FL_NOT_CONFIRMED] == expect_not_confirmed);
        assert (job.status.flags[FL_EARLY_TERM] == expect_early);
      end

      // a_layer_counter_bound: the counter never exceeds R, and clean_near
      // tells whether one more clean row brings it to R
      assert (u_dut.clean_rows == counter);
      if (used) begin
        assert (u_dut.clean_rows <= rows);
        assert (u_dut.clean_near == (int'(u_dut.clean_rows) + 1 >= int'(rows)));
      end
    end
  end

  // ===========================================================================
  // Induction invariants
  // ===========================================================================
  // Facts of the slot state that the rules keep, asserted so that the
  // induction starts only from states that a decode can reach.
  always_comb begin
    if (rst_n && started) begin
      if (live) begin
        assert (used);
        assert (position < rows);
        assert (u_dut.proceed == proceed);
        assert (u_dut.acc_ok == iteration_clean);
      end
      if (used) begin
        assert (rows >= ROW_W'(ROWS_MIN));
        assert (rows <= sk_sched_pkg::BG_ROWS[job.desc.bg]);
      end
      if (stopped) begin
        assert (!live);
      end
    end
  end

  // ===========================================================================
  // Reach
  // ===========================================================================
  logic counter_full;

  assign counter_full = (counter == rows);

  always_comb begin
    if (rst_n && started) begin
      // layer stops after position 0, after a middle position and at a decision
      cover (stop_next && layer_test && (row_pos == '0) && !boundary_end);
      cover (stop_next && layer_test && (row_pos != '0) && !last_pos);
      cover (stop_next && layer_test && decide && !boundary_end);

      // a stop that min_iter deferred, taken at the decision of iteration min_iter
      cover (stop_next && layer_test && decide && !boundary_end && counter_full
             && (iter == job.desc.min_iter) && (iter > ITER_W'(1)));

      // iteration-level stop, and an end at the cap with the counter short of R
      cover (stop_next && iteration_test && (iter < iter_cap));
      cover (stop_next && layer_on && boundary_end && !layer_test && (iter == iter_cap));

      // the record of a stop inside an iteration
      cover (finish && job.status.flags[FL_EARLY_TERM] && (job.stop_pos < rows - 1'b1)
             && (job.iters > ITER_W'(1)));
    end
  end

endmodule
