// =============================================================================
// sk_cap_if.sv : iteration cap and boundary checks from the deadline scheduler
// =============================================================================
interface sk_cap_if (
    input logic clk,
    input logic rst_n
);
  import sk_pkg::*;

  // decode start: the cap follows CAP_LATENCY cycles after start
  logic              start;
  logic              bg;
  logic [ ROW_W-1:0] rows;
  logic [ITER_W-1:0] min_iter;
  logic [ITER_W-1:0] max_iter;
  logic [TIME_W-1:0] deadline;

  logic              cap_valid;
  logic [ITER_W-1:0] cap;
  logic              skip;
  logic [TIME_W-1:0] t_start;

  // iteration boundary: may iteration iter+1 run? answered in the same cycle
  logic              boundary;
  logic [ITER_W-1:0] iter;
  logic              proceed;

  // decode end: the time value in the finish cycle
  logic              finish;
  logic [TIME_W-1:0] t_finish;
  logic              late;

  modport decoder(
      output start, bg, rows, min_iter, max_iter, deadline,
      input cap_valid, cap, skip, t_start,
      output boundary, iter,
      input proceed,
      output finish,
      input t_finish, late
  );

  modport scheduler(
      input start, bg, rows, min_iter, max_iter, deadline,
      output cap_valid, cap, skip, t_start,
      input boundary, iter,
      output proceed,
      input finish,
      output t_finish, late
  );

  modport mon(
      input start, bg, rows, min_iter, max_iter, deadline, cap_valid, cap, skip, t_start,
      input boundary, iter, proceed, finish, t_finish, late
  );

endinterface
