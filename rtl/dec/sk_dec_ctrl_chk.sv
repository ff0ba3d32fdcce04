// =============================================================================
// sk_dec_ctrl_chk.sv : job handshakes and exact finish cycle checks
// =============================================================================
module sk_dec_ctrl_chk
  import sk_pkg::*;
(
    input logic              clk,
    input logic              rst_n,
    input logic              in_valid,
    input logic              in_ready,
    input job_t              in_job,
    input logic              out_valid,
    input logic              out_ready,
    input job_t              out_job,
    input logic              start,
    input logic              finish,
    input logic              running,
    input logic              bg,
    input logic [ ROW_W-1:0] rows,
    input logic [ITER_W-1:0] iter,
    input logic [ITER_W-1:0] iter_cap,
    input logic              cap_known,
    input logic [      15:0] rel,
    input logic              dec_acquire,
    input logic              dec_release
);
  import sk_sched_pkg::*;

  // ---------------------------------------------------------------------------
  // Handshakes
  // ---------------------------------------------------------------------------
  a_in_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_valid && !in_ready |=> in_valid && $stable(
      in_job
  ))
  else $error("decode control: input job changed or dropped before it was taken");

  a_out_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !out_ready |=> out_valid && $stable(
      out_job
  ))
  else $error("decode control: output job changed or dropped before it was taken");

  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !out_valid && !in_ready)
  else $error("decode control: handshake active in reset");

  // ---------------------------------------------------------------------------
  // Exact timing
  // ---------------------------------------------------------------------------
  // T(bg, R, k) is formed here with a multiply, apart from the design's
  // running sum.
  function automatic int decode_time(input logic graph, input logic [ROW_W-1:0] active_rows,
                                     input logic [ITER_W-1:0] iters);
    return T_START + int'(iters) * int'(P_TABLE[graph][active_rows])
        + int'(T_TAIL_TABLE[graph][active_rows]);
  endfunction

  a_finish_exact :
  assert property (@(posedge clk) disable iff (!rst_n) finish |-> int'(rel) == decode_time(
      bg, rows, iter
  ))
  else
    $error(
        "decode control: finish at %0d, T(%0d, %0d, %0d) = %0d",
        rel,
        bg,
        rows,
        iter,
        decode_time(
            bg, rows, iter
        )
    );

  a_no_stall :
  assert property (@(posedge clk) disable iff (!rst_n)
      running && cap_known |-> int'(rel) <= decode_time(
      bg, rows, iter_cap
  ))
  else $error("decode control: decode runs past T at its cap");

  a_cap_in_time :
  assert property (@(posedge clk) disable iff (!rst_n)
      start |-> ##(CAP_LATENCY + 1) cap_known || !running)
  else $error("decode control: no iteration cap %0d cycles after start", CAP_LATENCY);

  a_acquire_release :
  assert property (@(posedge clk) disable iff (!rst_n) !(dec_acquire && dec_release))
  else $error("decode control: APP bank acquired and released in one cycle");

endmodule
