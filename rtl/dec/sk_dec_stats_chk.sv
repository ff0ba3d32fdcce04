// =============================================================================
// sk_dec_stats_chk.sv : trace count, slot write and done checks
// =============================================================================
module sk_dec_stats_chk
  import sk_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // decode control
    input logic                   start,
    input logic                   decoding,
    input logic                   decode_end,
    input logic                   hd_claim,
    input logic                   hd_claim_buf,
    input logic                   cap_valid,
    input logic   [JOB_SLOTS-1:0] used,
    input logic   [JOB_SLOTS-1:0] skip,
    input logic   [JOB_SLOTS-1:0] finish,
    input sides_t [JOB_SLOTS-1:0] slot_sides,
    input logic                   job_bg,
    input logic   [    ROW_W-1:0] job_rows,
    input logic   [     ZC_W-1:0] job_zc,

    // check-node lane flags (cycle w - 1)
    input logic             out_valid,
    input logic             out_last,
    input logic [LANES-1:0] lane_flip,
    input logic [LANES-1:0] lane_parity,
    input logic [LANES-1:0] lane_mask,

    // APP commit (cycle w)
    input sides_t              wr_sides,
    input logic                wr_last,
    input logic   [ITER_W-1:0] wr_iter,

    // running sums
    input sides_t                               open,
    input logic   [SIDES-1:0][SIDE_UNSAT_W-1:0] acc_unsat,
    input logic   [SIDES-1:0][SIDE_FLIPS_W-1:0] acc_flips,

    // trace slot writes
    input sides_t                          trace_valid,
    input logic                            trace_buf,
    input logic        [TRACE_INDEX_W-1:0] trace_index,
    input trace_word_t [        SIDES-1:0] trace_word,
    input sides_t                          trace_done
);

  // Checks follow the reset as the unit's registers saw it at each edge,
  // because the registered reset changes on the edge itself.
  // verilog_format: off
  default disable iff (!$sampled(rst_n));
  // verilog_format: on

  import sk_sched_pkg::*;

  localparam int SETTLE_W = $clog2(TRACE_LATENCY + 1);

  // ---------------------------------------------------------------------------
  // Cycles since reset and since the last commit
  // ---------------------------------------------------------------------------
  // Checks that look back TRACE_LATENCY cycles start once that many cycles
  // have passed since reset, because reset empties the pipeline.
  logic [SETTLE_W-1:0] since_reset;
  logic [SETTLE_W-1:0] since_write;
  logic [SETTLE_W-1:0] since_end;
  logic                settled;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      since_reset <= '0;
      since_write <= SETTLE_W'(TRACE_LATENCY);
      since_end   <= '0;
    end else begin
      if (since_reset != SETTLE_W'(TRACE_LATENCY)) begin
        since_reset <= since_reset + 1'b1;
      end
      if (wr_sides != SIDES_NONE) begin
        since_write <= '0;
      end else if (since_write != SETTLE_W'(TRACE_LATENCY)) begin
        since_write <= since_write + 1'b1;
      end
      if (decode_end) begin
        since_end <= SETTLE_W'(TRACE_LATENCY);
      end else if (since_end != '0) begin
        since_end <= since_end - 1'b1;
      end
    end
  end

  assign settled = since_reset == SETTLE_W'(TRACE_LATENCY);

  // ---------------------------------------------------------------------------
  // Own lanes
  // ---------------------------------------------------------------------------
  // Each side's mask is a prefix of the side: Zc lanes of each side for a
  // half job, all lower lanes and Zc - H upper lanes for a full job.
  logic                  full;
  logic [HALF_LANES-1:0] lower_mask;
  logic [HALF_LANES-1:0] upper_mask;

  assign full       = job_zc > ZC_W'(HALF_LANES);
  assign lower_mask = lane_mask[SIDE_LOWER*HALF_LANES+:HALF_LANES];
  assign upper_mask = lane_mask[SIDE_UPPER*HALF_LANES+:HALF_LANES];

  a_lane_mask_prefix :
  assert property (@(posedge clk) decoding |-> ((lower_mask & (lower_mask + 1'b1)) == '0)
      && ((upper_mask & (upper_mask + 1'b1)) == '0))
  else $error("stats: lane mask %h is not a prefix of each side", lane_mask);

  a_lane_mask_count :
  assert property (@(posedge clk) decoding |-> $countones(
      lower_mask
  ) == (full ? HALF_LANES : int'(job_zc)) && $countones(
      upper_mask
  ) == (full ? int'(job_zc) - HALF_LANES : int'(job_zc)))
  else
    $error(
        "stats: lane mask holds %0d lower and %0d upper lanes at Zc %0d",
        $countones(
            lower_mask
        ),
        $countones(
            upper_mask
        ),
        job_zc
    );

  // ---------------------------------------------------------------------------
  // Counts from the lane flags
  // ---------------------------------------------------------------------------
  // The flags of cycle w - 1 belong to the write of cycle w. The sums restart
  // with the first write of an iteration and of a decode, as the definition
  // of the counts reads.
  int                       seen_flips   [SIDES];
  int                       seen_unsat   [SIDES];
  sides_t                   model_open;
  int                       model_iter   [SIDES];
  int                       model_flips  [SIDES];
  int                       model_unsat  [SIDES];
  int                       flips_next   [SIDES];
  int                       unsat_next   [SIDES];
  sides_t                   expect_valid;
  logic   [SIDES-1:0][31:0] expect_flips;
  logic   [SIDES-1:0][31:0] expect_unsat;

  always_ff @(posedge clk) begin
    for (int side = 0; side < SIDES; side++) begin
      seen_flips[side] <= out_valid ? $countones(
          lane_flip[side*HALF_LANES+:HALF_LANES] & lane_mask[side*HALF_LANES+:HALF_LANES]
      ) : 0;
      seen_unsat[side] <= (out_valid && out_last) ? $countones(
          lane_parity[side*HALF_LANES+:HALF_LANES] & lane_mask[side*HALF_LANES+:HALF_LANES]
      ) : 0;
    end
  end

  always_comb begin
    for (int side = 0; side < SIDES; side++) begin
      if (!model_open[side] || (model_iter[side] != int'(wr_iter))) begin
        flips_next[side] = seen_flips[side];
        unsat_next[side] = seen_unsat[side];
      end else begin
        flips_next[side] = model_flips[side] + seen_flips[side];
        unsat_next[side] = model_unsat[side] + seen_unsat[side];
      end
    end

    expect_valid[SIDE_LOWER] = wr_last && wr_sides[SIDE_LOWER];
    expect_valid[SIDE_UPPER] = wr_last && wr_sides[SIDE_UPPER] && !full;
    expect_flips[SIDE_UPPER] = 32'(flips_next[SIDE_UPPER]);
    expect_unsat[SIDE_UPPER] = 32'(unsat_next[SIDE_UPPER]);
    if (full) begin
      expect_flips[SIDE_LOWER] = 32'(flips_next[SIDE_LOWER] + flips_next[SIDE_UPPER]);
      expect_unsat[SIDE_LOWER] = 32'(unsat_next[SIDE_LOWER] + unsat_next[SIDE_UPPER]);
    end else begin
      expect_flips[SIDE_LOWER] = 32'(flips_next[SIDE_LOWER]);
      expect_unsat[SIDE_LOWER] = 32'(unsat_next[SIDE_LOWER]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      model_open <= SIDES_NONE;
    end else begin
      model_open <= model_open | wr_sides;
    end
    for (int side = 0; side < SIDES; side++) begin
      if (wr_sides[side]) begin
        model_iter[side]  <= int'(wr_iter);
        model_flips[side] <= flips_next[side];
        model_unsat[side] <= unsat_next[side];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Running sums and words
  // ---------------------------------------------------------------------------
  for (genvar side = 0; side < SIDES; side++) begin : g_side
    a_acc_bound :
    assert property (@(posedge clk)
        open[side] |-> (acc_unsat[side] <= SIDE_UNSAT_W'(SIDE_UNSAT_MAX))
        && (acc_flips[side] <= SIDE_FLIPS_W'(SIDE_FLIPS_MAX)))
    else
      $error(
          "stats: side %0d sums unsat %0d flips %0d above %0d and %0d",
          side,
          acc_unsat[side],
          acc_flips[side],
          SIDE_UNSAT_MAX,
          SIDE_FLIPS_MAX
      );

    // R rows and the edges of R rows, over the Zc own lanes
    a_word_bound :
    assert property (@(posedge clk)
        trace_valid[side] |-> int'(trace_word[side].unsat) <= int'(job_rows) * int'(job_zc)
        && int'(trace_word[side].flips) <= int'(job_zc) * ((job_rows >= BG_ROWS[job_bg]) ?
        int'(BG_EDGES[job_bg]) : int'(ROW_FIRST_EDGE[job_bg][job_rows])))
    else
      $error(
          "stats: slot %0d word unsat %0d flips %0d above the bounds of R %0d, Zc %0d",
          side,
          trace_word[side].unsat,
          trace_word[side].flips,
          job_rows,
          job_zc
      );

    a_word_value :
    assert property (@(posedge clk)
        settled && trace_valid[side] |-> (32'(trace_word[side].unsat) == $past(
        expect_unsat[side], TRACE_LATENCY - 1
    )) && (32'(trace_word[side].flips) == $past(
        expect_flips[side], TRACE_LATENCY - 1
    )))
    else
      $error(
          "stats: slot %0d word unsat %0d flips %0d, lane flags give %0d and %0d",
          side,
          trace_word[side].unsat,
          trace_word[side].flips,
          $past(
              expect_unsat[side], TRACE_LATENCY - 1
          ),
          $past(
              expect_flips[side], TRACE_LATENCY - 1
          )
      );
  end

  // A row's word is written exactly TRACE_LATENCY - 1 cycles after the row's
  // last write took effect, and no other slot write happens.
  a_word_cycle :
  assert property (@(posedge clk) settled |-> trace_valid == $past(expect_valid, TRACE_LATENCY - 1))
  else
    $error(
        "stats: slot writes %b, rows ended with writes %b, %0d cycles before",
        trace_valid,
        $past(
            expect_valid, TRACE_LATENCY - 1
        ),
        TRACE_LATENCY - 1
    );

  a_word_index :
  assert property (@(posedge clk)
      settled && (trace_valid != SIDES_NONE) |-> trace_index == TRACE_INDEX_W'($past(
      wr_iter, TRACE_LATENCY - 1
  ) - 1'b1))
  else $error("stats: slot word at index %0d", trace_index);

  // ---------------------------------------------------------------------------
  // Slot writes inside a decode, to its buffer
  // ---------------------------------------------------------------------------
  logic claimed_buf;

  always_ff @(posedge clk) begin
    if (hd_claim) begin
      claimed_buf <= hd_claim_buf;
    end
  end

  a_write_in_decode :
  assert property (@(posedge clk)
      (trace_valid != SIDES_NONE) || (trace_done != SIDES_NONE) |-> decoding || (since_end != '0))
  else $error("stats: slot write %b or done %b outside a decode", trace_valid, trace_done);

  a_write_buffer :
  assert property (@(posedge clk)
      (trace_valid != SIDES_NONE) || (trace_done != SIDES_NONE) |-> trace_buf == claimed_buf)
  else $error("stats: slot write to buffer %0d, the decode claimed %0d", trace_buf, claimed_buf);

  // The running sums of a decode start clean.
  a_start_quiet :
  assert property (@(posedge clk) start |-> since_write == SETTLE_W'(TRACE_LATENCY))
  else $error("stats: decode start %0d cycles after a counted write", since_write);

  // ---------------------------------------------------------------------------
  // Last word of each decoded job
  // ---------------------------------------------------------------------------
  // Every job that decodes marks its slot done once, in the cycle of its last
  // word, TRACE_LATENCY - 2 cycles after its finish.
  sides_t finish_side;
  sides_t decoded_side;
  sides_t pending;

  always_comb begin
    finish_side  = SIDES_NONE;
    decoded_side = SIDES_NONE;
    for (int slot = 0; slot < JOB_SLOTS; slot++) begin
      if (finish[slot]) begin
        finish_side[(slot_sides[slot]==SIDES_UPPER)?SIDE_UPPER : SIDE_LOWER] = 1'b1;
      end
      if (cap_valid && decoding && used[slot] && !skip[slot]) begin
        decoded_side[(slot_sides[slot]==SIDES_UPPER)?SIDE_UPPER : SIDE_LOWER] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending <= SIDES_NONE;
    end else begin
      pending <= (pending & ~trace_done) | decoded_side;
    end
  end

  a_done_cycle :
  assert property (@(posedge clk) settled |-> trace_done == $past(finish_side, TRACE_LATENCY - 2))
  else
    $error(
        "stats: done %b, finishes %b %0d cycles before",
        trace_done,
        $past(
            finish_side, TRACE_LATENCY - 2
        ),
        TRACE_LATENCY - 2
    );

  a_done_once :
  assert property (@(posedge clk) (trace_done & ~pending) == SIDES_NONE)
  else $error("stats: done %b for a slot with no decoded job waiting, %b", trace_done, pending);

  a_done_with_word :
  assert property (@(posedge clk) (trace_done & ~trace_valid) == SIDES_NONE)
  else $error("stats: done %b without the slot's last word, writes %b", trace_done, trace_valid);

  a_done_before_start :
  assert property (@(posedge clk) start |-> pending == SIDES_NONE)
  else $error("stats: decode start while slots %b still wait for their last word", pending);

endmodule
