// =============================================================================
// sk_deadline_sched.sv : iteration caps and boundary checks against deadlines
// =============================================================================
module sk_deadline_sched (
    input logic                                    clk,
    input logic                                    rst_n,
    input logic               [sk_pkg::TIME_W-1:0] time_now,
    input logic                                    time_load,
          sk_cap_if.scheduler                      cap_if
);
  import sk_pkg::*;
  import sk_sched_pkg::CYCLE_W;
  import sk_sched_pkg::NUM_BG;
  import sk_sched_pkg::ROW_INDEX;
  import sk_sched_pkg::P_TABLE;
  import sk_sched_pkg::T_TAIL_TABLE;
  import sk_sched_pkg::T_START;

  localparam int WIDE_W = TIME_W + 1;
  localparam int MULT_W = CYCLE_W + 5;
  localparam int STAGES = 3;
  localparam int ROW_SLOTS = 2 ** ROW_W;
  localparam int ITER_SLOTS = 2 ** ITER_W;
  localparam int SLOT_A = 0;
  localparam int SLOT_B = 1;

  // Tables padded to every value of the row count, so no read passes the end.
  // Checked jobs never use the padding.
  typedef logic [NUM_BG-1:0][ROW_SLOTS-1:0][CYCLE_W-1:0] row_table_t;

  function automatic row_table_t pad_rows(
      input logic [NUM_BG-1:0][ROW_INDEX-1:0][CYCLE_W-1:0] table_in);
    row_table_t padded;
    int         source;
    for (int g = 0; g < NUM_BG; g++) begin
      for (int r = 0; r < ROW_SLOTS; r++) begin
        source       = (r < ROW_INDEX) ? r : ROW_INDEX - 1;
        padded[g][r] = table_in[g][source];
      end
    end
    return padded;
  endfunction

  localparam row_table_t P_ROWS = pad_rows(P_TABLE);
  localparam row_table_t T_TAIL_ROWS = pad_rows(T_TAIL_TABLE);

  // ---------------------------------------------------------------------------
  // Stage 0: sample at decode start
  // ---------------------------------------------------------------------------
  logic [   STAGES-1:0]             stage_valid;
  logic [   TIME_W-1:0]             tau;
  logic                             bg;
  logic [    ROW_W-1:0]             rows;
  logic [JOB_SLOTS-1:0][TIME_W-1:0] deadline;
  logic [JOB_SLOTS-1:0][ITER_W-1:0] min_iter;
  logic [JOB_SLOTS-1:0][ITER_W-1:0] max_iter;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_valid <= '0;
    end else begin
      stage_valid <= {stage_valid[STAGES-2:0], cap_if.start};
    end
  end

  // A start without a pair loads slot B with deadline 0, max_iter 0 and
  // min_iter 1, so that slot B reads cap 0 and skip 1 and none of its outputs
  // follows the decoder's unused slot B inputs.
  always_ff @(posedge clk) begin
    if (cap_if.start) begin
      tau              <= time_now;
      bg               <= cap_if.bg;
      rows             <= cap_if.rows;
      deadline[SLOT_A] <= cap_if.deadline[SLOT_A];
      min_iter[SLOT_A] <= cap_if.min_iter[SLOT_A];
      max_iter[SLOT_A] <= cap_if.max_iter[SLOT_A];
      deadline[SLOT_B] <= cap_if.pair ? cap_if.deadline[SLOT_B] : '0;
      min_iter[SLOT_B] <= cap_if.pair ? cap_if.min_iter[SLOT_B] : ITER_W'(1);
      max_iter[SLOT_B] <= cap_if.pair ? cap_if.max_iter[SLOT_B] : '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 1: fixed part of the decode time
  // ---------------------------------------------------------------------------
  logic [CYCLE_W-1:0] period;
  logic [ WIDE_W-1:0] fixed_end;

  always_ff @(posedge clk) begin
    if (stage_valid[0]) begin
      period    <= P_ROWS[bg][rows];
      fixed_end <= WIDE_W'(tau) + WIDE_W'(T_START) + WIDE_W'(T_TAIL_ROWS[bg][rows]);
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: slack of each slot and the shared multiples of the period
  // ---------------------------------------------------------------------------
  // The slack is kept to MULT_W bits with a flag above, since 32 periods
  // always fit below 2^MULT_W. A fixed end past 2^64 or past the deadline
  // leaves no iteration, so wrap-around never makes a late job fit.
  logic [JOB_SLOTS-1:0][WIDE_W-1:0] slack_wide;
  logic [JOB_SLOTS-1:0][MULT_W-1:0] slack;
  logic [JOB_SLOTS-1:0]             slack_big;
  logic [JOB_SLOTS-1:0]             none_fit;
  logic [   MULT_W-1:0]             multiple   [ITER_MAX+1];
  logic [JOB_SLOTS-1:0][WIDE_W-1:0] limit_wide;
  logic [JOB_SLOTS-1:0][TIME_W-1:0] limit;
  logic [JOB_SLOTS-1:0]             limit_none;

  always_comb begin
    for (int s = 0; s < JOB_SLOTS; s++) begin
      slack_wide[s] = WIDE_W'(deadline[s]) - fixed_end;
      limit_wide[s] = WIDE_W'(deadline[s]) - WIDE_W'(period) - WIDE_W'(2);
    end
  end

  always_ff @(posedge clk) begin
    if (stage_valid[1]) begin
      for (int s = 0; s < JOB_SLOTS; s++) begin
        none_fit[s]   <= fixed_end > WIDE_W'(deadline[s]);
        slack[s]      <= slack_wide[s][MULT_W-1:0];
        slack_big[s]  <= slack_wide[s][TIME_W-1:MULT_W] != '0;
        limit[s]      <= limit_wide[s][TIME_W-1:0];
        limit_none[s] <= limit_wide[s][TIME_W];
      end
      for (int m = 0; m <= ITER_MAX; m++) begin
        multiple[m] <= MULT_W'(period) * MULT_W'(m);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 3: largest fitting count of each slot
  // ---------------------------------------------------------------------------
  // counts above ITER_MAX never fit
  logic [JOB_SLOTS-1:0][ITER_SLOTS-1:0] fits;
  logic [JOB_SLOTS-1:0][    ITER_W-1:0] fit_count;
  logic [JOB_SLOTS-1:0][    ITER_W-1:0] cap_value;

  always_comb begin
    fit_count = '0;
    fits      = '0;
    for (int s = 0; s < JOB_SLOTS; s++) begin
      for (int m = 0; m <= ITER_MAX; m++) begin
        fits[s][m] = !none_fit[s] && (slack_big[s] || multiple[m] <= slack[s]);
        if (m != 0 && fits[s][m]) begin
          fit_count[s] = ITER_W'(m);
        end
      end
      cap_value[s] = fits[s][max_iter[s]] ? max_iter[s] : fit_count[s];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cap_if.cap_valid <= 1'b0;
      cap_if.cap       <= '0;
      cap_if.skip      <= '0;
      cap_if.t_start   <= '0;
    end else begin
      cap_if.cap_valid <= stage_valid[2];
      if (stage_valid[2]) begin
        for (int s = 0; s < JOB_SLOTS; s++) begin
          cap_if.cap[s]  <= cap_value[s];
          cap_if.skip[s] <= cap_value[s] < min_iter[s];
        end
        cap_if.t_start <= tau;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Boundary and finish checks
  // ---------------------------------------------------------------------------
  // The compares read the time counter and registers only. The time inputs
  // reach no compare, so their hold buffering stays off these paths.
  logic loaded;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      loaded <= 1'b0;
    end else if (cap_if.start) begin
      loaded <= time_load;
    end else if (time_load) begin
      loaded <= 1'b1;
    end
  end

  always_comb begin
    for (int s = 0; s < JOB_SLOTS; s++) begin
      cap_if.proceed[s] = !loaded || (!limit_none[s] && time_now <= limit[s]);
      cap_if.late[s]    = time_now > deadline[s];
    end
  end

  assign cap_if.t_finish = time_now;

  // The answers hold in every cycle, so the strobes themselves are not needed.
  logic unused_strobes;
  assign unused_strobes = cap_if.boundary ^ (^cap_if.finish) ^ (^cap_if.iter)
                          ^ slack_wide[SLOT_A][TIME_W] ^ slack_wide[SLOT_B][TIME_W];

endmodule
