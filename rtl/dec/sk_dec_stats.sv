// =============================================================================
// sk_dec_stats.sv : per-iteration trace counts and slot writes
// =============================================================================
module sk_dec_stats
  import sk_pkg::*;
#(
    parameter  int COUNT_LATENCY = 2,
    localparam int COUNT_W       = $clog2(HALF_LANES + 1)
) (
    input logic clk,
    input logic rst_n,

    // decode start, and the lanes and buffer of the decode
    input logic start,
    input logic full,
    input logic hd_buf,

    // APP commit (cycle w)
    input sides_t              wr_sides,
    input logic                wr_last,
    input logic   [ITER_W-1:0] wr_iter,

    // own-lane counts of the commit (cycle w + COUNT_LATENCY)
    input logic [SIDES-1:0][COUNT_W-1:0] flip_count,
    input logic [SIDES-1:0][COUNT_W-1:0] parity_count,

    // finish of a decoded job, by trace slot
    input sides_t finish,

    // trace slot writes
    output sides_t                          trace_valid,
    output logic                            trace_buf,
    output logic        [TRACE_INDEX_W-1:0] trace_index,
    output trace_word_t [        SIDES-1:0] trace_word,
    output sides_t                          trace_done
);

  // Cycles from a job's finish to its last word on the link. The finish is
  // the cycle after the last write.
  localparam int DONE_DELAY = COUNT_LATENCY + 1;

  typedef struct packed {
    logic              last;
    logic [ITER_W-1:0] iter;
    logic              full;
    logic              hd_buf;
  } tag_t;

  // ===========================================================================
  // Commit tags, delayed to their counts
  // ===========================================================================
  sides_t tag_sides   [COUNT_LATENCY];
  tag_t   tag         [COUNT_LATENCY];
  sides_t count_sides;
  tag_t   count_tag;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int d = 0; d < COUNT_LATENCY; d++) begin
        tag_sides[d] <= SIDES_NONE;
      end
    end else begin
      tag_sides[0] <= wr_sides;
      for (int d = 1; d < COUNT_LATENCY; d++) begin
        tag_sides[d] <= tag_sides[d-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    tag[0].last   <= wr_last;
    tag[0].iter   <= wr_iter;
    tag[0].full   <= full;
    tag[0].hd_buf <= hd_buf;
    for (int d = 1; d < COUNT_LATENCY; d++) begin
      tag[d] <= tag[d-1];
    end
  end

  assign count_sides = tag_sides[COUNT_LATENCY-1];
  assign count_tag   = tag[COUNT_LATENCY-1];

  // ===========================================================================
  // Running sums per side
  // ===========================================================================
  // A side's sums restart with the first write of each iteration, taken by
  // the iteration of the write, and with the first write of a decode.
  sides_t                               open;
  sides_t                               fresh;
  logic   [SIDES-1:0][      ITER_W-1:0] acc_iter;
  logic   [SIDES-1:0][SIDE_UNSAT_W-1:0] acc_unsat;
  logic   [SIDES-1:0][SIDE_FLIPS_W-1:0] acc_flips;

  always_comb begin
    for (int side = 0; side < SIDES; side++) begin
      fresh[side] = !open[side] || (acc_iter[side] != count_tag.iter);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      open <= SIDES_NONE;
    end else begin
      open <= open | count_sides;
    end
  end

  always_ff @(posedge clk) begin
    for (int side = 0; side < SIDES; side++) begin
      if (count_sides[side]) begin
        acc_iter[side] <= count_tag.iter;
        acc_unsat[side] <= (fresh[side] ? '0 : acc_unsat[side]) + SIDE_UNSAT_W'(parity_count[side]);
        acc_flips[side] <= (fresh[side] ? '0 : acc_flips[side]) + SIDE_FLIPS_W'(flip_count[side]);
      end
    end
  end

  // ===========================================================================
  // Slot words
  // ===========================================================================
  // A row's word follows its last write. A full job writes the sum of both
  // sides into the lower slot, a half job its own side into its own slot.
  sides_t              word_sides;
  logic                word_full;
  logic   [ITER_W-1:0] word_iter;
  logic                word_buf;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      word_sides <= SIDES_NONE;
    end else begin
      word_sides <= count_tag.last ? count_sides : SIDES_NONE;
    end
  end

  always_ff @(posedge clk) begin
    word_full <= count_tag.full;
    word_iter <= count_tag.iter;
    word_buf  <= count_tag.hd_buf;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      trace_valid <= SIDES_NONE;
    end else begin
      trace_valid[SIDE_LOWER] <= word_sides[SIDE_LOWER];
      trace_valid[SIDE_UPPER] <= word_sides[SIDE_UPPER] && !word_full;
    end
  end

  always_ff @(posedge clk) begin
    if (word_sides != SIDES_NONE) begin
      trace_buf   <= word_buf;
      trace_index <= TRACE_INDEX_W'(word_iter - 1'b1);
      if (word_full) begin
        trace_word[SIDE_LOWER].unsat <= TRACE_UNSAT_W'(acc_unsat[SIDE_LOWER])
                                        + TRACE_UNSAT_W'(acc_unsat[SIDE_UPPER]);
        trace_word[SIDE_LOWER].flips <= TRACE_FLIPS_W'(acc_flips[SIDE_LOWER])
                                        + TRACE_FLIPS_W'(acc_flips[SIDE_UPPER]);
      end else begin
        trace_word[SIDE_LOWER].unsat <= TRACE_UNSAT_W'(acc_unsat[SIDE_LOWER]);
        trace_word[SIDE_LOWER].flips <= TRACE_FLIPS_W'(acc_flips[SIDE_LOWER]);
      end
      trace_word[SIDE_UPPER].unsat <= TRACE_UNSAT_W'(acc_unsat[SIDE_UPPER]);
      trace_word[SIDE_UPPER].flips <= TRACE_FLIPS_W'(acc_flips[SIDE_UPPER]);
    end
  end

  // ===========================================================================
  // Last word of each job
  // ===========================================================================
  // The finish pulse of a job, delayed to the write of its last word
  sides_t done_delay[DONE_DELAY];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int d = 0; d < DONE_DELAY; d++) begin
        done_delay[d] <= SIDES_NONE;
      end
    end else begin
      done_delay[0] <= finish;
      for (int d = 1; d < DONE_DELAY; d++) begin
        done_delay[d] <= done_delay[d-1];
      end
    end
  end

  assign trace_done = done_delay[DONE_DELAY-1];

endmodule
