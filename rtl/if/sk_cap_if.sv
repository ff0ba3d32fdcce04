// =============================================================================
// sk_cap_if.sv : iteration caps and boundary checks from the deadline scheduler
// =============================================================================
interface sk_cap_if;
  import sk_pkg::*;

  // Slot 0 is the job of a decode start, or the first job of a pair, and
  // slot 1 the second job of a pair. Both slots share the start cycle, the
  // base graph and the row count.

  // decode start: both caps follow CAP_LATENCY cycles after start
  logic                             start;
  logic                             pair;
  logic                             bg;
  logic [    ROW_W-1:0]             rows;
  logic [JOB_SLOTS-1:0][ITER_W-1:0] min_iter;
  logic [JOB_SLOTS-1:0][ITER_W-1:0] max_iter;
  logic [JOB_SLOTS-1:0][TIME_W-1:0] deadline;

  logic                             cap_valid;
  logic [JOB_SLOTS-1:0][ITER_W-1:0] cap;
  logic [JOB_SLOTS-1:0]             skip;
  logic [   TIME_W-1:0]             t_start;

  // iteration boundary: may iteration iter+1 run? answered in the same cycle
  logic                             boundary;
  logic [   ITER_W-1:0]             iter;
  logic [JOB_SLOTS-1:0]             proceed;

  // finish of a slot: the time value in its finish cycle
  logic [JOB_SLOTS-1:0]             finish;
  logic [   TIME_W-1:0]             t_finish;
  logic [JOB_SLOTS-1:0]             late;

  modport decoder(
      output start, pair, bg, rows, min_iter, max_iter, deadline,
      input cap_valid, cap, skip, t_start,
      output boundary, iter,
      input proceed,
      output finish,
      input t_finish, late
  );

  modport scheduler(
      input start, pair, bg, rows, min_iter, max_iter, deadline,
      output cap_valid, cap, skip, t_start,
      input boundary, iter,
      output proceed,
      input finish,
      output t_finish, late
  );

  modport mon(
      input start, pair, bg, rows, min_iter, max_iter, deadline, cap_valid, cap, skip, t_start,
      input boundary, iter, proceed, finish, t_finish, late
  );

endinterface
