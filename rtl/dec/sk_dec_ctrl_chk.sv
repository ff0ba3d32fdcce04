// =============================================================================
// sk_dec_ctrl_chk.sv : job handshakes, pairing and exact finish cycle checks
// =============================================================================
module sk_dec_ctrl_chk
  import sk_pkg::*;
(
    input logic                             clk,
    input logic                             rst_n,
    input logic                             in_valid,
    input logic                             in_ready,
    input job_t                             in_job,
    input logic                             out_valid,
    input logic                             out_ready,
    input job_t                             out_job,
    input logic                             out_slot,
    input logic [          1:0]             count,
    input logic                             start,
    input logic                             pair,
    // verilator lint_off UNUSEDSIGNAL
    input job_t                             head,
    input job_t                             next,
    // verilator lint_on UNUSEDSIGNAL
    input logic                             running,
    input logic                             bg,
    input logic [    ROW_W-1:0]             rows,
    input logic [JOB_SLOTS-1:0]             used,
    input logic [JOB_SLOTS-1:0]             live,
    input logic [JOB_SLOTS-1:0]             finish,
    input logic [JOB_SLOTS-1:0][ITER_W-1:0] iters,
    input logic [JOB_SLOTS-1:0][ ROW_W-1:0] stop_pos,
    input logic                             row_event,
    input logic [    ROW_W-1:0]             row_pos,
    input logic [   ITER_W-1:0]             iter,
    input logic                             first_handed,
    input logic [   ITER_W-1:0]             job_cap,
    input logic                             cap_known,
    input logic                             decode_finish,
    input logic [         15:0]             rel,
    input logic                             dec_acquire,
    input logic                             dec_release,
    input logic                             hd_claim,
    input logic                             drop,
    input logic [          1:0]             hd_free,
    input logic                             checking,
    input logic                             take,
    input logic [JOB_SLOTS-1:0][       3:0] slot_code,
    input logic                             decode_busy
);

  // Checks follow the reset as the unit's registers saw it at each edge,
  // because the registered reset changes on the edge itself.
  // verilog_format: off
  default disable iff (!$sampled(rst_n));
  // verilog_format: on

  import sk_sched_pkg::*;

  // ---------------------------------------------------------------------------
  // Handshakes
  // ---------------------------------------------------------------------------
  a_in_stable :
  assert property (@(posedge clk) in_valid && !in_ready |=> in_valid && $stable(in_job))
  else $error("decode control: input job changed or dropped before it was taken");

  a_out_stable :
  assert property (@(posedge clk) out_valid && !out_ready |=> out_valid && $stable(out_job))
  else $error("decode control: output job changed or dropped before it was taken");

  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !out_valid && !in_ready)
  else $error("decode control: handshake active in reset");

  a_queue_bound :
  assert property (@(posedge clk) count <= 2'd2)
  else $error("decode control: loaded queue holds more than two jobs");

  // ---------------------------------------------------------------------------
  // Pairing
  // ---------------------------------------------------------------------------
  a_pair_match :
  assert property (@(posedge clk)
      pair |-> start && (head.desc.zc <= ZC_W'(HALF_LANES)) && (head.sides != next.sides)
      && (head.sides != SIDES_NONE) && (next.sides != SIDES_NONE)
      && (head.sides != SIDES_FULL) && (next.sides != SIDES_FULL)
      && (head.desc.bg == next.desc.bg) && (head.desc.zc == next.desc.zc)
      && (head.rows == next.rows) && (head.desc.ofs_bank == next.desc.ofs_bank))
  else $error("decode control: pair of jobs that do not match");

  a_second_after_first :
  assert property (@(posedge clk) out_valid && out_slot |-> first_handed)
  else $error("decode control: second job of a pair handed on before the first");

  a_one_claim :
  assert property (@(posedge clk) hd_claim |=> !hd_claim)
  else $error("decode control: two hard-decision claims for one decode start");

  // ---------------------------------------------------------------------------
  // Jobs ended without a decode
  // ---------------------------------------------------------------------------
  // A job dropped while its status still reads DECODED has found its offset
  // bank invalid. That end stands for its decode start, so it needs a free
  // buffer as a start does.
  a_bank_invalid_hd_free :
  assert property (@(posedge clk) drop && (head.status.code == ST_DECODED) |-> hd_free != '0)
  else
    $error(
        "decode control: job %0d ended BANK_INVALID with both hard-decision buffers claimed",
        head.desc.job_id
    );

  // A NO_BUFFER job comes only from a stored job, with exactly one of
  // HDR_REJECT and READ_ERROR, and never with ZERO_OLD.
  a_no_buffer_flags :
  assert property (@(posedge clk)
      in_valid && (in_job.status.code == ST_NO_BUFFER) |-> in_job.desc.stored
      && (in_job.status.flags[FL_HDR_REJECT] != in_job.status.flags[FL_READ_ERROR])
      && !in_job.status.flags[FL_ZERO_OLD])
  else
    $error(
        "decode control: job %0d NO_BUFFER with stored %0d and flags %03x",
        in_job.desc.job_id,
        in_job.desc.stored,
        in_job.status.flags
    );

  // It takes no decode start and joins none as the second job of a pair.
  a_no_buffer_no_start :
  assert property (@(posedge clk)
      !(start && (head.status.code == ST_NO_BUFFER))
      && !(pair && (next.status.code == ST_NO_BUFFER)))
  else $error("decode control: NO_BUFFER job in a decode start");

  // nor is it in a slot of a decode that claims a buffer
  for (genvar s = 0; s < JOB_SLOTS; s++) begin : g_no_buffer
    a_no_buffer_no_claim :
    assert property (@(posedge clk) !(hd_claim && used[s] && (slot_code[s] == ST_NO_BUFFER)))
    else $error("decode control: slot %0d claims a hard-decision buffer for a NO_BUFFER job", s);
  end

  // It is ended as soon as it is the oldest job, without waiting for a
  // hard-decision buffer or its offset bank.
  a_no_buffer_no_wait :
  assert property (@(posedge clk) checking && (head.status.code == ST_NO_BUFFER) |-> take)
  else
    $error(
        "decode control: NO_BUFFER job %0d waits with buffers free %b", head.desc.job_id, hd_free
    );

  // Its token holds no buffer, no pair and no decode fields.
  a_no_buffer_out :
  assert property (@(posedge clk)
      out_valid && (out_job.status.code == ST_NO_BUFFER) |-> !out_job.hd_valid
      && !out_job.hd_release && !out_job.paired && (out_job.iters == '0)
      && (out_job.iter_cap == '0) && (out_job.rows == '0) && (out_job.stop_pos == '0)
      && (out_job.t_start == '0) && (out_job.t_finish == '0))
  else
    $error(
        "decode control: NO_BUFFER job %0d handed on with a buffer, a pair or decode fields",
        out_job.desc.job_id
    );

  // ---------------------------------------------------------------------------
  // Exact timing
  // ---------------------------------------------------------------------------
  // T(bg, R, k) is formed here with a multiply, apart from the design's
  // running sum.
  function automatic int decode_time(input logic graph, input logic [ROW_W-1:0] active_rows,
                                     input logic [ITER_W-1:0] count_of_iters);
    return T_START + int'(count_of_iters) * int'(P_TABLE[graph][active_rows])
        + int'(T_TAIL_TABLE[graph][active_rows]);
  endfunction

  // A stop inside an iteration finishes between the two boundaries around
  // it. Its exact cycle needs the table of last-write offsets.
  for (genvar s = 0; s < JOB_SLOTS; s++) begin : g_slot
    a_stop_pos_range :
    assert property (@(posedge clk) finish[s] |-> stop_pos[s] < rows)
    else $error("decode control: slot %0d stop position %0d at R %0d", s, stop_pos[s], rows);

    a_finish_inside :
    assert property (@(posedge clk)
        finish[s] && (stop_pos[s] != rows - 1'b1) |-> used[s]
        && int'(rel) > decode_time(
        bg, rows, iters[s] - 1'b1
    ) && int'(rel) < decode_time(
        bg, rows, iters[s]
    ))
    else $error("decode control: slot %0d finish at %0d outside iteration %0d", s, rel, iters[s]);

    a_finish_exact :
    assert property (@(posedge clk)
        finish[s] && (stop_pos[s] == rows - 1'b1) |-> used[s] && int'(rel) == decode_time(
        bg, rows, iters[s]
    ))
    else
      $error(
          "decode control: slot %0d finish at %0d, T(%0d, %0d, %0d) = %0d",
          s,
          rel,
          bg,
          rows,
          iters[s],
          decode_time(
              bg, rows, iters[s]
          )
      );
  end

  // ---------------------------------------------------------------------------
  // Last-write offsets by schedule position
  // ---------------------------------------------------------------------------
  // W(bg, R, b) is taken from the first iteration of each decode. Every later
  // iteration must repeat it, the last position must fall at P + T_TAIL - 1,
  // and a stop after position b must finish in the cycle after its write.
  localparam int POSITIONS = 2 ** ROW_W;

  int last_write[POSITIONS];

  function automatic int iteration_start(input logic graph, input logic [ROW_W-1:0] active_rows,
                                         input logic [ITER_W-1:0] k);
    return T_START + (int'(k) - 1) * int'(P_TABLE[graph][active_rows]);
  endfunction

  always_ff @(posedge clk) begin
    if (row_event && (iter == ITER_W'(1))) begin
      last_write[row_pos] <= int'(rel) - T_START;
    end
  end

  a_last_position_offset :
  assert property (@(posedge clk)
      row_event && (iter == ITER_W'(1)) && (row_pos == rows - 1'b1) |-> int'(rel) - T_START
      == int'(P_TABLE[bg][rows]) + int'(T_TAIL_TABLE[bg][rows]) - 1)
  else $error("decode control: last position written at offset %0d", int'(rel) - T_START);

  a_offset_repeats :
  assert property (@(posedge clk) row_event && (iter > ITER_W'(1)) |-> int'(rel) == iteration_start(
      bg, rows, iter
  ) + last_write[row_pos])
  else
    $error(
        "decode control: position %0d of iteration %0d written at %0d, not at S_k + %0d",
        row_pos,
        iter,
        rel,
        last_write[row_pos]
    );

  // T(bg, R, k, b) from the published table of last-write offsets
  function automatic int row_decode_time(input logic graph, input logic [ROW_W-1:0] active_rows,
                                         input logic [ITER_W-1:0] k,
                                         input logic [ROW_W-1:0] position);
    return iteration_start(graph, active_rows, k) + int'(W_LAST[graph][active_rows][position]) + 1;
  endfunction

  for (genvar s = 0; s < JOB_SLOTS; s++) begin : g_stop
    a_layer_finish_cycle :
    assert property (@(posedge clk) finish[s] |-> int'(rel) == row_decode_time(
        bg, rows, iters[s], stop_pos[s]
    ))
    else
      $error(
          "decode control: slot %0d finish at %0d, T(%0d, %0d, %0d, %0d) = %0d",
          s,
          rel,
          bg,
          rows,
          iters[s],
          stop_pos[s],
          row_decode_time(
              bg, rows, iters[s], stop_pos[s]
          )
      );

    a_finish_after_write :
    assert property (@(posedge clk) finish[s] |-> int'(rel) == iteration_start(
        bg, rows, iters[s]
    ) + last_write[stop_pos[s]] + 1)
    else
      $error(
          "decode control: slot %0d finish at %0d, position %0d of iteration %0d",
          s,
          rel,
          stop_pos[s],
          iters[s]
      );
  end

  a_decode_ends_last :
  assert property (@(posedge clk) decode_finish |-> live == '0)
  else $error("decode control: decode ended while a slot still runs");

  a_no_stall :
  assert property (@(posedge clk) running && cap_known |-> int'(rel) <= decode_time(
      bg, rows, job_cap
  ))
  else $error("decode control: decode runs past T at its cap");

  a_cap_in_time :
  assert property (@(posedge clk) start |-> ##(CAP_LATENCY+1) cap_known || !running)
  else $error("decode control: no iteration cap %0d cycles after start", CAP_LATENCY);

  a_acquire_release :
  assert property (@(posedge clk) !(dec_acquire && dec_release))
  else $error("decode control: APP halves acquired and released in one cycle");

  // ---------------------------------------------------------------------------
  // Busy window
  // ---------------------------------------------------------------------------
  // The window of a start that decodes opens after its claim and closes
  // CAP_LATENCY + 1 cycles after its later finish, so it holds T cycles, the
  // start-to-finish time that rel reads in the finish cycle.
  logic [15:0] busy_run;
  logic [15:0] decode_cycles;

  always_ff @(posedge clk) begin
    if (!rst_n || !decode_busy) begin
      busy_run <= '0;
    end else begin
      busy_run <= busy_run + 1'b1;
    end
    if (decode_finish) begin
      decode_cycles <= rel;
    end
  end

  a_busy_on_claim :
  assert property (@(posedge clk) hd_claim |=> decode_busy)
  else $error("decode control: busy window not open after a claim");

  a_busy_opens_on_claim :
  assert property (@(posedge clk) $rose(decode_busy) |-> $past(hd_claim))
  else $error("decode control: busy window opened without a claim");

  // A reset closes the window without a finish. After a one-cycle reset the
  // window falls at the first edge that the registered reset no longer
  // disables, so the reset term leaves that edge out.
  // verilog_format: off
  a_busy_closes_after_finish :
  assert property (@(posedge clk)
      $fell(decode_busy) && $past(rst_n) |-> $past(decode_finish, CAP_LATENCY + 1))
  else $error("decode control: busy window closed %0d cycles after no finish", CAP_LATENCY + 1);
  // verilog_format: on

  a_busy_length :
  assert property (@(posedge clk) $fell(decode_busy) && $past(rst_n) |-> busy_run == decode_cycles)
  else
    $error(
        "decode control: busy window of %0d cycles for a decode of %0d", busy_run, decode_cycles
    );

endmodule
